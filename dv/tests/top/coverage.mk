# Line and branch coverage of the top bench under Verilator.
#   make -j6 coverage-top    build, run top_COVER_MODULES side by side and report rtl/ coverage
COVERAGE_TOP_DIR := $(BUILD)/coverage/top
COVERAGE_MIN ?= 90

# Constant tables have a line per entry and a test reaches only the entries
# that its values select, so they are left out of the totals.
COVERAGE_EXCLUDE ?= rtl/fft/mgn_fft_twiddle_rom.v,rtl/pk/mgn_pk_log2_rom.v,rtl/fe/mgn_fe_sine_rom.v,rtl/wipe/mgn_wipe_cos.v,rtl/fe/mgn_fe_notch_rom.v,rtl/icm/mgn_icm_twiddle_rom.v,rtl/trk/mgn_trk_sin.v
top_COVER_MODULES ?= $(top_MODULES)
# random short-code jobs in the coverage run (the simulator's own run keeps one)
COVERAGE_RANDOM_JOBS ?= 30
COVERAGE_BUILD_JOBS ?= $(shell nproc)

COVERAGE_ARGS = --root $(CURDIR) --build-dir $(COVERAGE_TOP_DIR) --files $(top_FILES) --toplevel $(top_TOP) \
  --env MGN_RANDOM_JOBS=$(COVERAGE_RANDOM_JOBS)

# One make job per module on a shared build, so that a parallel make shares its cores between these
# runs and the rest of CI. Modules start in the order of top_COVER_MODULES, the longest first.
comma := ,
space := $(subst ,, )
COVERAGE_RUNS = $(addprefix coverage-top-run-,$(subst $(comma), ,$(top_COVER_MODULES)))

# The module list is set by the bench after this file is read, hence the second expansion.
.SECONDEXPANSION:
.PHONY: coverage-top coverage-top-build
coverage-top: $$(COVERAGE_RUNS)
	python3 dv/tests/top/coverage.py $(COVERAGE_ARGS) --modules $(top_COVER_MODULES) --report-only \
	  --exclude $(COVERAGE_EXCLUDE) --min $(COVERAGE_MIN)

coverage-top-build:
	python3 dv/tests/top/coverage.py $(COVERAGE_ARGS) --modules $(top_COVER_MODULES) --build-only \
	  --build-jobs $(COVERAGE_BUILD_JOBS)

# A module that fails or crashes leaves no results or no coverage data, and the report step fails on that.
coverage-top-run-%: coverage-top-build
	@mkdir -p $(COVERAGE_TOP_DIR)/run-$*
	@rm -f $(COVERAGE_TOP_DIR)/run-$*/results.xml $(COVERAGE_TOP_DIR)/run-$*/coverage.dat
	-python3 dv/tests/top/coverage.py $(COVERAGE_ARGS) --modules $* --skip-build --worker \
	  --run-dir $(COVERAGE_TOP_DIR)/run-$* > $(COVERAGE_TOP_DIR)/worker-$*.log 2>&1

# Jobs of nearly 2,000 passes under Verilator without coverage (by hand, about 20 minutes)
LONG_TOP_DIR := $(BUILD)/long/top

.PHONY: test-top-long
test-top-long:
	python3 dv/tests/top/long_run.py --root $(CURDIR) --build-dir $(LONG_TOP_DIR) --files $(top_FILES) \
	  --toplevel $(top_TOP) --modules test_top_long
