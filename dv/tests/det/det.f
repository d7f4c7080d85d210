-f rtl/lib/lib.f
-f rtl/det/det.f
-f rtl/pk/pk.f
dv/tests/det/mgn_det_tb.v
dv/checkers/mgn_cycle_bound_chk.sv
dv/checkers/mgn_det_chk.sv
dv/checkers/mgn_pk_chk.sv
