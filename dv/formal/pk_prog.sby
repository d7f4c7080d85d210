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
abort: read_slang -I. mgn_det_offset.v mgn_pk_log2_rom.v mgn_pk_mul.v mgn_pk_psnr.v mgn_pk_list.v mgn_pk_noise.v mgn_pk_tick.v mgn_pk_report.v mgn_pk.v mgn_bound_formal.sv mgn_job_formal.sv mgn_pk_prog_formal.sv --top mgn_pk_prog_formal
done: read_slang -I. -DPK_DONE mgn_det_offset.v mgn_pk_log2_rom.v mgn_pk_mul.v mgn_pk_psnr.v mgn_pk_list.v mgn_pk_noise.v mgn_pk_tick.v mgn_pk_report.v mgn_pk.v mgn_bound_formal.sv mgn_job_formal.sv mgn_pk_prog_formal.sv --top mgn_pk_prog_formal
prep -flatten -top mgn_pk_prog_formal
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
../../rtl/det/mgn_det_offset.v
../../rtl/pk/mgn_pk_log2_rom.v
../../rtl/pk/mgn_pk_mul.v
../../rtl/pk/mgn_pk_psnr.v
../../rtl/pk/mgn_pk_list.v
../../rtl/pk/mgn_pk_noise.v
../../rtl/pk/mgn_pk_tick.v
../../rtl/pk/mgn_pk_report.v
../../rtl/pk/mgn_pk.v
mgn_pk_prog_formal.sv
mgn_bound_formal.sv
mgn_job_formal.sv
mgn_unit_formal_ports.svh
