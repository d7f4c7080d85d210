# Carrier wipe unit bench, with Python stand-ins for the reader, the generator and the engine
wipe_TOP := mgn_wipe
wipe_FILES := dv/tests/wipe/wipe.f
wipe_MODULES := test_wipe
wipe_SEEDS := 1 2
wipe_TIMEOUT := 900
wipe_EXTRA := -I rtl/include
