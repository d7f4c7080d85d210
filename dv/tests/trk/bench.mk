# Tracking unit bench: mgn_trk with a stream player and an event log
trk_TOP := mgn_trk_tb
trk_FILES := dv/tests/trk/trk.f
trk_DUT := mgn_trk
trk_MODULES := test_trk
trk_SEEDS := 1
trk_TIMEOUT := 1500
trk_EXTRA := -I rtl/include

# The same bench under Verilator with the checkers in, to catch what only one simulator reports.
.PHONY: test-trk-verilator
test-trk-verilator:
	python3 dv/tests/top/long_run.py --root $(CURDIR) --build-dir $(BUILD)/verilator/trk --files dv/tests/trk/trk.f \
	  --toplevel mgn_trk_tb --modules test_trk --tests dv/tests/trk --build-jobs 2
