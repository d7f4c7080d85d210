+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/fe/fe.f
-f rtl/snap/snap.f
-f rtl/cgen/cgen.f
-f rtl/wipe/wipe.f
rtl/fft/mgn_fft_twiddle_rom.v
rtl/fft/mgn_fft_cmul.v
rtl/fft/mgn_fft_delay.v
rtl/fft/mgn_fft_bf.v
rtl/fft/mgn_fft_twiddle.v
rtl/fft/mgn_fft_core.v
rtl/fft/mgn_fft_store.v
rtl/fft/mgn_fft_sched.v
rtl/fft/mgn_fft_regs.v
rtl/fft/mgn_fft.v
rtl/det/mgn_det_slot.v
rtl/det/mgn_det_shift.v
rtl/det/mgn_det_offset.v
rtl/det/mgn_det_store.v
rtl/det/mgn_det_accum.v
rtl/det/mgn_det_sqrt.v
rtl/det/mgn_det_stat.v
rtl/det/mgn_det_scan.v
rtl/det/mgn_det.v
rtl/pk/mgn_pk_log2_rom.v
rtl/pk/mgn_pk_mul.v
rtl/pk/mgn_pk_psnr.v
rtl/pk/mgn_pk_list.v
rtl/pk/mgn_pk.v
-f rtl/ctl/ctl.f
rtl/mgn_top.v
