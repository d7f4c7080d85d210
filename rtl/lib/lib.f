+incdir+rtl/include
rtl/lib/mgn_sync2.v
rtl/lib/mgn_rst_sync.v
rtl/lib/mgn_fifo_sync.v
rtl/lib/mgn_fifo_async.v
rtl/lib/mgn_sram_1p_cell.v
rtl/lib/mgn_sram_2p_cell.v
rtl/lib/mgn_ram_1p.v
rtl/lib/mgn_ram_2p.v
