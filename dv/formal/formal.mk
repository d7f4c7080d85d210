# Formal proofs with SymbiYosys, one job per <sby file>:<task> in dv/formal.
# `make formal` fails unless every job ends with its expected result.

FORMAL_DIR   := $(CURDIR)/dv/formal
FORMAL_BUILD := $(BUILD)/formal
# Snapshot replay is proved per rate in parts (dv/formal/snap_replay.sby).
SNAP_PARTS := cap_a cap_b cap_c cap_d cap_e rd_a rd_b rd_c rd_d exact distance window onword replay scale
SNAP_RATES := 20m 4m 2m
SNAP_JOBS  := $(foreach rate,$(SNAP_RATES),$(foreach part,$(SNAP_PARTS),snap_replay:$(part)_$(rate))) \
              snap_replay:cover snap_bound:prove snap_bound:cover

FORMAL_JOBS  := $(SNAP_JOBS) \
                ctl_order:prove ctl_order:abort_wait ctl_order:reach_report ctl_order:reach_flight \
                lpa_queue:prove lpa_queue:cover lpa_engine:prove lpa_engine:cover \
                cgen_arb:prove \
                trk_jump:prove trk_jump:cover lpa_spm:prove lpa_spm:cover \
                lpa_wait:prove lpa_wait:cover lpa_wait:cover_drop
# progress within a bound: the control unit's report, dispatch and queue
# wait, each chain unit's abort and done, and the length of a code jump
FORMAL_PROGRESS_JOBS := ctl_drain:prove ctl_progress:prove ctl_progress:reach \
                cgen_prog:abort wipe_prog:abort fft_prog:abort det_prog:abort pk_prog:abort \
                gpc_prog:abort gpc_prog:follow trk_jump:progress
FORMAL_JOBS += $(FORMAL_PROGRESS_JOBS)
# by hand: the replay covers at 4.092 and 2.046 Msps, 8.5 minutes of processor time each
FORMAL_HAND_JOBS := snap_replay:cover_4m snap_replay:cover_2m
# by hand: the done bounds of det and the smallest GPCDD job, which gave no answer,
# and of pk, proved once in 5 minutes but not on every ordering of the model
FORMAL_HAND_JOBS += gpc_prog:done pk_prog:done det_prog:done
# by hand: the side-peak comparison against its rule, proved in 10 minutes of
# processor time
FORMAL_HAND_JOBS += lpa_spm:judge
FORMAL_TARGETS := $(foreach job,$(FORMAL_JOBS),formal-$(subst :,-,$(job)))

# A reach job asserts that its witness trace cannot happen, so it must fail
# on exactly that assertion.
FORMAL_EXPECT_ctl_order_reach_report := FAIL
FORMAL_WITNESS_ctl_order_reach_report := mgn_ctl_formal.no_report_after_error
FORMAL_EXPECT_ctl_order_reach_flight := FAIL
FORMAL_WITNESS_ctl_order_reach_flight := mgn_ctl_formal.never_four_in_flight
FORMAL_EXPECT_ctl_progress_reach := FAIL
FORMAL_WITNESS_ctl_progress_reach := mgn_ctl_progress_formal.never_reported

.PHONY: formal $(FORMAL_TARGETS)

formal: $(FORMAL_TARGETS)
	@$(foreach job,$(subst :,_,$(FORMAL_JOBS)),printf '%-24s %-5s (expected %s)\n' $(job) \
	    "$$(cut -d' ' -f1 $(FORMAL_BUILD)/$(job)/status)" $(or $(FORMAL_EXPECT_$(job)),PASS);)

# $(call formal_rule,sby file,task)
# The job folder and log are removed first, so that only this run's status and witness are read.
define formal_rule
formal-$(1)-$(2):
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$(1)_$(2) $(FORMAL_BUILD)/$(1)_$(2).log
	@cd $(FORMAL_DIR) && sby -f $(1).sby -d $(FORMAL_BUILD)/$(1)_$(2) $(2) \
	    > $(FORMAL_BUILD)/$(1)_$(2).log 2>&1; rc=$$$$?; \
	  grep -E 'summary: |DONE' $(FORMAL_BUILD)/$(1)_$(2).log | sed 's/^SBY [0-9:]* //'; \
	  status=$$$$(cut -d' ' -f1 $(FORMAL_BUILD)/$(1)_$(2)/status 2>/dev/null); \
	  want=$(or $(FORMAL_EXPECT_$(1)_$(2)),PASS); \
	  witness='$(FORMAL_WITNESS_$(1)_$(2))'; \
	  if [ "$$$$rc" -ne 0 ] || [ "$$$$status" != "$$$$want" ]; then \
	    echo "formal $(1) $(2): $$$${status:-no result}, expected $$$$want (sby exit $$$$rc)"; exit 1; \
	  fi; \
	  if [ -n "$$$$witness" ] && ! grep -q "failed assertion $$$$witness " $(FORMAL_BUILD)/$(1)_$(2).log; then \
	    echo "formal $(1) $(2): no witness for $$$$witness"; exit 1; \
	  fi
endef

$(foreach job,$(FORMAL_JOBS) $(FORMAL_HAND_JOBS),$(eval $(call formal_rule,$(word 1,$(subst :, ,$(job))),$(word 2,$(subst :, ,$(job))))))
