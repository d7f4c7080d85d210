+incdir+rtl/include
rtl/gpc/mgn_gpc_fifo.v
rtl/gpc/mgn_gpc_mac.v
rtl/gpc/mgn_gpc_dft.v
rtl/gpc/mgn_gpc_comb.v
rtl/gpc/mgn_gpc_regs.v
rtl/gpc/mgn_gpc.v
