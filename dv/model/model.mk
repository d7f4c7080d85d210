# Reference model: its own tests (CI) and the statistical runs (by hand)

MODEL_DIR := dv/model
MODEL_JOBS ?= 8
STATS_ARGS ?=

.PHONY: model-test stats

model-test:
	python3 -m pytest $(MODEL_DIR)/tests -q

stats:
	python3 $(MODEL_DIR)/stats.py all --jobs $(MODEL_JOBS) $(STATS_ARGS)
