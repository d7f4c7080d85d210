+incdir+rtl/include
rtl/icm/mgn_icm.v
