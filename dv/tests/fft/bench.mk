# Correlation engine bench: NumPy reference and the bit-accurate model
fft_TOP := mgn_fft_tb
fft_FILES := dv/tests/fft/fft.f
fft_DUT := mgn_fft
fft_MODULES := test_fft,test_fft_model
fft_SEEDS := 1
fft_TIMEOUT := 900
fft_EXTRA := -I rtl/include

# The pass-time run alone is about 300,000 cycles, so it gets its own run
.PHONY: test-fft-pass
test-fft: test-fft-pass
test-fft-pass: fft_MODULES := test_fft_pass
test-fft-pass:
	$(call sim_run,fft,1,$(BUILD)/sim/fft/pass)

# By hand: inverse-frame headroom of C/A jobs on the model, behind the default schedules
# (about 15 minutes on two processes)
STUDY_ARGS ?=
.PHONY: stats-schedule
stats-schedule:
	python3 dv/tests/fft/schedule_study.py $(STUDY_ARGS)
