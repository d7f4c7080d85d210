# Peak search bench, grid side driven from Python
pk_TOP := mgn_pk
pk_FILES := dv/tests/pk/pk.f
pk_MODULES := test_pk
pk_SEEDS := 1
pk_TIMEOUT := 900
pk_EXTRA := -I rtl/include
