+incdir+rtl/include
rtl/wipe/mgn_wipe_cos.v
rtl/wipe/mgn_wipe_mul.v
rtl/wipe/mgn_wipe_setup.v
rtl/wipe/mgn_wipe_update.v
rtl/wipe/mgn_wipe_fill.v
rtl/wipe/mgn_wipe_store.v
rtl/wipe/mgn_wipe_regs.v
rtl/wipe/mgn_wipe.v
