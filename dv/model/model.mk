# Reference model: its own tests (CI) and the statistical runs (by hand)

MODEL_DIR := dv/model
MODEL_JOBS ?= 8
STATS_ARGS ?=

.PHONY: model-test stats stats-gain

model-test:
	python3 -m pytest $(MODEL_DIR)/tests -q

stats:
	python3 $(MODEL_DIR)/stats.py all --jobs $(MODEL_JOBS) $(STATS_ARGS)

# GPCDD layers and loss on the bit-accurate model (by hand, about 15 min on eight processes)
.PHONY: stats-confirm
stats-confirm:
	python3 $(MODEL_DIR)/confirm_runs.py layers --jobs $(MODEL_JOBS) $(STATS_ARGS)

# the drift-free layer trials alone, for the PCND-to-PCDD gain (about 15 minutes of CPU)
stats-gain:
	python3 $(MODEL_DIR)/stats.py gain --jobs $(MODEL_JOBS) $(STATS_ARGS)

# C/N0 estimator against the true C/N0 and the limit, locked loops at 1, 5 and 20 ms (by hand, about 5 minutes on two processes);
# STATS_ARGS="--handoff 370 31 --seeds 1 --length-ms 700" runs acceptance case 6's tracking instead
.PHONY: stats-cn0
stats-cn0:
	python3 $(MODEL_DIR)/cn0_study.py --jobs $(MODEL_JOBS) $(STATS_ARGS)

# C/N0 of symbol_dumps_4_and_10_ms's channels on the model: the C/N0 at the correlators with and without the other
# channel's code, windows of 4 and 32 dumps against it, and the decimation filters' loss (by hand, about 13
# minutes on two processes)
.PHONY: stats-cn0-symbol
stats-cn0-symbol:
	python3 $(MODEL_DIR)/cn0_symbol.py --jobs $(MODEL_JOBS) $(STATS_ARGS)

# Side-peak monitor false jumps on a main-peak BOC(1,1) channel at 20 and 25 dB-Hz, open loop on the
# bit-accurate channel (by hand, about 25 minutes on two processes)
SPM_ARGS ?= --seeds 4 --seconds 150
.PHONY: stats-spm stats-mboc
stats-spm:
	python3 $(MODEL_DIR)/boc_stats.py spm --jobs $(MODEL_JOBS) $(SPM_ARGS)

# CBOC, TMBOC and QMBOC pilots through a BOC(1,1) replica, each loss within 0.3 dB of the expected figure
stats-mboc:
	python3 $(MODEL_DIR)/boc_stats.py mboc $(STATS_ARGS)

# The same monitor settings on a channel started half a chip early, on a side peak: how often a window
# finds the main peak's side (by hand, about 5 minutes on one process)
SPM_SIDE_ARGS ?= --seeds 2 --seconds 30 --offset 0.5
.PHONY: stats-spm-side
stats-spm-side:
	python3 $(MODEL_DIR)/boc_stats.py spm --jobs 1 $(SPM_SIDE_ARGS)
