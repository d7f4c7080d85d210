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
