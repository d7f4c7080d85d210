# Full-design synthesis at the slow corner (outside CI).
# every macro that the RAM wrappers can select
SYNTH_MACROS := $(sort $(shell grep -oh 'RM_IHPSG13_[A-Za-z0-9_]*' rtl/lib/*.v))
SYNTH_THREADS ?= $(shell nproc)

.PHONY: synth
synth:
	@mkdir -p $(BUILD)/synth
	TMPDIR=/tmp gatesyn tools/synth.tcl mgn_top rtl/mgn_top.f $(BUILD)/synth syn/mgn_top.sdc $(SYNTH_THREADS) $(SYNTH_MACROS) \
	  > $(BUILD)/synth/synth.log 2>&1 || { tail -n 40 $(BUILD)/synth/synth.log; exit 1; }
	@tail -n 5 $(BUILD)/synth/timing_end.rpt
