+incdir+rtl/include
rtl/lpa/mgn_lpa_queue.v
rtl/lpa/mgn_lpa_cordic.v
rtl/lpa/mgn_lpa_div.v
rtl/lpa/mgn_lpa_mul.v
rtl/lpa/mgn_lpa_bitsync.v
rtl/lpa/mgn_lpa_lock.v
rtl/lpa/mgn_lpa_chan.v
rtl/lpa/mgn_lpa_disc.v
rtl/lpa/mgn_lpa_engine.v
rtl/lpa/mgn_lpa_spm.v
rtl/lpa/mgn_lpa_time.v
rtl/lpa/mgn_lpa_handoff.v
rtl/lpa/mgn_lpa_regs.v
rtl/lpa/mgn_lpa.v
