+incdir+rtl/include
rtl/snap/mgn_snap_capture.v
rtl/snap/mgn_snap_reader.v
rtl/snap/mgn_snap.v
