# Acceptance case 1 on the bit-accurate model, run by hand

ACCEPT_JOBS ?= 8
ACCEPT_ARGS ?=

.PHONY: acceptance

acceptance:
	python3 dv/model/acceptance.py --jobs $(ACCEPT_JOBS) $(ACCEPT_ARGS)
