# Control and data movement
ctl_TOP     := mgn_ctl
ctl_FILES   := dv/tests/ctl/ctl.f
ctl_MODULES := test_ctl_regs,test_ctl_jobs,test_ctl_traffic
ctl_SEEDS   := 1 2
ctl_TIMEOUT := 900
ctl_EXTRA   := -I rtl/include
