[tasks]
abort
follow
done

[options]
timeout 900
mode prove
abort: depth 10
follow: depth 4
done: depth 4

[engines]
abort: smtbmc yices
follow: smtbmc yices
done: abc pdr

[script]
abort: read_slang -I. mgn_fifo_sync.v mgn_ram_1p.v mgn_ram_2p.v mgn_gpc_fifo.v mgn_gpc_mac.v mgn_gpc_dft.v mgn_gpc_comb.v mgn_gpc_regs.v mgn_gpc.v mgn_bound_formal.sv mgn_job_formal.sv mgn_gpc_prog_formal.sv --top mgn_gpc_prog_formal
follow: read_slang -I. -DGPC_DONE -DGPC_FOLLOW -DGPC_DONE_BOUND=1 mgn_fifo_sync.v mgn_ram_1p.v mgn_ram_2p.v mgn_gpc_fifo.v mgn_gpc_mac.v mgn_gpc_dft.v mgn_gpc_comb.v mgn_gpc_regs.v mgn_gpc.v mgn_bound_formal.sv mgn_job_formal.sv mgn_gpc_prog_formal.sv --top mgn_gpc_prog_formal
done: read_slang -I. -DGPC_DONE mgn_fifo_sync.v mgn_ram_1p.v mgn_ram_2p.v mgn_gpc_fifo.v mgn_gpc_mac.v mgn_gpc_dft.v mgn_gpc_comb.v mgn_gpc_regs.v mgn_gpc.v mgn_bound_formal.sv mgn_job_formal.sv mgn_gpc_prog_formal.sv --top mgn_gpc_prog_formal
prep -flatten -top mgn_gpc_prog_formal
setundef -undriven -anyseq
done: memory_map
done: opt -full
done: techmap
done: opt -fast
done: setundef -anyseq

[files]
../../rtl/include/mgn_defs.vh
../../rtl/include/mgn_gpc_defs.vh
../../rtl/include/mgn_trk_defs.vh
../../rtl/lib/mgn_fifo_sync.v
lib/mgn_ram_1p.v
lib/mgn_ram_2p.v
../../rtl/gpc/mgn_gpc_fifo.v
../../rtl/gpc/mgn_gpc_mac.v
../../rtl/gpc/mgn_gpc_dft.v
../../rtl/gpc/mgn_gpc_comb.v
../../rtl/gpc/mgn_gpc_regs.v
../../rtl/gpc/mgn_gpc.v
mgn_gpc_prog_formal.sv
mgn_bound_formal.sv
mgn_job_formal.sv
mgn_unit_formal_ports.svh
