+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/ctl/ctl.f
dv/checkers/mgn_lib_chk.sv
dv/checkers/mgn_ctl_chk.sv
