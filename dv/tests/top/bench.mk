# Top-level bench: mgn_top in the SystemVerilog testbench with the sample player.
# MGN_LONG=1 adds the long runs: acceptance case 1, a lapped job, an abort across a
# snapshot wrap and two more random jobs.
top_TOP := mgn_tb
top_FILES := dv/tb/tb.f
top_DUT := mgn_top
top_MODULES := test_top_regs,test_top_reset
top_SEEDS := 1
top_TIMEOUT := 3000

# Every top-level module runs once in CI, in the coverage run under Verilator with the bound checkers'
# assertions on (coverage.mk). The simulator's own CI run is test-top-seed1, the register and reset
# modules. A module also runs alone in the simulator as test-top-<group>, and make test-top runs them all.
#
# A group runs test_top_<group>, with dashes as underscores, unless top_GROUP_<group> names its module.
# New modules go into TOP_GROUPS, longest first, so that the coverage run does not end on a long one.
TOP_GROUPS := icm-gaps icm-sweeps icm-tones icm-restart gpcdd mcdd boc mboc trk memcode-trk trk-cn0 tick-wrap jump segmented memcode \
              review jobs corners perf frontend errors scaling l2c memcode-load handoff-refusals queue
top_GROUP_icm-sweeps := test_top_icm
top_GROUP_gpcdd := test_top_gpc
top_group_module = $(or $(top_GROUP_$(1)),test_top_$(subst -,_,$(1)))

top_COVER_MODULES := $(subst $(space),$(comma),$(strip $(foreach group,$(TOP_GROUPS),$(call top_group_module,$(group))) \
                       test_top_regs test_top_reset))

.PHONY: $(addprefix test-top-,$(TOP_GROUPS)) test-top-icm test-top-gpc
test-top: $(addprefix test-top-,$(TOP_GROUPS))
$(foreach group,$(TOP_GROUPS),$(eval test-top-$(group): top_MODULES := $(call top_group_module,$(group))))
$(foreach group,$(TOP_GROUPS),$(eval test-top-$(group): ; $$(call sim_run,top,1,$$(BUILD)/sim/top/$(group))))

# The interference and confirmation tests, each as one target.
test-top-icm: test-top-icm-sweeps test-top-icm-tones
test-top-gpc: test-top-gpcdd test-top-mcdd

# By hand: the BOC tests that need more than the coverage run's 900,000 core cycles, a main-peak channel
# through 20 monitor windows and the 4 and 10 ms symbol dumps, under Verilator with every checker.
.PHONY: test-top-boc-long
test-top-boc-long:
	@mkdir -p $(BUILD)/long
	python3 dv/tests/top/long_run.py --root $(CURDIR) --build-dir $(BUILD)/long/boc-long --files $(top_FILES) \
	  --toplevel $(top_TOP) --modules test_top_boc_long --build-jobs 2 $(BOC_LONG_ARGS) 2>&1 \
	  | tee $(BUILD)/long/boc-long.log; exit $${PIPESTATUS[0]}

# By hand: the pass-time target with GPCDD on 64 candidates, a few minutes of simulation.
.PHONY: test-top-gpc-perf
test-top-gpc-perf: top_MODULES := test_top_gpc_perf
test-top-gpc-perf: ; $(call sim_run,top,1,$(BUILD)/sim/top/gpc-perf)

# By hand: the confirmation and interference tests with MGN_LONG=1 under Verilator, which runs the long
# cases (every NH phase at three residual carriers) far faster than the event simulator. Coverage is
# collected but not judged here.
.PHONY: test-top-confirm-long
test-top-confirm-long:
	MGN_LONG=1 python3 dv/tests/top/coverage.py --root $(CURDIR) --build-dir $(BUILD)/verilator/confirm \
	  --files $(top_FILES) --toplevel $(top_TOP) --modules test_top_gpc,test_top_mcdd,test_top_icm,test_top_icm_tones,test_top_gpc_perf --min 0 \
	  --build-jobs 2 $(CONFIRM_LONG_ARGS)

# By hand: the longer segmented tests (planes, random descriptors, an abort while the snapshot
# wraps) in the simulator, about 30 minutes.
.PHONY: test-top-segmented-long
test-top-segmented-long: top_MODULES := test_top_segmented_long
test-top-segmented-long: ; $(call sim_run,top,1,$(BUILD)/sim/top/segmented-long)

# By hand: intervals between pass completions of a CM-like and an L5-like segmented job under
# Verilator, about 8 million core cycles. The figures go to $(BUILD)/long/segmented-gaps/run.
.PHONY: test-top-segmented-gaps
test-top-segmented-gaps:
	@mkdir -p $(BUILD)/long
	python3 dv/tests/top/long_run.py --root $(CURDIR) --build-dir $(BUILD)/long/segmented-gaps --files dv/tests/top/long.f \
	  --modules test_top_segmented_gaps --build-jobs 2 $(SEGMENTED_GAPS_ARGS) 2>&1 | tee $(BUILD)/long/segmented-gaps.log; \
	  exit $${PIPESTATUS[0]}

# By hand: the first passes of acceptance case 4's CM and CL jobs under Verilator, over ten
# million core cycles.
#   make acceptance-l2c-rtl [MGN_L2C_CM_PASSES=2 MGN_L2C_CL_PASSES=1 ACCEPT_L2C_RTL_ARGS=--skip-build]
.PHONY: acceptance-l2c-rtl
acceptance-l2c-rtl:
	@mkdir -p $(BUILD)/long
	python3 dv/tests/top/long_run.py --root $(CURDIR) --build-dir $(BUILD)/long/l2c --files dv/tests/top/long.f \
	  --modules test_top_l2c --testcase acceptance_l2c_first_passes --build-jobs 2 --env MGN_L2C_RTL=1 \
	  --env MGN_L2C_CM_PASSES=$(or $(MGN_L2C_CM_PASSES),2) --env MGN_L2C_CL_PASSES=$(or $(MGN_L2C_CL_PASSES),1) \
	  $(ACCEPT_L2C_RTL_ARGS) 2>&1 | tee $(BUILD)/long/l2c.log; exit $${PIPESTATUS[0]}

# By hand: acceptance case 6 under Verilator. Tracking ends once the channel is locked and has bit sync,
# at most MGN_ACCEPT6_MS milliseconds after the hand-off. MGN_ACCEPT6_BS_MIN sets BS_MIN (8 after reset).
#   make acceptance-trk [MGN_ACCEPT6_PASSES=4 MGN_ACCEPT6_REFINE=10 MGN_ACCEPT6_MS=600 MGN_ACCEPT6_CH=0
#                        MGN_ACCEPT6_BS_MIN=8 ACCEPT6_DIR=$(BUILD)/long/trk ACCEPT6_ARGS=--skip-build]
ACCEPT6_DIR ?= $(BUILD)/long/trk
.PHONY: acceptance-trk
acceptance-trk:
	@mkdir -p $(BUILD)/long
	python3 dv/tests/top/long_run.py --root $(CURDIR) --build-dir $(ACCEPT6_DIR) --files dv/tests/top/long.f \
	  --modules test_top_trk_long --build-jobs 2 --env MGN_ACCEPT6_PASSES=$(or $(MGN_ACCEPT6_PASSES),4) \
	  --env MGN_ACCEPT6_REFINE=$(or $(MGN_ACCEPT6_REFINE),10) --env MGN_ACCEPT6_MS=$(or $(MGN_ACCEPT6_MS),600) \
	  --env MGN_ACCEPT6_CH=$(or $(MGN_ACCEPT6_CH),0) --env MGN_ACCEPT6_BS_MIN=$(or $(MGN_ACCEPT6_BS_MIN),8) \
	  $(ACCEPT6_ARGS) 2>&1 | tee $(ACCEPT6_DIR).log; \
	  exit $${PIPESTATUS[0]}

# By hand, under Verilator: the detection time at K = 8192 with the pass times beside a sweep (about
# 10 million core cycles), and acceptance case 5 alone. Both share one build; ICM_LONG_ARGS=--skip-build
# reuses it.
ICM_LONG_DIR := $(BUILD)/long/icm
.PHONY: test-top-icm-time test-top-icm-excision
test-top-icm-time:
	@mkdir -p $(BUILD)/long
	python3 dv/tests/top/long_run.py --root $(CURDIR) --build-dir $(ICM_LONG_DIR) --files dv/tests/top/long.f \
	  --modules test_top_icm_time --build-jobs 2 $(ICM_LONG_ARGS) 2>&1 | tee $(BUILD)/long/icm-time.log; \
	  exit $${PIPESTATUS[0]}
test-top-icm-excision:
	@mkdir -p $(BUILD)/long
	python3 dv/tests/top/long_run.py --root $(CURDIR) --build-dir $(ICM_LONG_DIR) --files dv/tests/top/long.f \
	  --modules test_top_icm_tones --testcase acceptance_tone_excision_ca --env MGN_LONG=1 --build-jobs 2 \
	  $(ICM_LONG_ARGS) 2>&1 | tee $(BUILD)/long/icm-excision.log; exit $${PIPESTATUS[0]}

# By hand: acceptance case 3 through the top. The simulator runs the short form (two cold-search passes,
# two refine passes and three NH passes at 45 dB-Hz), and acceptance-l5-rtl the full case under Verilator
# (the whole snapshot, eleven cold-search passes, ten refine passes and 40 NH passes at 40 dB-Hz on the
# signal of the model's seed 0).
.PHONY: test-top-l5 acceptance-l5-rtl
test-top-l5: top_MODULES := test_top_l5
test-top-l5: top_TIMEOUT := 7200
test-top-l5: ; $(call sim_run,top,1,$(BUILD)/sim/top/l5)

acceptance-l5-rtl:
	@mkdir -p $(BUILD)/long
	python3 dv/tests/top/long_run.py --root $(CURDIR) --build-dir $(BUILD)/long/l5 --files dv/tests/top/long.f \
	  --modules test_top_l5 --build-jobs 2 --env MGN_L5_FULL=1 --env MGN_L5_COLD_PASSES=11 --env MGN_L5_REFINE_PASSES=10 \
	  --env MGN_L5_NH_PASSES=40 --env MGN_L5_CN0=40 --env MGN_L5_SEED=0 $(ACCEPT_L5_RTL_ARGS) 2>&1 \
	  | tee $(BUILD)/long/l5.log; exit $${PIPESTATUS[0]}

# By hand: the BOC acceptance case for one seed under Verilator, the one-shot 4.092 Msps snapshot and all 18
# single-bin jobs, every report and dump against the model.
#   make acceptance-boc-rtl [MGN_BOC_SEED=3 MGN_BOC_PASSES=15 MGN_BOC_JOBS=18 ACCEPT_BOC_RTL_ARGS=--skip-build]
.PHONY: acceptance-boc-rtl
acceptance-boc-rtl:
	@mkdir -p $(BUILD)/long
	python3 dv/tests/top/long_run.py --root $(CURDIR) --build-dir $(BUILD)/long/boc --files dv/tests/top/long.f \
	  --modules test_top_accept_boc --build-jobs 2 --env MGN_BOC_SEED=$(or $(MGN_BOC_SEED),3) \
	  --env MGN_BOC_PASSES=$(or $(MGN_BOC_PASSES),15) --env MGN_BOC_JOBS=$(or $(MGN_BOC_JOBS),18) \
	  $(ACCEPT_BOC_RTL_ARGS) 2>&1 | tee $(BUILD)/long/boc.log; exit $${PIPESTATUS[0]}

# By hand: the BOC acceptance case's hand-off step for one seed under Verilator, at 40 dB-Hz. The top runs the two
# jobs of the strongest bin, hands the strongest report off and tracks. MGN_BOC_HO_RECENTRE=1 searches a second-half
# peak again in a first-half window and hands that report off instead.
#   make acceptance-boc-handoff-rtl [MGN_BOC_SEED=0 MGN_BOC_HO_PASSES=4 MGN_BOC_HO_MS=350 MGN_BOC_HO_RECENTRE=0
#                                    ACCEPT_BOC_HO_RTL_ARGS=--skip-build]
.PHONY: acceptance-boc-handoff-rtl
acceptance-boc-handoff-rtl:
	@mkdir -p $(BUILD)/long
	python3 dv/tests/top/long_run.py --root $(CURDIR) --build-dir $(BUILD)/long/boc-handoff --files dv/tests/top/long.f \
	  --modules test_top_accept_boc_handoff --build-jobs 2 --env MGN_BOC_SEED=$(or $(MGN_BOC_SEED),0) \
	  --env MGN_BOC_HO_PASSES=$(or $(MGN_BOC_HO_PASSES),4) --env MGN_BOC_HO_MS=$(or $(MGN_BOC_HO_MS),350) \
	  --env MGN_BOC_HO_RECENTRE=$(or $(MGN_BOC_HO_RECENTRE),0) $(ACCEPT_BOC_HO_RTL_ARGS) 2>&1 | tee $(BUILD)/long/boc-handoff.log; exit $${PIPESTATUS[0]}
