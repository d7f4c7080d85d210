[tasks]
prove
judge
cover

[options]
timeout 900
prove: mode prove
prove: depth 3
judge: mode prove
judge: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I. mgn_ram_1p.v mgn_lpa_spm.v mgn_lpa_spm_formal.sv --top mgn_lpa_spm_formal
judge: read_slang -I. -DSPM_JUDGE mgn_ram_1p.v mgn_lpa_spm.v mgn_lpa_spm_formal.sv --top mgn_lpa_spm_formal
cover: read_slang -I. mgn_ram_1p.v mgn_lpa_spm.v mgn_lpa_spm_formal.sv --top mgn_lpa_spm_formal
prep -top mgn_lpa_spm_formal
memory_map -rom-only
setundef -undriven -anyseq

[files]
../../rtl/include/mgn_defs.vh
../../rtl/include/mgn_lpa_defs.vh
lib/mgn_ram_1p.v
../../rtl/lpa/mgn_lpa_spm.v
mgn_lpa_spm_formal.sv
