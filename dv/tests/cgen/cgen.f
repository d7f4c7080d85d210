rtl/lib/mgn_sram_1p_cell.v
rtl/lib/mgn_ram_1p.v
rtl/lib/mgn_fifo_sync.v
-f rtl/cgen/cgen.f
dv/checkers/mgn_cycle_bound_chk.sv
dv/checkers/mgn_cgen_chk.sv
