-f rtl/lib/lib.f
-f rtl/cgen/cgen.f
-f rtl/trk/trk.f
dv/checkers/mgn_trk_chk.sv
dv/tests/trk/mgn_trk_player.sv
dv/tests/trk/mgn_trk_mem.sv
dv/tests/trk/mgn_trk_log.sv
dv/tests/trk/mgn_trk_tb.sv
