# Formal proofs with SymbiYosys, one job per <sby file>:<task> in dv/formal.
# `make formal` fails unless every job ends with its expected result.

FORMAL_DIR   := $(CURDIR)/dv/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS  := snap_replay:prove snap_replay:cover \
                ctl_order:prove ctl_order:abort_wait ctl_order:reach_report ctl_order:reach_flight \
                lpa_queue:prove lpa_queue:cover lpa_engine:prove lpa_engine:cover
# by hand: snapshot replay at 4.092 and 2.046 Msps, whose induction has given no answer yet
FORMAL_HAND_JOBS := snap_replay:prove_4m snap_replay:prove_2m
FORMAL_TARGETS := $(foreach job,$(FORMAL_JOBS),formal-$(subst :,-,$(job)))

# A reach job asserts that its witness trace cannot happen, so it must fail
# on exactly that assertion.
FORMAL_EXPECT_ctl_order_reach_report := FAIL
FORMAL_WITNESS_ctl_order_reach_report := mgn_ctl_formal.no_report_after_error
FORMAL_EXPECT_ctl_order_reach_flight := FAIL
FORMAL_WITNESS_ctl_order_reach_flight := mgn_ctl_formal.never_four_in_flight

.PHONY: formal $(FORMAL_TARGETS)

formal: $(FORMAL_TARGETS)
	@$(foreach job,$(subst :,_,$(FORMAL_JOBS)),printf '%-24s %-5s (expected %s)\n' $(job) \
	    "$$(cut -d' ' -f1 $(FORMAL_BUILD)/$(job)/status)" $(or $(FORMAL_EXPECT_$(job)),PASS);)

# $(call formal_rule,sby file,task)
define formal_rule
formal-$(1)-$(2):
	@mkdir -p $(FORMAL_BUILD)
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
