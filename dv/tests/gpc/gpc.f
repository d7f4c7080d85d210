-f rtl/lib/lib.f
-f rtl/gpc/gpc.f
dv/checkers/mgn_cycle_bound_chk.sv
dv/checkers/mgn_gpc_chk.sv
