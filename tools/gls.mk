# Netlist simulation of the full-design synthesis in Poppy, four-state and from X (outside CI).
#   make gls        synthesis, then the reset test and one C/A job on the netlist
#   make gls-sim    the same tests on the netlist already in build/synth
GLS_NETLIST := $(BUILD)/synth/mgn_top.v
GLS_CELLS := $(or $(PDK_ROOT),/opt/pdk)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GLS_DIR := $(BUILD)/gls
GLS_MODULES := test_gls_reset,test_gls_job
GLS_THREADS ?= 2
GLS_TIMEOUT ?= 10800

# No --two-state option: every flop and macro word starts at X. -nospecify
# drops the cell models' paths and timing checks, so the run is zero-delay.
GLS_POPPY := poppy sim --timescale 1ns/1ps -vpi $(SIM_VPI) -nospecify --threads $(GLS_THREADS) \
  --build-threads $(GLS_THREADS) \
  -v $(GLS_CELLS)/sg13g2_udp.v -v $(GLS_CELLS)/sg13g2_stdcell.v $(GLS_NETLIST) \
  -f dv/tests/gls/gls.f --top mgn_tb --seed 1

.PHONY: gls gls-sim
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
	  grep -E "cycles|registers|dump words|FAIL|ERROR" $(GLS_DIR)/sim.log | tail -n 30; \
	  python3 dv/tests/gls/flops_unknown.py $(GLS_DIR)/sim.log > $(GLS_DIR)/flops_unknown.txt; \
	  head -n 40 $(GLS_DIR)/flops_unknown.txt; \
	  python3 dv/tests/common/check_results.py $(GLS_DIR)/results.xml $$rc

# The job test again under Verilator, where the netlist runs far faster. Verilator does not read the
# kit's cell models, so the cells come from the Liberty functions instead, and it starts every flop
# from a random two-state value rather than X.
GLS_LIBERTY := $(or $(PDK_ROOT),/opt/pdk)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
GLS_VERILATOR_DIR := $(BUILD)/gls-verilator

.PHONY: gls-verilator
gls-verilator:
	@mkdir -p $(GLS_VERILATOR_DIR)
	@test -s $(GLS_NETLIST) || { echo "no netlist at $(GLS_NETLIST) (make synth)"; exit 1; }
	yosys -q -p "read_liberty -ignore_miss_func $(GLS_LIBERTY); write_verilog -noattr $(GLS_VERILATOR_DIR)/cells.v"
	printf '%s\n' $(GLS_VERILATOR_DIR)/cells.v $(GLS_NETLIST) > $(GLS_VERILATOR_DIR)/files.f
	cat dv/tests/gls/gls_verilator.f >> $(GLS_VERILATOR_DIR)/files.f
	python3 dv/tests/top/long_run.py --root $(CURDIR) --build-dir $(GLS_VERILATOR_DIR) \
	  --files $(GLS_VERILATOR_DIR)/files.f --modules test_gls_job --tests dv/tests/gls --build-jobs 2 \
	  $(GLS_VERILATOR_ARGS) 2>&1 | tee $(GLS_VERILATOR_DIR)/run.log; exit $${PIPESTATUS[0]}
