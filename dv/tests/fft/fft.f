-f rtl/lib/lib.f
-f rtl/fft/fft.f
dv/checkers/mgn_cycle_bound_chk.sv
dv/checkers/mgn_fft_chk.sv
dv/tests/fft/mgn_fft_tb.sv
