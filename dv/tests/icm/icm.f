+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/icm/icm.f
rtl/fft/mgn_fft_excise.v
dv/checkers/mgn_icm_chk.sv
dv/tests/icm/mgn_icm_tb.sv
