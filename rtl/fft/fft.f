+incdir+rtl/include
rtl/fft/mgn_fft_twiddle_rom.v
rtl/fft/mgn_fft_cmul.v
rtl/fft/mgn_fft_delay.v
rtl/fft/mgn_fft_bf.v
rtl/fft/mgn_fft_twiddle.v
rtl/fft/mgn_fft_core.v
rtl/fft/mgn_fft_store.v
rtl/fft/mgn_fft_sched.v
rtl/fft/mgn_fft_regs.v
rtl/fft/mgn_fft_excise.v
rtl/fft/mgn_fft.v
