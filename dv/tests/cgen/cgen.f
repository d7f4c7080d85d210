-f rtl/cgen/cgen.f
dv/checkers/mgn_cgen_chk.sv
