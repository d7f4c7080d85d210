+incdir+rtl/include
-f rtl/mgn_top.f
dv/checkers/mgn_lib_chk.sv
dv/checkers/mgn_fe_chk.sv
dv/checkers/mgn_snap_chk.sv
dv/checkers/mgn_cycle_bound_chk.sv
dv/checkers/mgn_cgen_chk.sv
dv/checkers/mgn_wipe_chk.sv
dv/checkers/mgn_fft_chk.sv
dv/checkers/mgn_icm_chk.sv
dv/checkers/mgn_det_chk.sv
dv/checkers/mgn_pk_chk.sv
dv/checkers/mgn_trk_chk.sv
dv/checkers/mgn_gpc_chk.sv
dv/checkers/mgn_ctl_chk.sv
dv/checkers/mgn_lpa_chk.sv
dv/checkers/mgn_lpa_spm_chk.sv
dv/checkers/mgn_top_chk.sv
dv/tb/mgn_tb_player.sv
dv/tb/mgn_tb.sv
