+incdir+rtl/include
rtl/trk/mgn_trk.v
