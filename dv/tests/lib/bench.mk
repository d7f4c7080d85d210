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
