+incdir+rtl/include
rtl/icm/mgn_icm_twiddle_rom.v
rtl/icm/mgn_icm_lag.v
rtl/icm/mgn_icm_fft.v
rtl/icm/mgn_icm_tone.v
rtl/icm/mgn_icm_regs.v
rtl/icm/mgn_icm.v
