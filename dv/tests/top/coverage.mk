# Line and branch coverage of the top bench under Verilator.
#   make coverage-top    build, run top_COVER_MODULES and report rtl/ coverage
COVERAGE_TOP_DIR := $(BUILD)/coverage/top
COVERAGE_MIN ?= 90

# Constant tables have a line per entry and a test reaches only the entries
# that its values select, so they are left out of the totals.
COVERAGE_EXCLUDE ?= rtl/fft/mgn_fft_twiddle_rom.v,rtl/pk/mgn_pk_log2_rom.v,rtl/fe/mgn_fe_sine_rom.v,rtl/wipe/mgn_wipe_cos.v,rtl/fe/mgn_fe_notch_rom.v,rtl/icm/mgn_icm_twiddle_rom.v,rtl/trk/mgn_trk_sin.v
top_COVER_MODULES ?= $(top_MODULES)
# random short-code jobs in the coverage run (the simulator's own run keeps one)
COVERAGE_RANDOM_JOBS ?= 30
COVERAGE_JOBS ?= 6

.PHONY: coverage-top
coverage-top:
	python3 dv/tests/top/coverage.py --root $(CURDIR) --build-dir $(COVERAGE_TOP_DIR) \
	  --files $(top_FILES) --toplevel $(top_TOP) --modules $(top_COVER_MODULES) \
	  --exclude $(COVERAGE_EXCLUDE) --min $(COVERAGE_MIN) --env MGN_RANDOM_JOBS=$(COVERAGE_RANDOM_JOBS) \
	  --jobs $(COVERAGE_JOBS)

# Jobs of nearly 2,000 passes under Verilator without coverage (by hand, about 20 minutes)
LONG_TOP_DIR := $(BUILD)/long/top

.PHONY: test-top-long
test-top-long:
	python3 dv/tests/top/long_run.py --root $(CURDIR) --build-dir $(LONG_TOP_DIR) --files $(top_FILES) \
	  --toplevel $(top_TOP) --modules test_top_long
