+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/fe/fe.f
-f rtl/snap/snap.f
-f rtl/cgen/cgen.f
-f rtl/wipe/wipe.f
-f rtl/fft/fft.f
-f rtl/det/det.f
-f rtl/pk/pk.f
-f rtl/icm/icm.f
-f rtl/gpc/gpc.f
-f rtl/trk/trk.f
-f rtl/lpa/lpa.f
-f rtl/ctl/ctl.f
rtl/mgn_top.v
