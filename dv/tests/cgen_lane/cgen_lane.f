+incdir+rtl/include
rtl/lib/mgn_fifo_sync.v
rtl/cgen/mgn_cgen_step.v
rtl/cgen/mgn_cgen_seek.v
rtl/cgen/mgn_cgen_lane.v
