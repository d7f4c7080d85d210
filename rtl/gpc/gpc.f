+incdir+rtl/include
rtl/gpc/mgn_gpc.v
