[tasks]
abort

[options]
timeout 900
mode prove
abort: depth 4

[engines]
smtbmc yices

[script]
abort: read_slang -I. mgn_sram_1p_cell.v mgn_ram_1p.v mgn_fifo_sync.v mgn_cgen_step.v mgn_cgen_core.v mgn_cgen_arb.v mgn_cgen.v mgn_cgen_seek.v mgn_cgen_lane.v mgn_bound_formal.sv mgn_job_formal.sv mgn_cgen_prog_formal.sv --top mgn_cgen_prog_formal
prep -flatten -top mgn_cgen_prog_formal
setundef -undriven -anyseq

[files]
../../rtl/include/mgn_defs.vh
../../rtl/include/mgn_gpc_defs.vh
../../rtl/include/mgn_trk_defs.vh
../../rtl/include/mgn_cmem_word.vh
../../rtl/cgen/mgn_cgen_step.v
../../rtl/cgen/mgn_cgen_core.v
../../rtl/cgen/mgn_cgen_arb.v
../../rtl/lib/mgn_sram_1p_cell.v
../../rtl/lib/mgn_ram_1p.v
../../rtl/lib/mgn_fifo_sync.v
../../rtl/cgen/mgn_cgen.v
../../rtl/cgen/mgn_cgen_seek.v
../../rtl/cgen/mgn_cgen_lane.v
mgn_cgen_prog_formal.sv
mgn_bound_formal.sv
mgn_job_formal.sv
mgn_unit_formal_ports.svh
