# BOC acceptance case on the bit-accurate model, run by hand (hours on one process)

ACCEPT_BOC_JOBS ?= 1
ACCEPT_BOC_ARGS ?=

.PHONY: acceptance-boc
acceptance-boc:
	@mkdir -p $(BUILD)/boc
	@start=$$(date +%s); \
	python3 dv/model/accept_boc.py --jobs $(ACCEPT_BOC_JOBS) $(ACCEPT_BOC_ARGS) 2>&1 | tee $(BUILD)/boc/acceptance-boc.log; \
	status=$${PIPESTATUS[0]}; echo "acceptance-boc: $$(( $$(date +%s) - start )) s of wall time"; exit $$status
