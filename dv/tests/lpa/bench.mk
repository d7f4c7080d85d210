# Loop-assist unit bench: mgn_lpa alone, dumps and taps driven from Python
lpa_TOP := mgn_lpa
lpa_FILES := dv/tests/lpa/lpa.f
lpa_MODULES := test_lpa
lpa_SEEDS := 1
lpa_TIMEOUT := 900
lpa_EXTRA := -I rtl/include
