# Grid accumulation bench, with the peak search behind it for the job-level tests
det_TOP := mgn_det_tb
det_FILES := dv/tests/det/det.f
det_MODULES := test_det,test_detpk,test_det_seg
det_SEEDS := 1
det_TIMEOUT := 900
det_EXTRA := -I rtl/include

# The 2,000-pass noise jobs are about a million cycles, so they get their own run
.PHONY: test-det-long
test-det: test-det-long
test-det-long: det_MODULES := test_det_long
test-det-long: det_TIMEOUT := 3000
test-det-long:
	$(call sim_run,det,1,$(BUILD)/sim/det/long)
