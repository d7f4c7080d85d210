-f rtl/det/det.f
rtl/pk/mgn_pk_log2_rom.v
rtl/pk/mgn_pk_mul.v
rtl/pk/mgn_pk_psnr.v
rtl/pk/mgn_pk_list.v
rtl/pk/mgn_pk.v
dv/tests/det/mgn_det_tb.v
dv/checkers/mgn_det_chk.sv
dv/checkers/mgn_pk_chk.sv
