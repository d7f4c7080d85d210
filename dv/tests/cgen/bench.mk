# Code generator unit bench
cgen_TOP := mgn_cgen
cgen_FILES := dv/tests/cgen/cgen.f
cgen_MODULES := test_cgen,test_cgen_mem
cgen_SEEDS := 1 2
cgen_TIMEOUT := 600
cgen_EXTRA := -I rtl/include
