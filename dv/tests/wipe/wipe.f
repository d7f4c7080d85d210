-f rtl/lib/lib.f
-f rtl/wipe/wipe.f
dv/checkers/mgn_lib_chk.sv
dv/checkers/mgn_cycle_bound_chk.sv
dv/checkers/mgn_wipe_chk.sv
