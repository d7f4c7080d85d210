[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24
# the trace of the whole engine takes longer to write than to find
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -I. mgn_ram_1p.v mgn_lpa_mul.v mgn_lpa_div.v mgn_lpa_cordic.v mgn_lpa_disc.v mgn_lpa_lock.v mgn_lpa_chan.v mgn_lpa_bitsync.v mgn_lpa_engine.v mgn_lpa_engine_formal.sv --top mgn_lpa_engine_formal
prep -top mgn_lpa_engine_formal
setundef -undriven -anyseq

[files]
../../rtl/include/mgn_defs.vh
../../rtl/include/mgn_lpa_defs.vh
lib/mgn_ram_1p.v
../../rtl/lpa/mgn_lpa_mul.v
../../rtl/lpa/mgn_lpa_div.v
../../rtl/lpa/mgn_lpa_cordic.v
../../rtl/lpa/mgn_lpa_disc.v
../../rtl/lpa/mgn_lpa_lock.v
../../rtl/lpa/mgn_lpa_chan.v
../../rtl/lpa/mgn_lpa_bitsync.v
../../rtl/lpa/mgn_lpa_engine.v
mgn_lpa_engine_formal.sv
