[tasks]
abort

[options]
timeout 900
mode prove
abort: depth 6

[engines]
smtbmc yices

[script]
abort: read_slang -I. mgn_ram_1p.v mgn_ram_2p.v mgn_fft_twiddle_rom.v mgn_fft_cmul.v mgn_fft_delay.v mgn_fft_bf.v mgn_fft_twiddle.v mgn_fft_core.v mgn_fft_store.v mgn_fft_sched.v mgn_fft_regs.v mgn_fft_excise.v mgn_fft.v mgn_bound_formal.sv mgn_job_formal.sv mgn_fft_prog_formal.sv --top mgn_fft_prog_formal
prep -flatten -top mgn_fft_prog_formal
setundef -undriven -anyseq

[files]
../../rtl/include/mgn_defs.vh
../../rtl/include/mgn_gpc_defs.vh
../../rtl/include/mgn_trk_defs.vh
lib/mgn_ram_1p.v
lib/mgn_ram_2p.v
../../rtl/fft/mgn_fft_twiddle_rom.v
../../rtl/fft/mgn_fft_cmul.v
../../rtl/fft/mgn_fft_delay.v
../../rtl/fft/mgn_fft_bf.v
../../rtl/fft/mgn_fft_twiddle.v
../../rtl/fft/mgn_fft_core.v
../../rtl/fft/mgn_fft_store.v
../../rtl/fft/mgn_fft_sched.v
../../rtl/fft/mgn_fft_regs.v
../../rtl/fft/mgn_fft_excise.v
../../rtl/fft/mgn_fft.v
mgn_fft_prog_formal.sv
mgn_bound_formal.sv
mgn_job_formal.sv
mgn_unit_formal_ports.svh
