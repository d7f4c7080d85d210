+incdir+rtl/include
rtl/pk/mgn_pk_log2_rom.v
rtl/pk/mgn_pk_mul.v
rtl/pk/mgn_pk_psnr.v
rtl/pk/mgn_pk_list.v
rtl/pk/mgn_pk_noise.v
rtl/pk/mgn_pk_tick.v
rtl/pk/mgn_pk_report.v
rtl/pk/mgn_pk.v
