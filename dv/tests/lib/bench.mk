# Library cells, flop build
lib_TOP := mgn_lib_tb
lib_FILES := dv/tests/lib/lib.f
lib_MODULES := test_lib
lib_SEEDS := 1 2
lib_TIMEOUT := 300
lib_EXTRA := -I rtl/include

# The same bench again with the RAM wrappers mapped to SRAM macro stand-ins
.PHONY: test-lib-macros
test-lib: test-lib-macros
test-lib-macros: lib_FILES := dv/tests/lib/lib_macros.f
test-lib-macros: lib_EXTRA := -I rtl/include -DMGN_SRAM_MACROS
test-lib-macros:
	$(call sim_run,lib,3,$(BUILD)/sim/lib/macros)

# Power-up on the stand-ins from unknown values, reset with no clock edge
.PHONY: test-lib-powerup
test-lib: test-lib-powerup
test-lib-powerup: lib_MODULES := test_lib_powerup
test-lib-powerup: lib_FILES := dv/tests/lib/lib_macros.f
test-lib-powerup: lib_EXTRA := -I rtl/include -DMGN_SRAM_MACROS
test-lib-powerup: lib_FROM_X := 1
test-lib-powerup:
	$(call sim_run,lib,1,$(BUILD)/sim/lib/powerup)

# Every wrapper size of the shipped build that maps to SRAM macros, each on the
# kit's own macro models in their functional view, as dv/tests/lib/macro_sizes.py
# finds them, with random traffic and again from power-up.
LIB_MACRO_DIR = $(or $(PDK_ROOT),/opt/pdk)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
.PHONY: test-lib-macro-sizes
test-lib: test-lib-macro-sizes
test-lib-macro-sizes:
	@set -e; mkdir -p $(BUILD)/sim/lib-macro; \
	  python3 dv/tests/lib/macro_sizes.py > $(BUILD)/sim/lib-macro/sizes.txt; \
	  test -s $(BUILD)/sim/lib-macro/sizes.txt; \
	  while read ports width depth addr_w; do \
	    $(MAKE) --no-print-directory lib-macro-one PORTS=$$ports WIDTH=$$width DEPTH=$$depth ADDR_W=$$addr_w; \
	    $(MAKE) --no-print-directory lib-macro-powerup-one PORTS=$$ports WIDTH=$$width DEPTH=$$depth ADDR_W=$$addr_w; \
	  done < $(BUILD)/sim/lib-macro/sizes.txt

.PHONY: lib-macro-one lib-macro-powerup-one
LIB_MACRO_ONE := lib-macro-one lib-macro-powerup-one
$(LIB_MACRO_ONE): lib_TOP := mgn_lib_macro_tb
$(LIB_MACRO_ONE): lib_FILES := dv/tests/lib/lib_macro.f
$(LIB_MACRO_ONE): lib_EXTRA := -I rtl/include -DMGN_SRAM_MACROS +define+FUNCTIONAL \
  -y $(LIB_MACRO_DIR) $(foreach f,$(wildcard $(LIB_MACRO_DIR)/*core_behavioral*.v),-v $(f)) \
  -GPORTS=$(PORTS) -GWIDTH=$(WIDTH) -GDEPTH=$(DEPTH) -GADDR_W=$(ADDR_W)
$(LIB_MACRO_ONE): export MGN_MACRO_PORTS = $(PORTS)
$(LIB_MACRO_ONE): export MGN_MACRO_WIDTH = $(WIDTH)
$(LIB_MACRO_ONE): export MGN_MACRO_DEPTH = $(DEPTH)
lib-macro-one: lib_MODULES := test_lib_macro
lib-macro-one:
	$(call sim_run,lib,1,$(BUILD)/sim/lib-macro/p$(PORTS)_$(DEPTH)x$(WIDTH))
lib-macro-powerup-one: lib_MODULES := test_lib_powerup
lib-macro-powerup-one: lib_FROM_X := 1
lib-macro-powerup-one:
	$(call sim_run,lib,1,$(BUILD)/sim/lib-macro/p$(PORTS)_$(DEPTH)x$(WIDTH)_powerup)
