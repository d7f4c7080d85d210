# BOC acceptance case on the bit-accurate model, run by hand (hours on one process)

ACCEPT_BOC_JOBS ?= 1
ACCEPT_BOC_ARGS ?=

.PHONY: acceptance-boc
acceptance-boc:
	@mkdir -p $(BUILD)/boc
	@start=$$(date +%s); \
	python3 dv/model/accept_boc.py --jobs $(ACCEPT_BOC_JOBS) $(ACCEPT_BOC_ARGS) 2>&1 | tee $(BUILD)/boc/acceptance-boc.log; \
	status=$${PIPESTATUS[0]}; echo "acceptance-boc: $$(( $$(date +%s) - start )) s of wall time"; exit $$status

# The hand-off step at 40 dB-Hz: search, hand-off and tracking for 20 seeds (minutes on two processes)
ACCEPT_BOC_HANDOFF_JOBS ?= 2
ACCEPT_BOC_HANDOFF_ARGS ?=

.PHONY: acceptance-boc-handoff
acceptance-boc-handoff:
	@mkdir -p $(BUILD)/boc
	@start=$$(date +%s); \
	python3 dv/model/accept_boc_handoff.py --jobs $(ACCEPT_BOC_HANDOFF_JOBS) $(ACCEPT_BOC_HANDOFF_ARGS) 2>&1 \
	  | tee $(BUILD)/boc/acceptance-boc-handoff.log; \
	status=$${PIPESTATUS[0]}; echo "acceptance-boc-handoff: $$(( $$(date +%s) - start )) s of wall time"; exit $$status
