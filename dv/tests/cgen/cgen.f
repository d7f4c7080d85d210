-f rtl/cgen/cgen.f
dv/checkers/mgn_cycle_bound_chk.sv
dv/checkers/mgn_cgen_chk.sv
