# Top-level bench: mgn_top in the SystemVerilog testbench with the sample player.
# MGN_LONG=1 adds the long runs: acceptance case 1, a lapped job, an abort across a
# snapshot wrap and two more random jobs.
top_TOP := mgn_tb
top_FILES := dv/tb/tb.f
top_DUT := mgn_top
top_MODULES := test_top_regs,test_top_reset
top_SEEDS := 1
top_TIMEOUT := 3000
top_ALL_MODULES := test_top_regs,test_top_reset,test_top_queue,test_top_jobs,test_top_corners,test_top_perf,test_top_review,test_top_trk
top_COVER_MODULES := $(top_ALL_MODULES)

# The other module groups are separate simulations so that they run side by side.
TOP_GROUPS := queue jobs corners perf review trk
.PHONY: $(addprefix test-top-,$(TOP_GROUPS))
test-top: $(addprefix test-top-,$(TOP_GROUPS))
$(foreach group,$(TOP_GROUPS),$(eval test-top-$(group): top_MODULES := test_top_$(group)))
$(foreach group,$(TOP_GROUPS),$(eval test-top-$(group): ; $$(call sim_run,top,1,$$(BUILD)/sim/top/$(group))))

# Acceptance case 6 under Verilator, by hand: make acceptance-trk [MGN_ACCEPT6_PASSES=n MGN_ACCEPT6_MS=m]
.PHONY: acceptance-trk
acceptance-trk:
	MGN_ACCEPT6_PASSES=$(or $(MGN_ACCEPT6_PASSES),100) MGN_ACCEPT6_MS=$(or $(MGN_ACCEPT6_MS),600) \
	  python3 dv/tests/top/long_run.py --root $(CURDIR) --build-dir $(BUILD)/long/trk \
	  --modules test_top_trk_long 2>&1 | tee $(BUILD)/long/trk.log; exit $${PIPESTATUS[0]}
