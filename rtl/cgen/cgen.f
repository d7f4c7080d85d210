+incdir+rtl/include
rtl/cgen/mgn_cgen_step.v
rtl/cgen/mgn_cgen_core.v
rtl/cgen/mgn_cgen_arb.v
rtl/cgen/mgn_cgen.v
rtl/cgen/mgn_cgen_seek.v
rtl/cgen/mgn_cgen_lane.v
