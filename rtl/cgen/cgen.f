+incdir+rtl/include
rtl/cgen/mgn_cgen_core.v
rtl/cgen/mgn_cgen.v
