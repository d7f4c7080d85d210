# Tracking lane code generator bench: seeks of short and long codes, then run steps
cgen_lane_TOP := mgn_cgen_lane
cgen_lane_FILES := dv/tests/cgen_lane/cgen_lane.f
cgen_lane_MODULES := test_cgen_lane
cgen_lane_SEEDS := 1 2
cgen_lane_TIMEOUT := 600
cgen_lane_EXTRA := -I rtl/include
