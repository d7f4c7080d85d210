# Simulator recipes for the cocotb benches.
# A bench lives in dv/tests/<name>/ with a bench.mk that sets
#   <name>_TOP      toplevel module
#   <name>_FILES    file list (.f) relative to the repository root
#   <name>_MODULES  comma-separated cocotb test modules
#   <name>_SEEDS    seeds to run (default 1)
#   <name>_DUT      module that starts from a random state (default: the toplevel)
#   <name>_FROM_X   set: every variable starts unknown instead, for power-up tests
# TESTCASES=a,b on the make command line runs only those tests of the modules.

SIM_PYTHON   := $(shell python3 -c 'import sys; print(sys.executable)')
SIM_VPI      := $(shell cocotb-config --lib-name-path vpi icarus 2>/dev/null)
SIM_LIBPY    := $(shell python3 -m cocotb_tools.config --libpython 2>/dev/null)
SIM_ENTRY    := $(shell python3 -m cocotb_tools.config --pygpi-entry-point 2>/dev/null)
SIM_PYPATH   := $(CURDIR)/dv/model:$(CURDIR)/dv/tests/common
sim_comma    := ,
SIM_FILTER    = $(if $(TESTCASES),COCOTB_TEST_FILTER='\.($(subst $(sim_comma),|,$(TESTCASES)))$$')

# $(call sim_run,bench,seed,build_dir)
define sim_run
	@mkdir -p $(3)
	@test -n "$(SIM_VPI)" || { echo "cocotb is not installed"; exit 1; }
	rm -f $(3)/results.xml; \
	  COCOTB_TEST_MODULES=$($(1)_MODULES) COCOTB_TOPLEVEL=$($(1)_TOP) \
	  COCOTB_RANDOM_SEED=$(2) COCOTB_RESULTS_FILE=$(3)/results.xml $(SIM_FILTER) \
	  PYGPI_PYTHON_BIN=$(SIM_PYTHON) GPI_USERS="$(SIM_LIBPY);$(SIM_ENTRY)" \
	  PYTHONPATH=$(SIM_PYPATH):$(CURDIR)/dv/tests/$(1) MGN_ROOT=$(CURDIR) MGN_BUILD_DIR=$(3) \
	  timeout $(or $($(1)_TIMEOUT),1200) poppy sim --timescale 1ns/1ps -vpi $(SIM_VPI) \
	    -f $($(1)_FILES) $($(1)_EXTRA) --top $($(1)_TOP) --seed $(2) \
	    $(if $($(1)_FROM_X),,--two-state=random:$(2) --two-state-module $(or $($(1)_DUT),$($(1)_TOP))) \
	    > $(3)/sim.log 2>&1 ; rc=$$?; \
	  tail -n 30 $(3)/sim.log; \
	  python3 $(CURDIR)/dv/tests/common/check_results.py $(3)/results.xml $$rc
endef
