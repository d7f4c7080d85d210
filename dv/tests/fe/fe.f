-f rtl/lib/lib.f
-f rtl/fe/fe.f
dv/checkers/mgn_lib_chk.sv
dv/checkers/mgn_fe_chk.sv
