[tasks]
prove

[options]
timeout 900
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I. mgn_cgen_arb.v mgn_cgen_arb_formal.sv --top mgn_cgen_arb_formal
prep -top mgn_cgen_arb_formal
setundef -undriven -anyseq

[files]
../../rtl/cgen/mgn_cgen_arb.v
mgn_cgen_arb_formal.sv
