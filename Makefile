# Mindelo-GNSS baseband: lint, elaboration check and tests.
#   make lint     Verilator -Wall and slang on every shipped file list
#   make elab     synthesis front end reads the design; no latch, loop or bad net
#   make test     the model's own tests, every unit bench on its fixed seeds, the top-level register and reset runs
#   make stats    statistical targets on the bit-accurate model (by hand, about 20 min)
#   make acceptance  acceptance case 1 on the bit-accurate model (by hand, about 3 min)
#   make acceptance-l2c  acceptance case 4 on the bit-accurate model (by hand, about 12 min)
#   make synth    full-design synthesis at the slow corner (by hand)
#   make gls      simulation of the synthesized netlist from X: reset and one C/A job (by hand)
#   make pnr      unit layouts with equivalence checks and their summary table (by hand)
#   make test-<bench>   one bench (dv/tests/<bench>/); make test-top runs every top-level module in the simulator
#   make mutants  planted one-line faults, each must be caught by its test (one make job per row)
#   make formal   SymbiYosys proofs of snapshot replay and job ordering
#   make -j6 coverage-top  every top-level module under Verilator with assertions, line and branch coverage
#   make ci       lint, elab, then coverage, tests, mutants and formal side by side, as CI runs them

SHELL := /bin/bash
.DEFAULT_GOAL := all
BUILD := $(CURDIR)/build

# shipped builds: file list and its top module
SHIPPED := rtl/mgn_top.f:mgn_top

include tools/sim.mk
include tools/elab.mk
include tools/synth.mk
include tools/gls.mk
include tools/pnr.mk
include tools/equiv.mk
include dv/model/model.mk
include dv/model/acceptance.mk
include dv/model/accept_l5.mk
include dv/model/accept_l2c.mk
include dv/model/accept_boc.mk
include dv/tests/top/coverage.mk
include dv/formal/formal.mk

BENCH_MKS := $(sort $(wildcard dv/tests/*/bench.mk))
BENCHES := $(patsubst dv/tests/%/bench.mk,%,$(BENCH_MKS))
include $(BENCH_MKS)

.PHONY: all ci lint elab test clean $(addprefix test-,$(BENCHES))
all: ci

# What CI runs. After lint and elaboration every long part shares one parallel make, the coverage
# build first and the longest simulations next, so that cores do not idle behind a last long run.
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) coverage-top test mutants formal
	@python3 dv/tests/common/summarize.py $(BUILD)/sim $(COVERAGE_TOP_DIR)

# bench and seed targets
define bench_template
test-$(1): $(foreach s,$(or $($(1)_SEEDS),1),test-$(1)-seed$(s))
$(foreach s,$(or $($(1)_SEEDS),1),$(eval $(call seed_template,$(1),$(s))))
endef
define seed_template
.PHONY: test-$(1)-seed$(2)
test-$(1)-seed$(2):
	$$(call sim_run,$(1),$(2),$(BUILD)/sim/$(1)/seed$(2))
endef
$(foreach b,$(BENCHES),$(eval $(call bench_template,$(b))))

test: test-top-seed1 model-test $(addprefix test-,$(filter-out top,$(BENCHES)))
	@python3 dv/tests/common/summarize.py $(BUILD)/sim

# lint
LINT_VERILATOR := verilator --lint-only -Wall --timing -Irtl/include rtl/lint_waivers.vlt
lint:
	@set -e; for entry in $(SHIPPED); do \
	  list=$${entry%%:*}; top=$${entry##*:}; \
	  echo "verilator lint: $$list ($$top)"; \
	  $(LINT_VERILATOR) -f $$list --top-module $$top; \
	  echo "slang lint: $$list ($$top)"; \
	  slang -Irtl/include -f $$list --top $$top -Wextra -Werror; \
	done

clean:
	rm -rf $(BUILD)

# Deliberate one-line faults (dv/mutants/mutants.csv), each row a make job on its own copy of the tree.
# A row's own run never fails make, so that every row runs, and the summary fails on any row that was
# not killed, proved or waived, or that left no outcome.
MUTANT_IDS := $(shell python3 dv/mutants/run.py --list)
MUTANT_TIMEOUT := 1800
.PHONY: mutants $(addprefix mutant-,$(MUTANT_IDS))
mutants: $(addprefix mutant-,$(MUTANT_IDS))
	python3 dv/mutants/run.py --summary

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	-python3 dv/mutants/run.py --ids $* --record --make-jobs 1 --timeout $(MUTANT_TIMEOUT)
