# Grid accumulation bench, with the peak search behind it for the job-level tests
det_TOP := mgn_det_tb
det_FILES := dv/tests/det/det.f
det_MODULES := test_det,test_detpk
det_SEEDS := 1
det_TIMEOUT := 900
det_EXTRA := -I rtl/include
