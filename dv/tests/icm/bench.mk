# Interference monitor bench: sweeps against the reference, tone tables, registers, excision ranges
icm_TOP := mgn_icm_tb
icm_FILES := dv/tests/icm/icm.f
icm_DUT := mgn_icm
icm_MODULES := test_icm
icm_SEEDS := 1
icm_TIMEOUT := 1500
icm_EXTRA := -I rtl/include
