[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -I. mgn_snap_capture.v mgn_snap_reader.v mgn_snap.v mgn_ram_1p.v mgn_snap_formal_reader.sv mgn_snap_formal.sv --top mgn_snap_formal
prep -top mgn_snap_formal
setundef -undriven -anyseq

[files]
../../rtl/include/mgn_defs.vh
../../rtl/snap/mgn_snap_capture.v
../../rtl/snap/mgn_snap_reader.v
../../rtl/snap/mgn_snap.v
lib/mgn_ram_1p.v
mgn_snap_formal_reader.sv
mgn_snap_formal.sv
