[tasks]
prove
reach

[options]
timeout 900
prove: mode prove
prove: depth 2
reach: mode bmc
reach: depth 160
reach: expect fail

[engines]
prove: smtbmc yices
reach: abc bmc3

[script]
prove: read_slang -I. mgn_fifo_sync.v mgn_ram_2p.v mgn_ctl_queue.v mgn_ctl_axi.v mgn_ctl_progress_formal.sv --top mgn_ctl_progress_formal
reach: read_slang -I. -DCTL_REACH mgn_fifo_sync.v mgn_ram_2p.v mgn_ctl_queue.v mgn_ctl_axi.v mgn_ctl_progress_formal.sv --top mgn_ctl_progress_formal
prep -top mgn_ctl_progress_formal
setundef -undriven -anyseq
# abc works on gates, and it refuses the undefined bits that shifts leave
reach: flatten
reach: memory_map
reach: opt -full
reach: techmap
reach: opt -fast
reach: setundef -anyseq

[files]
../../rtl/include/mgn_defs.vh
../../rtl/lib/mgn_fifo_sync.v
lib/mgn_ram_2p.v
../../rtl/ctl/mgn_ctl_queue.v
../../rtl/ctl/mgn_ctl_axi.v
mgn_ctl_progress_formal.sv
mgn_ctl_formal_ports.svh
mgn_ctl_formal_env.svh
