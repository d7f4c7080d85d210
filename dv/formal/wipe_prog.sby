[tasks]
abort

[options]
timeout 900
mode prove
abort: depth 13

[engines]
smtbmc yices

[script]
abort: read_slang -I. mgn_fifo_sync.v mgn_ram_1p.v mgn_wipe_cos.v mgn_wipe_mul.v mgn_wipe_setup.v mgn_wipe_update.v mgn_wipe_fill.v mgn_wipe_store.v mgn_wipe_regs.v mgn_wipe.v mgn_bound_formal.sv mgn_job_formal.sv mgn_wipe_prog_formal.sv --top mgn_wipe_prog_formal
prep -flatten -top mgn_wipe_prog_formal
setundef -undriven -anyseq

[files]
../../rtl/include/mgn_defs.vh
../../rtl/include/mgn_gpc_defs.vh
../../rtl/include/mgn_trk_defs.vh
../../rtl/include/mgn_boc.vh
../../rtl/lib/mgn_fifo_sync.v
lib/mgn_ram_1p.v
../../rtl/wipe/mgn_wipe_cos.v
../../rtl/wipe/mgn_wipe_mul.v
../../rtl/wipe/mgn_wipe_setup.v
../../rtl/wipe/mgn_wipe_update.v
../../rtl/wipe/mgn_wipe_fill.v
../../rtl/wipe/mgn_wipe_store.v
../../rtl/wipe/mgn_wipe_regs.v
../../rtl/wipe/mgn_wipe.v
mgn_wipe_prog_formal.sv
mgn_bound_formal.sv
mgn_job_formal.sv
mgn_unit_formal_ports.svh
