# Equivalence of a restructured module with the commit before it (by hand).
#   make equiv-split EQUIV_MODULE=mgn_det_accum EQUIV_DIRS=rtl/det EQUIV_COMMIT=<commit>
#   EQUIV_BOXES names unchanged submodules to compare at their pins.
EQUIV_COMMIT ?= HEAD
EQUIV_TIMEOUT ?= 3600

.PHONY: equiv-split
equiv-split:
	@test -n "$(EQUIV_MODULE)" -a -n "$(EQUIV_DIRS)" || { echo "set EQUIV_MODULE and EQUIV_DIRS"; exit 1; }
	@mkdir -p $(BUILD)/equiv
	python3 tools/split_equiv.py --module $(EQUIV_MODULE) --dirs $(EQUIV_DIRS) --commit $(EQUIV_COMMIT) \
	  $(if $(EQUIV_SOURCES),--sources $(EQUIV_SOURCES)) $(if $(EQUIV_BOXES),--boxes $(EQUIV_BOXES)) \
	  --work $(BUILD)/equiv/$(EQUIV_MODULE) \
	  --timeout $(EQUIV_TIMEOUT) 2>&1 | tee $(BUILD)/equiv/$(EQUIV_MODULE).log; exit $${PIPESTATUS[0]}
