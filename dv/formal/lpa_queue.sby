[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -I. mgn_ram_2p.v mgn_lpa_queue.v mgn_lpa_queue_formal.sv --top mgn_lpa_queue_formal
prep -top mgn_lpa_queue_formal
setundef -undriven -anyseq

[files]
../../rtl/include/mgn_defs.vh
../../rtl/include/mgn_lpa_defs.vh
../../rtl/lib/mgn_ram_2p.v
../../rtl/lpa/mgn_lpa_queue.v
mgn_lpa_queue_formal.sv
