# Confirmation bench: mgn_gpc with the grid tap driven from Python
gpc_TOP := mgn_gpc
gpc_FILES := dv/tests/gpc/gpc.f
gpc_MODULES := test_gpc
gpc_SEEDS := 1 2
gpc_TIMEOUT := 900
gpc_EXTRA := -I rtl/include
