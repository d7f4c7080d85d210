[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 48

[engines]
smtbmc bitwuzla

[script]
read_slang -I. mgn_snap_reader.v mgn_snap_formal_bound.sv --top mgn_snap_formal_bound
prep -top mgn_snap_formal_bound
setundef -undriven -anyseq

[files]
../../rtl/include/mgn_defs.vh
../../rtl/include/mgn_tick.vh
../../rtl/snap/mgn_snap_reader.v
mgn_snap_formal_bound.sv
