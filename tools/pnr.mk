# Unit layouts (outside CI): gatesyn, then laypnr under OpenROAD-flow-scripts,
# then eqcheck of the routed netlist against the RTL, then the summary table.
#   make pnr          every unit, then the table
#   make pnr-<unit>   one unit (pnr-ctl, pnr-fe, ...)

# longest first, so that a parallel make does not end on one long unit
PNR_UNITS := trk fft gpc det lpa fe snap ctl pk icm wipe cgen
PNR_BUILD := $(BUILD)/pnr
PNR_CORES ?= 4
# memory cap of each equivalence job in GB, for a machine shared with
# netlist simulations; unset leaves eqcheck's own limit
PNR_EQUIV_GB ?=
PNR_OPENROAD := /usr/local/bin/laypnr
PNR_MACROS := $(sort $(shell grep -oh 'RM_IHPSG13_[A-Za-z0-9_]*' rtl/lib/*.v))

# file lists beyond rtl/lib/lib.f; mgn_pk reuses the grid's offset
# arithmetic and mgn_trk the code generator lanes
PNR_LISTS_pk := rtl/det/det.f rtl/pk/pk.f
PNR_LISTS_trk := rtl/cgen/cgen.f rtl/trk/trk.f
pnr_lists = rtl/lib/lib.f $(or $(PNR_LISTS_$(1)),rtl/$(1)/$(1).f)
pnr_sources = $(shell grep -hv '^+incdir' $(call pnr_lists,$(1)))
pnr_results = $(PNR_BUILD)/$(1)/results/ihp-sg13g2/$(1)/base

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))
# Every unit is tried before the table is read; the table fails on a
# missing report and on any unit that misses.
pnr:
	-$(MAKE) -k $(addprefix pnr-,$(PNR_UNITS))
	python3 pnr/summary.py $(PNR_BUILD) $(PNR_UNITS)

define pnr_unit_template
pnr-$(1): $(PNR_BUILD)/$(1)/equiv/verdict.txt

# gatesyn, with the stages that guide eqcheck
$(PNR_BUILD)/$(1)/synth/mgn_$(1).v: $(call pnr_sources,$(1)) $(wildcard rtl/include/*.vh) syn/mgn_top.sdc tools/pnr_synth.tcl
	@mkdir -p $(PNR_BUILD)/$(1)/synth
	grep -hv '^+incdir' $(call pnr_lists,$(1)) > $(PNR_BUILD)/$(1)/files.f
	TMPDIR=/tmp gatesyn tools/pnr_synth.tcl mgn_$(1) $(PNR_BUILD)/$(1)/files.f $(PNR_BUILD)/$(1)/synth \
	  syn/mgn_top.sdc $(PNR_CORES) $(PNR_MACROS) > $(PNR_BUILD)/$(1)/synth/synth.log 2>&1 \
	  || { tail -n 20 $(PNR_BUILD)/$(1)/synth/synth.log; exit 1; }

# laypnr under the stock flow; the netlist stands in for the flow's own
# synthesis, which -o keeps from running. The flow's make runs alone, without
# the -k and job slots of make pnr, because its steps write side files that
# a parallel make looks for before they exist.
$(PNR_BUILD)/$(1)/flow.done: $(PNR_BUILD)/$(1)/synth/mgn_$(1).v pnr/config.mk pnr/pdn.tcl pnr/reset_delays.tcl pnr/signoff.tcl
	rm -rf $(PNR_BUILD)/$(1)/flow.done $(PNR_BUILD)/$(1)/equiv $(PNR_BUILD)/$(1)/results $(PNR_BUILD)/$(1)/logs $(PNR_BUILD)/$(1)/reports $(PNR_BUILD)/$(1)/objects
	@mkdir -p $(call pnr_results,$(1))
	cp $$< $(call pnr_results,$(1))/1_2_yosys.v
	cp syn/mgn_top.sdc $(call pnr_results,$(1))/1_2_yosys.sdc
	MAKEFLAGS= $(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/pnr/config.mk UNIT=$(1) \
	  WORK_HOME=$(PNR_BUILD)/$(1) FLOW_VARIANT=base OPENROAD_EXE=$(PNR_OPENROAD) NUM_CORES=$(PNR_CORES) \
	  -o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc finish \
	  > $(PNR_BUILD)/$(1)/flow.log 2>&1 || { tail -n 30 $(PNR_BUILD)/$(1)/flow.log; exit 1; }
	touch $$@

# eqcheck of the routed netlist against the RTL
$(PNR_BUILD)/$(1)/equiv/verdict.txt: $(PNR_BUILD)/$(1)/flow.done tools/pnr_equiv.py
	python3 tools/pnr_equiv.py --unit $(1) --files $(PNR_BUILD)/$(1)/files.f \
	  --netlist $(call pnr_results,$(1))/6_final.v --synthesized $(PNR_BUILD)/$(1)/synth/mgn_$(1).v \
	  --stages $(PNR_BUILD)/$(1)/synth/stages \
	  --work $(PNR_BUILD)/$(1)/equiv --threads $(PNR_CORES) --macros "$(PNR_MACROS)" \
	  $(if $(PNR_EQUIV_GB),--memory-budget $(PNR_EQUIV_GB))
endef
$(foreach u,$(PNR_UNITS),$(eval $(call pnr_unit_template,$(u))))
