# Acceptance case 1 on the bit-accurate model, run by hand

ACCEPT_JOBS ?= 8
ACCEPT_ARGS ?=

.PHONY: acceptance

acceptance:
	python3 dv/model/acceptance.py --jobs $(ACCEPT_JOBS) $(ACCEPT_ARGS)

# Acceptance cases 2 (GPCDD fine frequency) and 5 (tone excision) on the bit-accurate model, by hand
.PHONY: acceptance-confirm
acceptance-confirm:
	python3 dv/model/confirm_runs.py acceptance --jobs $(ACCEPT_JOBS) $(ACCEPT_ARGS)
