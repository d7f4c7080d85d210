-f rtl/pk/pk.f
rtl/det/mgn_det_offset.v
dv/checkers/mgn_cycle_bound_chk.sv
dv/checkers/mgn_pk_chk.sv
