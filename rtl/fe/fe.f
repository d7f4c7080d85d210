+incdir+rtl/include
rtl/fe/mgn_fe_sine_rom.v
rtl/fe/mgn_fe_capture.v
rtl/fe/mgn_fe_tick.v
rtl/fe/mgn_fe_hist.v
rtl/fe/mgn_fe_decim.v
rtl/fe/mgn_fe_stream.v
rtl/fe/mgn_fe_notch_rom.v
rtl/fe/mgn_fe_notch.v
rtl/fe/mgn_fe_chain.v
rtl/fe/mgn_fe_regs.v
rtl/fe/mgn_fe.v
