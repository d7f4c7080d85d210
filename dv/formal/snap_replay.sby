[tasks]
prove
prove_4m
prove_2m
cover

[options]
timeout 1800
prove: mode prove
prove: depth 2
prove_4m: mode prove
prove_4m: depth 2
prove_2m: mode prove
prove_2m: depth 2
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I. -DSNAP_RATE=2'd2 -DSNAP_STEP=4'd1 mgn_snap_capture.v mgn_snap_reader.v mgn_snap.v mgn_ram_1p.v mgn_snap_formal_reader.sv mgn_snap_formal.sv --top mgn_snap_formal
prove_4m: read_slang -I. -DSNAP_RATE=2'd1 -DSNAP_STEP=4'd5 mgn_snap_capture.v mgn_snap_reader.v mgn_snap.v mgn_ram_1p.v mgn_snap_formal_reader.sv mgn_snap_formal.sv --top mgn_snap_formal
prove_2m: read_slang -I. -DSNAP_RATE=2'd0 -DSNAP_STEP=4'd10 mgn_snap_capture.v mgn_snap_reader.v mgn_snap.v mgn_ram_1p.v mgn_snap_formal_reader.sv mgn_snap_formal.sv --top mgn_snap_formal
cover: read_slang -I. -DSNAP_RATE=2'd2 -DSNAP_STEP=4'd1 mgn_snap_capture.v mgn_snap_reader.v mgn_snap.v mgn_ram_1p.v mgn_snap_formal_reader.sv mgn_snap_formal.sv --top mgn_snap_formal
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
