+incdir+rtl/include
rtl/trk/mgn_trk_sin.v
rtl/trk/mgn_trk_wipe.v
rtl/trk/mgn_trk_corr.v
rtl/trk/mgn_trk_jump.v
rtl/trk/mgn_trk_epoch.v
rtl/trk/mgn_trk_page.v
rtl/trk/mgn_trk_lane.v
rtl/trk/mgn_trk_regs.v
rtl/trk/mgn_trk.v
