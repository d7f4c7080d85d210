dv/tests/lib/sram_models.sv
dv/tests/gls/sram_models.sv
dv/tests/gls/mgn_gls_flop_probe.sv
dv/checkers/mgn_top_chk.sv
dv/tb/mgn_tb_player.sv
dv/tb/mgn_tb.sv
