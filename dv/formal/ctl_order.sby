[tasks]
prove
abort_wait
reach_report reach
reach_flight reach

[options]
timeout 900
prove: mode prove
prove: depth 4
abort_wait: mode prove
abort_wait: depth 2
reach: mode bmc
reach: depth 200
reach: expect fail

[engines]
prove: smtbmc bitwuzla
abort_wait: smtbmc yices
reach: abc bmc3

[script]
prove: read_slang -I. -DCTL_SAFETY mgn_fifo_sync.v mgn_ram_2p.v mgn_ctl_queue.v mgn_ctl_axi.v mgn_ctl_formal.sv --top mgn_ctl_formal
abort_wait: read_slang -I. -DCTL_ABORT_WAIT mgn_fifo_sync.v mgn_ram_2p.v mgn_ctl_queue.v mgn_ctl_axi.v mgn_ctl_formal.sv --top mgn_ctl_formal
reach_report: read_slang -I. -DCTL_REACH mgn_fifo_sync.v mgn_ram_2p.v mgn_ctl_queue.v mgn_ctl_axi.v mgn_ctl_formal.sv --top mgn_ctl_formal
reach_flight: read_slang -I. -DCTL_REACH -DCTL_REACH_FLIGHT mgn_fifo_sync.v mgn_ram_2p.v mgn_ctl_queue.v mgn_ctl_axi.v mgn_ctl_formal.sv --top mgn_ctl_formal
prep -top mgn_ctl_formal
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
mgn_ctl_formal.sv
mgn_ctl_formal_ports.svh
mgn_ctl_formal_env.svh
