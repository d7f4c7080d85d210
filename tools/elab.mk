# Elaboration check by the synthesis front end: no latch, no combinational
# loop, no undriven or multiply driven net in any shipped build.
ELAB_RULES := --rules chip --no-latches

elab:
	@set -e; mkdir -p $(BUILD)/elab; for entry in $(SHIPPED); do \
	  list=$${entry%%:*}; top=$${entry##*:}; \
	  echo "elab: $$list ($$top)"; \
	  gatesyn lint --top $$top $(ELAB_RULES) -I rtl/include -f $$list \
	    > $(BUILD)/elab/$$top.log 2>&1 || { cat $(BUILD)/elab/$$top.log; exit 1; }; \
	  tail -n 5 $(BUILD)/elab/$$top.log; \
	done
