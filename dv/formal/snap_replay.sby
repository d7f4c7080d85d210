[tasks]
cap_a_20m cap_a u20m proof invariant
cap_a_4m cap_a u4m proof invariant
cap_a_2m cap_a u2m proof invariant
cap_b_20m cap_b u20m proof invariant
cap_b_4m cap_b u4m proof invariant
cap_b_2m cap_b u2m proof invariant
cap_c_20m cap_c u20m proof invariant
cap_c_4m cap_c u4m proof invariant
cap_c_2m cap_c u2m proof invariant
cap_d_20m cap_d u20m proof invariant
cap_d_4m cap_d u4m proof invariant
cap_d_2m cap_d u2m proof invariant
cap_e_20m cap_e u20m proof invariant
cap_e_4m cap_e u4m proof invariant
cap_e_2m cap_e u2m proof invariant
rd_a_20m rd_a u20m proof invariant
rd_a_4m rd_a u4m proof invariant
rd_a_2m rd_a u2m proof invariant
rd_b_20m rd_b u20m proof invariant
rd_b_4m rd_b u4m proof invariant
rd_b_2m rd_b u2m proof invariant
rd_c_20m rd_c u20m proof invariant
rd_c_4m rd_c u4m proof invariant
rd_c_2m rd_c u2m proof invariant
rd_d_20m rd_d u20m proof invariant
rd_d_4m rd_d u4m proof invariant
rd_d_2m rd_d u2m proof invariant
exact_20m exact u20m proof lemma
exact_4m exact u4m proof lemma
exact_2m exact u2m proof lemma
distance_20m distance u20m proof lemma
window_20m window u20m proof lemma
distance_4m distance u4m proof lemma
window_4m window u4m proof lemma
distance_2m distance u2m proof lemma
window_2m window u2m proof lemma
onword_20m onword u20m proof lemma
onword_4m onword u4m proof lemma
onword_2m onword u2m proof lemma
replay_20m replay u20m proof lemma
replay_4m replay u4m proof lemma
replay_2m replay u2m proof lemma
scale_20m scale s20m
scale_4m scale s4m
scale_2m scale s2m
cover u20m
cover_4m u4m cover4
cover_2m u2m cover4

[options]
proof: timeout 1500
scale: timeout 1500
cover: timeout 600
proof: mode prove
scale: mode prove
invariant: depth 2
exact: depth 2
distance: depth 1
window: depth 2
onword: depth 2
replay: depth 2
scale: depth 1
cover: mode cover
cover: depth 14
cover4: mode cover
cover4: depth 40
cover4: timeout 900

[engines]
smtbmc bitwuzla

[script]
u20m: read_slang -I. -DSNAP_RATE=2'd2 -DSNAP_STEP=4'd1 mgn_snap_capture.v mgn_snap_reader.v mgn_snap.v mgn_ram_1p.v mgn_snap_formal_reader.sv mgn_snap_formal.sv --top mgn_snap_formal
u4m: read_slang -I. -DSNAP_RATE=2'd1 -DSNAP_STEP=4'd5 mgn_snap_capture.v mgn_snap_reader.v mgn_snap.v mgn_ram_1p.v mgn_snap_formal_reader.sv mgn_snap_formal.sv --top mgn_snap_formal
u2m: read_slang -I. -DSNAP_RATE=2'd0 -DSNAP_STEP=4'd10 mgn_snap_capture.v mgn_snap_reader.v mgn_snap.v mgn_ram_1p.v mgn_snap_formal_reader.sv mgn_snap_formal.sv --top mgn_snap_formal
s20m: read_slang -DSNAP_STEP=4'd1 mgn_snap_formal_scale.sv --top mgn_snap_formal_scale
s4m: read_slang -DSNAP_STEP=4'd5 mgn_snap_formal_scale.sv --top mgn_snap_formal_scale
s2m: read_slang -DSNAP_STEP=4'd10 mgn_snap_formal_scale.sv --top mgn_snap_formal_scale
proof: prep -top mgn_snap_formal
cover: prep -top mgn_snap_formal
cover4: prep -top mgn_snap_formal
scale: prep -top mgn_snap_formal_scale
proof: chformal -cover -remove
lemma: chformal -assume -remove mgn_snap_formal/invariants_earlier
exact: chformal -assert2assume mgn_snap_formal/inv_* mgn_snap_formal/u_reader*_inv.inv_*
window: chformal -assert2assume mgn_snap_formal/inv_* mgn_snap_formal/u_reader*_inv.inv_* mgn_snap_formal/lemma_last_exact
distance: chformal -assert2assume mgn_snap_formal/inv_step mgn_snap_formal/inv_rate_* mgn_snap_formal/u_reader*_inv.inv_reader_step mgn_snap_formal/lemma_last_exact mgn_snap_formal/u_reader*_inv.lemma_reader_exact mgn_snap_formal/u_reader*_inv.lemma_reader_scale
onword: chformal -assert2assume mgn_snap_formal/inv_* mgn_snap_formal/u_reader*_inv.inv_* mgn_snap_formal/lemma_last_exact mgn_snap_formal/u_reader*_inv.lemma_*
replay: chformal -assert2assume mgn_snap_formal/inv_* mgn_snap_formal/u_reader*_inv.inv_* mgn_snap_formal/lemma_* mgn_snap_formal/u_reader*_inv.lemma_*
distance: chformal -assert -early
cap_a: select -set keep mgn_snap_formal/inv_step mgn_snap_formal/inv_t0_range mgn_snap_formal/inv_unwrapped mgn_snap_formal/inv_wrapped mgn_snap_formal/inv_oldest mgn_snap_formal/inv_fill_count mgn_snap_formal/inv_fill_first mgn_snap_formal/inv_unwritten mgn_snap_formal/inv_rate_step mgn_snap_formal/inv_rate_reader0 mgn_snap_formal/inv_rate_reader1
cap_b: select -set keep mgn_snap_formal/inv_numbers mgn_snap_formal/inv_last
cap_c: select -set keep mgn_snap_formal/inv_pending
cap_e: select -set keep mgn_snap_formal/inv_fill_expect
cap_d: select -set keep mgn_snap_formal/inv_watch
rd_a: select -set keep mgn_snap_formal/u_reader*_inv.inv_reader_step mgn_snap_formal/u_reader*_inv.inv_reader_offset mgn_snap_formal/u_reader*_inv.inv_reader_plain mgn_snap_formal/u_reader*_inv.inv_reader_taken mgn_snap_formal/u_reader*_inv.inv_reader_count mgn_snap_formal/u_reader*_inv.inv_reader_finish
rd_b: select -set keep mgn_snap_formal/u_reader*_inv.inv_reader_radix
rd_c: select -set keep mgn_snap_formal/u_reader0_inv.inv_reader_issue
rd_d: select -set keep mgn_snap_formal/u_reader1_inv.inv_reader_issue
exact: select -set keep mgn_snap_formal/lemma_last_exact mgn_snap_formal/u_reader*_inv.lemma_reader_exact
window: select -set keep mgn_snap_formal/u_reader*_inv.lemma_reader_in_window
distance: select -set keep mgn_snap_formal/u_reader*_inv.lemma_reader_distance
onword: select -set keep mgn_snap_formal/lemma_rd0_on_watch mgn_snap_formal/lemma_rd1_on_watch
replay: select -set keep mgn_snap_formal/rd0_reads_written_sample mgn_snap_formal/rd1_reads_written_sample
proof: chformal -assert -remove t:$check @keep %d
setundef -undriven -anyseq

[files]
../../rtl/include/mgn_defs.vh
../../rtl/include/mgn_tick.vh
../../rtl/snap/mgn_snap_capture.v
../../rtl/snap/mgn_snap_reader.v
../../rtl/snap/mgn_snap.v
lib/mgn_ram_1p.v
mgn_snap_formal_reader.sv
mgn_snap_formal.sv
mgn_snap_formal_scale.sv
mgn_snap_formal_ticks.svh
