-f rtl/lib/lib.f
dv/tests/lib/mgn_lib_macro_tb.sv
