[tasks]
prove
cover
cover_drop

[options]
timeout 900
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30
cover_drop: mode cover
cover_drop: depth 38

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I. mgn_ram_1p.v mgn_ram_2p.v mgn_lpa_queue.v mgn_lpa_spm.v mgn_lpa_queue_formal.sv mgn_lpa_wait_formal.sv --top mgn_lpa_wait_formal
cover: read_slang -I. -DQUEUE_COVERS_OFF mgn_ram_1p.v mgn_ram_2p.v mgn_lpa_queue.v mgn_lpa_spm.v mgn_lpa_queue_formal.sv mgn_lpa_wait_formal.sv --top mgn_lpa_wait_formal
cover_drop: read_slang -I. -DQUEUE_COVERS_OFF -DWAIT_COVER_DROP mgn_ram_1p.v mgn_ram_2p.v mgn_lpa_queue.v mgn_lpa_spm.v mgn_lpa_queue_formal.sv mgn_lpa_wait_formal.sv --top mgn_lpa_wait_formal
prep -top mgn_lpa_wait_formal
memory_map -rom-only
setundef -undriven -anyseq

[files]
../../rtl/include/mgn_defs.vh
../../rtl/include/mgn_lpa_defs.vh
lib/mgn_ram_1p.v
../../rtl/lib/mgn_ram_2p.v
../../rtl/lpa/mgn_lpa_queue.v
../../rtl/lpa/mgn_lpa_spm.v
mgn_lpa_queue_formal.sv
mgn_lpa_wait_formal.sv
