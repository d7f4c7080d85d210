[tasks]
abort
done

[options]
timeout 900
mode prove
abort: depth 4
done: depth 4

[engines]
abort: smtbmc yices
done: abc pdr

[script]
abort: read_slang -I. mgn_fifo_sync.v mgn_ram_1p.v mgn_det_slot.v mgn_det_shift.v mgn_det_term.v mgn_det_offset.v mgn_det_store.v mgn_det_accum.v mgn_det_seg.v mgn_det_sqrt.v mgn_det_stat.v mgn_det_scan.v mgn_det_tap.v mgn_det_grid.v mgn_det_regs.v mgn_det.v mgn_bound_formal.sv mgn_job_formal.sv mgn_det_prog_formal.sv --top mgn_det_prog_formal
done: read_slang -I. -DDET_DONE mgn_fifo_sync.v mgn_ram_1p.v mgn_det_slot.v mgn_det_shift.v mgn_det_term.v mgn_det_offset.v mgn_det_store.v mgn_det_accum.v mgn_det_seg.v mgn_det_sqrt.v mgn_det_stat.v mgn_det_scan.v mgn_det_tap.v mgn_det_grid.v mgn_det_regs.v mgn_det.v mgn_bound_formal.sv mgn_job_formal.sv mgn_det_prog_formal.sv --top mgn_det_prog_formal
prep -flatten -top mgn_det_prog_formal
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
../../rtl/det/mgn_det_slot.v
../../rtl/det/mgn_det_shift.v
../../rtl/det/mgn_det_term.v
../../rtl/det/mgn_det_offset.v
../../rtl/det/mgn_det_store.v
../../rtl/det/mgn_det_accum.v
../../rtl/det/mgn_det_seg.v
../../rtl/det/mgn_det_sqrt.v
../../rtl/det/mgn_det_stat.v
../../rtl/det/mgn_det_scan.v
../../rtl/det/mgn_det_tap.v
../../rtl/det/mgn_det_grid.v
../../rtl/det/mgn_det_regs.v
../../rtl/det/mgn_det.v
mgn_det_prog_formal.sv
mgn_bound_formal.sv
mgn_job_formal.sv
mgn_unit_formal_ports.svh
