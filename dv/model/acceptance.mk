# Acceptance case 1 on the bit-accurate model, run by hand

ACCEPT_JOBS ?= 8
ACCEPT_ARGS ?=

.PHONY: acceptance

acceptance:
	python3 dv/model/acceptance.py --jobs $(ACCEPT_JOBS) $(ACCEPT_ARGS)

# Acceptance case 1 at full length on the RTL under Verilator (by hand, two to three hours)
ACCEPT_RTL_DIR ?= $(BUILD)/acceptance-rtl
ACCEPT_RTL_ARGS ?=

.PHONY: acceptance-rtl
acceptance-rtl:
	python3 dv/tests/top/accept_rtl.py prepare --out $(ACCEPT_RTL_DIR)/stimulus $(ACCEPT_RTL_ARGS)
	python3 dv/tests/top/long_run.py --root $(CURDIR) --build-dir $(ACCEPT_RTL_DIR) \
	  --modules test_top_accept --env MGN_ACCEPT_DIR=$(ACCEPT_RTL_DIR)/stimulus

# Acceptance cases 2 (GPCDD fine frequency) and 5 (tone excision) on the bit-accurate model, by hand
.PHONY: acceptance-confirm
acceptance-confirm:
	python3 dv/model/confirm_runs.py acceptance --jobs $(ACCEPT_JOBS) $(ACCEPT_ARGS)

# The reference document's blind data test on both layers, and case 2's recipe on both layers (by hand)
.PHONY: acceptance-blind
acceptance-blind:
	python3 dv/model/confirm_runs.py blind --jobs $(ACCEPT_JOBS) $(ACCEPT_ARGS)
