[tasks]
age

[options]
timeout 3600
mode bmc
depth 190

[engines]
abc bmc3

[script]
read_slang -I. -DCTL_PROGRESS -DCTL_FAIR -DCTL_ABORT_WAIT_W=2 -DCTL_AGE_BASE=100 -DCTL_STALL_MAX=1 mgn_fifo_sync.v mgn_ram_2p.v mgn_ctl_queue.v mgn_ctl_axi.v mgn_ctl_formal.sv --top mgn_ctl_formal
prep -top mgn_ctl_formal
setundef -undriven -anyseq
# abc works on gates, and it refuses the undefined bits that shifts leave
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/mgn_defs.vh
../../rtl/lib/mgn_fifo_sync.v
lib/mgn_ram_2p.v
../../rtl/ctl/mgn_ctl_queue.v
../../rtl/ctl/mgn_ctl_axi.v
mgn_ctl_formal.sv
