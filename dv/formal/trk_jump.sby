[tasks]
prove
progress
cover

[options]
timeout 900
prove: mode prove
prove: depth 3
progress: mode prove
progress: depth 3
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I. mgn_trk_jump.v mgn_trk_page.v mgn_trk_epoch.v mgn_trk_jump_formal.sv --top mgn_trk_jump_formal
progress: read_slang -I. -DTRK_JUMP_PROGRESS mgn_trk_jump.v mgn_trk_page.v mgn_trk_epoch.v mgn_trk_jump_formal.sv --top mgn_trk_jump_formal
cover: read_slang -I. mgn_trk_jump.v mgn_trk_page.v mgn_trk_epoch.v mgn_trk_jump_formal.sv --top mgn_trk_jump_formal
prep -top mgn_trk_jump_formal
memory_map -rom-only
setundef -undriven -anyseq

[files]
../../rtl/include/mgn_defs.vh
../../rtl/include/mgn_trk_defs.vh
../../rtl/trk/mgn_trk_jump.v
../../rtl/trk/mgn_trk_page.v
../../rtl/trk/mgn_trk_epoch.v
mgn_trk_jump_formal.sv
