# Simulation of the full-design synthesis netlist in Poppy, four-state from X (outside CI).
#   make gls        synthesis, then gls-sim on the new netlist
#   make gls-sim    the reset test and the C/A job test on the netlist in build/synth
#   make gls-sim GLS_MODULES=test_gls_reset   one of them
#   make gls-rtl    the same tests on the RTL from X, with the unit checkers bound
GLS_NETLIST := $(BUILD)/synth/mgn_top.v
GLS_CELLS := $(or $(PDK_ROOT),/opt/pdk)/ihp-sg13g2/libs.ref/sg13g2_stdcell
GLS_DIR := $(BUILD)/gls
GLS_MODULES ?= test_gls_reset,test_gls_job
GLS_RTL_DIR := $(BUILD)/gls-rtl
GLS_THREADS ?= 2
GLS_TIMEOUT ?= 10800

# No --two-state option, so every flop and macro word starts at X. -nospecify
# drops the cell models' paths and timing checks, and the run is zero-delay.
GLS_POPPY := poppy sim --timescale 1ns/1ps -vpi $(SIM_VPI) -nospecify --threads $(GLS_THREADS) \
  --build-threads $(GLS_THREADS) -v $(GLS_CELLS)/verilog/sg13g2_udp.v -v $(GLS_CELLS)/verilog/sg13g2_stdcell.v \
  $(GLS_NETLIST) -f dv/tests/gls/gls.f --top mgn_tb --seed 1

.PHONY: gls gls-sim gls-rtl
gls: synth
	$(MAKE) --no-print-directory gls-sim

gls-sim:
	@mkdir -p $(GLS_DIR)
	@test -s $(GLS_NETLIST) || { echo "no netlist at $(GLS_NETLIST) (make synth)"; exit 1; }
	@test -n "$(SIM_VPI)" || { echo "cocotb is not installed"; exit 1; }
	rm -f $(GLS_DIR)/results.xml; start=$$(date +%s); \
	  COCOTB_TEST_MODULES=$(GLS_MODULES) COCOTB_TOPLEVEL=mgn_tb \
	  COCOTB_RANDOM_SEED=1 COCOTB_RESULTS_FILE=$(GLS_DIR)/results.xml \
	  PYGPI_PYTHON_BIN=$(SIM_PYTHON) GPI_USERS="$(SIM_LIBPY);$(SIM_ENTRY)" \
	  PYTHONPATH=$(SIM_PYPATH):$(CURDIR)/dv/tests/top:$(CURDIR)/dv/tests/gls MGN_ROOT=$(CURDIR) MGN_BUILD_DIR=$(GLS_DIR) \
	  timeout $(GLS_TIMEOUT) $(GLS_POPPY) > $(GLS_DIR)/sim.log 2>&1 ; rc=$$?; \
	  echo "netlist simulation: exit $$rc after $$(( $$(date +%s) - start )) s"; \
	  grep -v MGN_GLS_UNKNOWN_FLOP $(GLS_DIR)/sim.log | grep -E "registers|dump words|unknown bits|FAIL|ERROR" | tail -n 30; \
	  python3 dv/tests/gls/flops_unknown.py $(GLS_DIR)/sim.log > $(GLS_DIR)/flops_unknown.txt; \
	  probe=$$?; sed -n '1,/^every unknown/p' $(GLS_DIR)/flops_unknown.txt; \
	  python3 dv/tests/common/check_results.py $(GLS_DIR)/results.xml $$rc && exit $$probe

gls-rtl:
	@mkdir -p $(GLS_RTL_DIR)
	@test -n "$(SIM_VPI)" || { echo "cocotb is not installed"; exit 1; }
	rm -f $(GLS_RTL_DIR)/results.xml; \
	  COCOTB_TEST_MODULES=$(GLS_MODULES) COCOTB_TOPLEVEL=mgn_tb \
	  COCOTB_RANDOM_SEED=1 COCOTB_RESULTS_FILE=$(GLS_RTL_DIR)/results.xml \
	  PYGPI_PYTHON_BIN=$(SIM_PYTHON) GPI_USERS="$(SIM_LIBPY);$(SIM_ENTRY)" \
	  PYTHONPATH=$(SIM_PYPATH):$(CURDIR)/dv/tests/top:$(CURDIR)/dv/tests/gls MGN_ROOT=$(CURDIR) MGN_BUILD_DIR=$(GLS_RTL_DIR) \
	  timeout 1200 poppy sim --timescale 1ns/1ps -vpi $(SIM_VPI) -f dv/tb/tb.f --top mgn_tb --seed 1 \
	  > $(GLS_RTL_DIR)/sim.log 2>&1 ; rc=$$?; \
	  grep -E "cycles|peaks|FAIL|ERROR|PASS" $(GLS_RTL_DIR)/sim.log | tail -n 20; \
	  python3 dv/tests/common/check_results.py $(GLS_RTL_DIR)/results.xml $$rc
