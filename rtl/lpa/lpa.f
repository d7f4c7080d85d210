+incdir+rtl/include
rtl/lpa/mgn_lpa.v
