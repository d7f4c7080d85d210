# Snapshot unit bench
snap_TOP := mgn_snap_tb
snap_FILES := dv/tests/snap/snap.f
snap_MODULES := test_snap
snap_SEEDS := 1 2
snap_TIMEOUT := 900
snap_DUT := mgn_snap
snap_EXTRA := -I rtl/include
