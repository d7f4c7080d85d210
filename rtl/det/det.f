+incdir+rtl/include
rtl/det/mgn_det_slot.v
rtl/det/mgn_det_shift.v
rtl/det/mgn_det_term.v
rtl/det/mgn_det_offset.v
rtl/det/mgn_det_store.v
rtl/det/mgn_det_accum.v
rtl/det/mgn_det_seg.v
rtl/det/mgn_det_sqrt.v
rtl/det/mgn_det_stat.v
rtl/det/mgn_det_scan.v
rtl/det/mgn_det_tap.v
rtl/det/mgn_det_grid.v
rtl/det/mgn_det_regs.v
rtl/det/mgn_det.v
