[tasks]
prove

[options]
timeout 900
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I. mgn_fifo_sync.v mgn_ctl_axi.v mgn_ctl_drain_formal.sv --top mgn_ctl_drain_formal
prep -top mgn_ctl_drain_formal
setundef -undriven -anyseq

[files]
../../rtl/include/mgn_defs.vh
../../rtl/lib/mgn_fifo_sync.v
../../rtl/ctl/mgn_ctl_axi.v
mgn_ctl_drain_formal.sv
mgn_ctl_formal_env.svh
