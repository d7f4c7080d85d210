# M12: the constant tw_inv of a stage without a twiddle in mgn_fft_core. The
# butterflies and twiddles are unchanged and are read as black boxes, so only
# the stage wiring of the core is compared, with registers matched by name.
# No stage reads tw_inv of a stage without a twiddle.

[gold]
read_verilog -lib -I . rtl/fft/mgn_fft_bf.v rtl/fft/mgn_fft_twiddle.v
read_verilog -I . gold.v
prep -top mgn_fft_core

[gate]
read_verilog -lib -I . rtl/fft/mgn_fft_bf.v rtl/fft/mgn_fft_twiddle.v
read_verilog -I . gate.v
prep -top mgn_fft_core

# tw_inv itself differs, so it is left unmatched and only what it drives is
# compared
[match mgn_fft_core]
gold-nomatch tw_inv*

[strategy sat]
use sat
depth 1
