# Front end
fe_TOP := mgn_fe
fe_FILES := dv/tests/fe/fe.f
fe_MODULES := test_fe
fe_SEEDS := 1 2
fe_TIMEOUT := 600
fe_EXTRA := -I rtl/include
