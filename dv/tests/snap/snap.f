-f rtl/lib/lib.f
-f rtl/snap/snap.f
dv/checkers/mgn_snap_chk.sv
dv/tests/snap/mgn_snap_tb.sv
