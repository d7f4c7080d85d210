+incdir+rtl/include
rtl/ctl/mgn_ctl_apb.v
rtl/ctl/mgn_ctl_regs.v
rtl/ctl/mgn_ctl_check.v
rtl/ctl/mgn_ctl_queue.v
rtl/ctl/mgn_ctl_axi.v
rtl/ctl/mgn_ctl.v
