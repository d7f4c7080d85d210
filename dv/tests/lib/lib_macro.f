-f rtl/lib/lib.f
dv/checkers/mgn_lib_chk.sv
dv/tests/lib/mgn_lib_macro_tb.sv
