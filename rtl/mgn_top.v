// Mindelo-GNSS baseband top: front end, snapshot, acquisition chain and control.
// We synchronize each domain's reset here and connect the units name for name
// following the internal interface conventions.

module mgn_top (
    input  wire        clk_core,
    input  wire        rst_core_n,
    input  wire        clk_fe,
    input  wire        rst_fe_n,
    input  wire [ 3:0] fe_a_i,
    input  wire [ 3:0] fe_a_q,
    input  wire [ 1:0] fe_a_mode,
    input  wire        fe_a_valid,
    input  wire [ 3:0] fe_b_i,
    input  wire [ 3:0] fe_b_q,
    input  wire [ 1:0] fe_b_mode,
    input  wire        fe_b_valid,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [15:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire [ 3:0] m_axi_awid,
    output wire [31:0] m_axi_awaddr,
    output wire [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire        m_axi_awlock,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    output wire [ 3:0] m_axi_awqos,
    output wire        m_axi_awvalid,
    input  wire        m_axi_awready,
    output wire [63:0] m_axi_wdata,
    output wire [ 7:0] m_axi_wstrb,
    output wire        m_axi_wlast,
    output wire        m_axi_wvalid,
    input  wire        m_axi_wready,
    input  wire [ 3:0] m_axi_bid,
    input  wire [ 1:0] m_axi_bresp,
    input  wire        m_axi_bvalid,
    output wire        m_axi_bready,
    output wire        irq
);

  `include "mgn_defs.vh"

  // reset synchronizers
  wire core_rst_n;
  wire fe_rst_n;

  mgn_rst_sync u_core_rst_sync (
      .clk      (clk_core),
      .rst_n_in (rst_core_n),
      .rst_n_out(core_rst_n)
  );

  mgn_rst_sync u_fe_rst_sync (
      .clk      (clk_fe),
      .rst_n_in (rst_fe_n),
      .rst_n_out(fe_rst_n)
  );

  // register bus
  wire                              ctl_rb_req_fe;
  wire                              ctl_rb_req_snap;
  wire                              ctl_rb_req_cgen;
  wire                              ctl_rb_req_wipe;
  wire                              ctl_rb_req_fft;
  wire                              ctl_rb_req_det;
  wire                              ctl_rb_req_pk;
  wire                              ctl_rb_req_icm;
  wire                              ctl_rb_req_gpc;
  wire                              ctl_rb_req_trk;
  wire                              ctl_rb_req_lpa;
  wire                              ctl_rb_write;
  wire [         MGN_RB_ADDR_W-1:0] ctl_rb_addr;
  wire [         MGN_RB_DATA_W-1:0] ctl_rb_wdata;
  wire                              fe_rb_ack;
  wire [         MGN_RB_DATA_W-1:0] fe_rb_rdata;
  wire                              fe_rb_err;
  wire                              snap_rb_ack;
  wire [         MGN_RB_DATA_W-1:0] snap_rb_rdata;
  wire                              snap_rb_err;
  wire                              cgen_rb_ack;
  wire [         MGN_RB_DATA_W-1:0] cgen_rb_rdata;
  wire                              cgen_rb_err;
  wire                              wipe_rb_ack;
  wire [         MGN_RB_DATA_W-1:0] wipe_rb_rdata;
  wire                              wipe_rb_err;
  wire                              fft_rb_ack;
  wire [         MGN_RB_DATA_W-1:0] fft_rb_rdata;
  wire                              fft_rb_err;
  wire                              det_rb_ack;
  wire [         MGN_RB_DATA_W-1:0] det_rb_rdata;
  wire                              det_rb_err;
  wire                              pk_rb_ack;
  wire [         MGN_RB_DATA_W-1:0] pk_rb_rdata;
  wire                              pk_rb_err;
  wire                              icm_rb_ack;
  wire [         MGN_RB_DATA_W-1:0] icm_rb_rdata;
  wire                              icm_rb_err;
  wire                              gpc_rb_ack;
  wire [         MGN_RB_DATA_W-1:0] gpc_rb_rdata;
  wire                              gpc_rb_err;
  wire                              trk_rb_ack;
  wire [         MGN_RB_DATA_W-1:0] trk_rb_rdata;
  wire                              trk_rb_err;
  wire                              lpa_rb_ack;
  wire [         MGN_RB_DATA_W-1:0] lpa_rb_rdata;
  wire                              lpa_rb_err;

  // job broadcast
  wire                              ctl_job_start;
  wire [            MGN_DESC_W-1:0] ctl_job_desc;
  wire [                      31:0] ctl_job_seq;
  wire                              ctl_job_abort;
  wire                              snap_idle;
  wire                              cgen_idle;
  wire [                       7:0] trk_mem_req;
  wire [                     103:0] trk_mem_addr;
  wire [                       7:0] trk_mem_seek;
  wire [                      63:0] trk_mem_age;
  wire [                       7:0] cgen_mem_gnt;
  wire [                       7:0] cgen_mem_rvalid;
  wire [                      31:0] cgen_mem_rdata;
  wire                              wipe_idle;
  wire                              fft_idle;
  wire                              det_idle;
  wire                              pk_idle;

  // front-end streams
  wire                              fe_a_out_valid;
  wire [          MGN_SAMPLE_W-1:0] fe_a_out_i;
  wire [          MGN_SAMPLE_W-1:0] fe_a_out_q;
  wire [            MGN_TICK_W-1:0] fe_a_out_tick;
  wire                              fe_a_out_gap;
  wire [                       1:0] fe_a_rate;
  wire [                       1:0] fe_a_band;
  wire                              fe_b_out_valid;
  wire [          MGN_SAMPLE_W-1:0] fe_b_out_i;
  wire [          MGN_SAMPLE_W-1:0] fe_b_out_q;
  wire [            MGN_TICK_W-1:0] fe_b_out_tick;
  wire                              fe_b_out_gap;
  wire [                       1:0] fe_b_rate;
  wire [                       1:0] fe_b_band;
  wire [            MGN_TICK_W-1:0] fe_tick;
  wire                              fe_evt_gap_a;
  wire                              fe_evt_gap_b;
  wire                              fe_evt_ovf;
  wire                              fe_evt_hist;

  // snapshot reader 0
  wire                              wipe_rd_req;
  wire [            MGN_TICK_W-1:0] wipe_rd_tick;
  wire [                      23:0] wipe_rd_len;
  wire                              wipe_rd_cancel;
  wire                              wipe_rd_ready;
  wire                              snap_rd0_valid;
  wire [            MGN_SNAP_W-1:0] snap_rd0_i;
  wire [            MGN_SNAP_W-1:0] snap_rd0_q;
  wire                              snap_rd0_last;
  wire [                       1:0] snap_rd0_err;
  wire                              snap_evt;

  // snapshot reader 1 and the notch inputs to the interference monitor
  wire                              icm_rd_req;
  wire [            MGN_TICK_W-1:0] icm_rd_tick;
  wire [                      23:0] icm_rd_len;
  wire                              icm_rd_cancel;
  wire                              icm_rd_ready;
  wire                              fe_a_tap_valid;
  wire [          MGN_SAMPLE_W-1:0] fe_a_tap_i;
  wire [          MGN_SAMPLE_W-1:0] fe_a_tap_q;
  wire [            MGN_TICK_W-1:0] fe_a_tap_tick;
  wire                              fe_a_tap_gap;
  wire                              fe_a_tap_flush;
  wire                              fe_b_tap_valid;
  wire [          MGN_SAMPLE_W-1:0] fe_b_tap_i;
  wire [          MGN_SAMPLE_W-1:0] fe_b_tap_q;
  wire [            MGN_TICK_W-1:0] fe_b_tap_tick;
  wire                              fe_b_tap_gap;
  wire                              fe_b_tap_flush;
  wire                              icm_irq;
  wire                              snap_rd1_valid;
  wire [            MGN_SNAP_W-1:0] snap_rd1_i;
  wire [            MGN_SNAP_W-1:0] snap_rd1_q;
  wire                              snap_rd1_last;
  wire [                       1:0] snap_rd1_err;

  // acquisition code generator
  wire                              wipe_gen_load;
  wire [                      19:0] wipe_gen_chip;
  wire                              wipe_gen_step;
  wire                              wipe_gen_mark;
  wire                              wipe_gen_restore;
  wire                              cgen_acq_slot;
  wire                              cgen_acq_ready;
  wire                              cgen_acq_chip;
  wire                              cgen_acq_ovl;

  // wipe blocks
  wire                              wipe_blk_ready;
  wire [                       1:0] wipe_blk_kind;
  wire [            MGN_PASS_W-1:0] wipe_blk_pass;
  wire [           MGN_PLANE_W-1:0] wipe_blk_plane;
  wire [                       2:0] wipe_blk_sub;
  wire [             MGN_BIN_W-1:0] wipe_blk_bin;
  wire [             MGN_SEG_W-1:0] wipe_blk_seg;
  wire [             MGN_SEG_W-1:0] wipe_blk_row;
  wire                              wipe_blk_last_pass;
  wire                              wipe_blk_last;
  wire [             MGN_EXP_W-1:0] wipe_blk_exp;
  wire                              fft_blk_take;
  wire                              wipe_out_valid;
  wire [            MGN_DATA_W-1:0] wipe_out_re;
  wire [            MGN_DATA_W-1:0] wipe_out_im;
  wire [                       1:0] wipe_job_err;

  // engine output
  wire                              fft_out_valid;
  wire [            MGN_DATA_W-1:0] fft_out_re;
  wire [            MGN_DATA_W-1:0] fft_out_im;
  wire [           MGN_POINT_W-1:0] fft_out_idx;
  wire                              fft_out_sof;
  wire                              fft_out_eof;
  wire [            MGN_PASS_W-1:0] fft_out_pass;
  wire [           MGN_PLANE_W-1:0] fft_out_plane;
  wire [             MGN_BIN_W-1:0] fft_out_bin;
  wire [             MGN_SEG_W-1:0] fft_out_seg;
  wire [             MGN_SEG_W-1:0] fft_out_row;
  wire [             MGN_EXP_W-1:0] fft_out_exp;
  wire                              fft_out_last_pass;
  wire                              fft_out_last;
  wire [                      31:0] fft_sat_count;
  wire                              det_frame_ready;

  // grid to peaks and dump
  wire                              det_wb_valid;
  wire [                      31:0] det_wb_value;
  wire [           MGN_POINT_W-1:0] det_wb_point;
  wire [             MGN_POINT_W:0] det_wb_cell;
  wire [             MGN_BIN_W-1:0] det_wb_bin;
  wire [           MGN_PLANE_W-1:0] det_wb_plane;
  wire                              det_wb_final;
  wire                              det_wb_eof;
  wire                              det_dump_valid;
  wire [                      63:0] det_dump_data;
  wire                              det_dump_last;
  wire                              ctl_dump_ready;
  wire                              det_done;
  wire [                    1727:0] gpc_cand_table;
  wire [                    1727:0] det_tap_cands;
  wire                              det_tap_valid;
  wire [                       5:0] det_tap_cand;
  wire [                       3:0] det_tap_pass;
  wire [                      15:0] det_tap_re;
  wire [                      15:0] det_tap_im;
  wire                              det_tap_ctr_valid;
  wire [                       5:0] det_tap_ctr_cand;
  wire                              det_tap_lo_valid;
  wire [                       5:0] det_tap_lo_cand;
  wire                              det_tap_hi_valid;
  wire [                       5:0] det_tap_hi_cand;
  wire [                      31:0] det_tap_stat;
  wire                              gpc_tap_ready;
  wire [                     479:0] pk_peak_list;
  wire [                      31:0] det_sat_count;
  wire                              det_acc_done;
  wire [                      15:0] det_passes_done;
  wire                              pk_zone_req;
  wire                              pk_zone_none;
  wire [           MGN_PLANE_W-1:0] pk_zone_plane;
  wire [             MGN_BIN_W-1:0] pk_zone_bin;
  wire [           MGN_POINT_W-1:0] pk_zone_point;
  wire                              det_zone_valid;
  wire [                      31:0] det_zone_value;
  wire                              pk_done;
  wire [                       4:0] ctl_rpt_idx;
  wire [                      63:0] pk_rpt_word;

  // confirmation and report words from the engine
  wire                              gpc_idle;
  wire                              gpc_done;
  wire [                      63:0] gpc_rpt_word;
  wire [                      63:0] fft_rpt_word;
  wire                              ctl_rpt_tap_valid;
  wire [                       4:0] ctl_rpt_tap_idx;
  wire [                      63:0] ctl_rpt_tap_word;

  // tracking and loop assist
  wire                              trk_irq;
  wire                              lpa_irq;
  wire                              trk_dump_valid;
  wire [              MGN_CH_W-1:0] trk_dump_ch;
  wire [             MGN_GEN_W-1:0] trk_dump_gen;
  wire [            MGN_TICK_W-1:0] trk_dump_tick;
  wire [                       4:0] trk_dump_ms;
  wire [                       4:0] trk_dump_flags;
  wire                              trk_dump_boc;
  wire [                       4:0] trk_dump_epoch;
  wire [            MGN_CORR_W-1:0] trk_dump_e_i;
  wire [            MGN_CORR_W-1:0] trk_dump_e_q;
  wire [            MGN_CORR_W-1:0] trk_dump_p_i;
  wire [            MGN_CORR_W-1:0] trk_dump_p_q;
  wire [            MGN_CORR_W-1:0] trk_dump_l_i;
  wire [            MGN_CORR_W-1:0] trk_dump_l_q;
  wire [            MGN_CORR_W-1:0] trk_dump_ve_i;
  wire [            MGN_CORR_W-1:0] trk_dump_ve_q;
  wire [            MGN_CORR_W-1:0] trk_dump_vl_i;
  wire [            MGN_CORR_W-1:0] trk_dump_vl_q;
  wire [             MGN_NCO_W-1:0] trk_dump_carr_freq;
  wire [             MGN_NCO_W-1:0] trk_dump_code_freq;
  wire                              lpa_nco_valid;
  wire [              MGN_CH_W-1:0] lpa_nco_ch;
  wire [             MGN_GEN_W-1:0] lpa_nco_gen;
  wire [             MGN_NCO_W-1:0] lpa_nco_carr_freq;
  wire [             MGN_NCO_W-1:0] lpa_nco_code_freq;
  wire [MGN_CHANNELS*MGN_GEN_W-1:0] trk_gen;
  wire                              lpa_gen_bump;
  wire [              MGN_CH_W-1:0] lpa_gen_bump_ch;
  wire                              lpa_bitsync_valid;
  wire [              MGN_CH_W-1:0] lpa_bitsync_ch;
  wire [                       4:0] lpa_bitsync_ms;
  wire                              lpa_ho_valid;
  wire [              MGN_CH_W-1:0] lpa_ho_ch;
  wire [            MGN_TICK_W-1:0] lpa_ho_tick;
  wire [            MGN_CHIP_W-1:0] lpa_ho_chip;
  wire [             MGN_NCO_W-1:0] lpa_ho_code_phase;
  wire [             MGN_NCO_W-1:0] lpa_ho_code_freq;
  wire [             MGN_NCO_W-1:0] lpa_ho_carr_freq;
  wire [             MGN_NCO_W-1:0] lpa_ho_carr_phase;
  wire                              trk_ho_ack;
  wire [                       2:0] trk_ho_err;
  wire                              lpa_jump_valid;
  wire [              MGN_CH_W-1:0] lpa_jump_ch;
  wire [             MGN_GEN_W-1:0] lpa_jump_gen;
  wire                              lpa_jump_dir;
  wire [            MGN_TICK_W-1:0] lpa_epoch_tick;
  wire                              lpa_epoch_arm;
  wire                              trk_epoch_done;

  // tone tables, notches and excision
  wire [           2*MGN_TONES-1:0] icm_tone_valid;
  wire [        2*MGN_TONES*32-1:0] icm_tone_freq;
  wire [                      15:0] icm_exc_half;
  wire [                      12:0] icm_exc_max;
  wire [         2*MGN_NOTCHES-1:0] icm_notch_engage;
  wire [         2*MGN_NOTCHES-1:0] icm_notch_seed;
  wire [                       1:0] icm_notch_freeze;
  wire [                       3:0] icm_notch_shift;
  wire [                       4:0] icm_notch_step;
  wire [      2*MGN_NOTCHES*32-1:0] fe_notch_freq;

  // units
  mgn_fe u_fe (
      .clk_fe          (clk_fe),
      .fe_rst_n        (fe_rst_n),
      .clk_core        (clk_core),
      .core_rst_n      (core_rst_n),
      .fe_a_i          (fe_a_i),
      .fe_a_q          (fe_a_q),
      .fe_a_mode       (fe_a_mode),
      .fe_a_valid      (fe_a_valid),
      .fe_b_i          (fe_b_i),
      .fe_b_q          (fe_b_q),
      .fe_b_mode       (fe_b_mode),
      .fe_b_valid      (fe_b_valid),
      .ctl_rb_req      (ctl_rb_req_fe),
      .ctl_rb_write    (ctl_rb_write),
      .ctl_rb_addr     (ctl_rb_addr),
      .ctl_rb_wdata    (ctl_rb_wdata),
      .fe_rb_ack       (fe_rb_ack),
      .fe_rb_rdata     (fe_rb_rdata),
      .fe_rb_err       (fe_rb_err),
      .fe_a_out_valid  (fe_a_out_valid),
      .fe_a_out_i      (fe_a_out_i),
      .fe_a_out_q      (fe_a_out_q),
      .fe_a_out_tick   (fe_a_out_tick),
      .fe_a_out_gap    (fe_a_out_gap),
      .fe_a_rate       (fe_a_rate),
      .fe_a_band       (fe_a_band),
      .fe_b_out_valid  (fe_b_out_valid),
      .fe_b_out_i      (fe_b_out_i),
      .fe_b_out_q      (fe_b_out_q),
      .fe_b_out_tick   (fe_b_out_tick),
      .fe_b_out_gap    (fe_b_out_gap),
      .fe_b_rate       (fe_b_rate),
      .fe_b_band       (fe_b_band),
      .fe_tick         (fe_tick),
      .fe_evt_gap_a    (fe_evt_gap_a),
      .fe_evt_gap_b    (fe_evt_gap_b),
      .fe_evt_ovf      (fe_evt_ovf),
      .fe_evt_hist     (fe_evt_hist),
      .fe_a_tap_valid  (fe_a_tap_valid),
      .fe_a_tap_i      (fe_a_tap_i),
      .fe_a_tap_q      (fe_a_tap_q),
      .fe_a_tap_tick   (fe_a_tap_tick),
      .fe_a_tap_gap    (fe_a_tap_gap),
      .fe_a_tap_flush  (fe_a_tap_flush),
      .fe_b_tap_valid  (fe_b_tap_valid),
      .fe_b_tap_i      (fe_b_tap_i),
      .fe_b_tap_q      (fe_b_tap_q),
      .fe_b_tap_tick   (fe_b_tap_tick),
      .fe_b_tap_gap    (fe_b_tap_gap),
      .fe_b_tap_flush  (fe_b_tap_flush),
      .icm_notch_engage(icm_notch_engage),
      .icm_notch_seed  (icm_notch_seed),
      .icm_tone_freq   (icm_tone_freq),
      .icm_notch_freeze(icm_notch_freeze),
      .icm_notch_shift (icm_notch_shift),
      .icm_notch_step  (icm_notch_step),
      .fe_notch_freq   (fe_notch_freq)
  );

  mgn_snap u_snap (
      .clk_core      (clk_core),
      .core_rst_n    (core_rst_n),
      .ctl_rb_req    (ctl_rb_req_snap),
      .ctl_rb_write  (ctl_rb_write),
      .ctl_rb_addr   (ctl_rb_addr),
      .ctl_rb_wdata  (ctl_rb_wdata),
      .snap_rb_ack   (snap_rb_ack),
      .snap_rb_rdata (snap_rb_rdata),
      .snap_rb_err   (snap_rb_err),
      .ctl_job_abort (ctl_job_abort),
      .fe_a_out_valid(fe_a_out_valid),
      .fe_a_out_i    (fe_a_out_i),
      .fe_a_out_q    (fe_a_out_q),
      .fe_a_out_tick (fe_a_out_tick),
      .fe_a_out_gap  (fe_a_out_gap),
      .fe_a_rate     (fe_a_rate),
      .fe_b_out_valid(fe_b_out_valid),
      .fe_b_out_i    (fe_b_out_i),
      .fe_b_out_q    (fe_b_out_q),
      .fe_b_out_tick (fe_b_out_tick),
      .fe_b_out_gap  (fe_b_out_gap),
      .fe_b_rate     (fe_b_rate),
      .wipe_rd_req   (wipe_rd_req),
      .wipe_rd_tick  (wipe_rd_tick),
      .wipe_rd_len   (wipe_rd_len),
      .wipe_rd_cancel(wipe_rd_cancel),
      .wipe_rd_ready (wipe_rd_ready),
      .snap_rd0_valid(snap_rd0_valid),
      .snap_rd0_i    (snap_rd0_i),
      .snap_rd0_q    (snap_rd0_q),
      .snap_rd0_last (snap_rd0_last),
      .snap_rd0_err  (snap_rd0_err),
      .icm_rd_req    (icm_rd_req),
      .icm_rd_tick   (icm_rd_tick),
      .icm_rd_len    (icm_rd_len),
      .icm_rd_cancel (icm_rd_cancel),
      .icm_rd_ready  (icm_rd_ready),
      .snap_rd1_valid(snap_rd1_valid),
      .snap_rd1_i    (snap_rd1_i),
      .snap_rd1_q    (snap_rd1_q),
      .snap_rd1_last (snap_rd1_last),
      .snap_rd1_err  (snap_rd1_err),
      .snap_evt      (snap_evt),
      .snap_idle     (snap_idle)
  );

  mgn_cgen u_cgen (
      .clk_core        (clk_core),
      .core_rst_n      (core_rst_n),
      .ctl_rb_req      (ctl_rb_req_cgen),
      .ctl_rb_write    (ctl_rb_write),
      .ctl_rb_addr     (ctl_rb_addr),
      .ctl_rb_wdata    (ctl_rb_wdata),
      .cgen_rb_ack     (cgen_rb_ack),
      .cgen_rb_rdata   (cgen_rb_rdata),
      .cgen_rb_err     (cgen_rb_err),
      .ctl_job_start   (ctl_job_start),
      .ctl_job_desc    (ctl_job_desc),
      .ctl_job_abort   (ctl_job_abort),
      .wipe_gen_load   (wipe_gen_load),
      .wipe_gen_chip   (wipe_gen_chip),
      .wipe_gen_step   (wipe_gen_step),
      .wipe_gen_mark   (wipe_gen_mark),
      .wipe_gen_restore(wipe_gen_restore),
      .cgen_acq_ready  (cgen_acq_ready),
      .cgen_acq_chip   (cgen_acq_chip),
      .cgen_acq_ovl    (cgen_acq_ovl),
      .cgen_acq_slot   (cgen_acq_slot),
      .cgen_idle       (cgen_idle),
      .trk_mem_req     (trk_mem_req),
      .trk_mem_addr    (trk_mem_addr),
      .trk_mem_seek    (trk_mem_seek),
      .trk_mem_age     (trk_mem_age),
      .cgen_mem_gnt    (cgen_mem_gnt),
      .cgen_mem_rvalid (cgen_mem_rvalid),
      .cgen_mem_rdata  (cgen_mem_rdata)
  );

  mgn_wipe u_wipe (
      .clk_core          (clk_core),
      .core_rst_n        (core_rst_n),
      .ctl_rb_req        (ctl_rb_req_wipe),
      .ctl_rb_write      (ctl_rb_write),
      .ctl_rb_addr       (ctl_rb_addr),
      .ctl_rb_wdata      (ctl_rb_wdata),
      .wipe_rb_ack       (wipe_rb_ack),
      .wipe_rb_rdata     (wipe_rb_rdata),
      .wipe_rb_err       (wipe_rb_err),
      .ctl_job_start     (ctl_job_start),
      .ctl_job_desc      (ctl_job_desc),
      .ctl_job_abort     (ctl_job_abort),
      .wipe_idle         (wipe_idle),
      .wipe_job_err      (wipe_job_err),
      .wipe_rd_req       (wipe_rd_req),
      .wipe_rd_tick      (wipe_rd_tick),
      .wipe_rd_len       (wipe_rd_len),
      .wipe_rd_cancel    (wipe_rd_cancel),
      .snap_rd0_valid    (snap_rd0_valid),
      .wipe_rd_ready     (wipe_rd_ready),
      .snap_rd0_i        (snap_rd0_i),
      .snap_rd0_q        (snap_rd0_q),
      .snap_rd0_last     (snap_rd0_last),
      .snap_rd0_err      (snap_rd0_err),
      .wipe_gen_load     (wipe_gen_load),
      .wipe_gen_chip     (wipe_gen_chip),
      .wipe_gen_step     (wipe_gen_step),
      .wipe_gen_mark     (wipe_gen_mark),
      .wipe_gen_restore  (wipe_gen_restore),
      .cgen_acq_ready    (cgen_acq_ready),
      .cgen_acq_chip     (cgen_acq_chip),
      .cgen_acq_slot     (cgen_acq_slot),
      .wipe_blk_ready    (wipe_blk_ready),
      .wipe_blk_kind     (wipe_blk_kind),
      .wipe_blk_pass     (wipe_blk_pass),
      .wipe_blk_plane    (wipe_blk_plane),
      .wipe_blk_sub      (wipe_blk_sub),
      .wipe_blk_bin      (wipe_blk_bin),
      .wipe_blk_seg      (wipe_blk_seg),
      .wipe_blk_row      (wipe_blk_row),
      .wipe_blk_last_pass(wipe_blk_last_pass),
      .wipe_blk_last     (wipe_blk_last),
      .wipe_blk_exp      (wipe_blk_exp),
      .fft_blk_take      (fft_blk_take),
      .wipe_out_valid    (wipe_out_valid),
      .wipe_out_re       (wipe_out_re),
      .wipe_out_im       (wipe_out_im)
  );

  mgn_fft u_fft (
      .clk_core          (clk_core),
      .core_rst_n        (core_rst_n),
      .ctl_rb_req        (ctl_rb_req_fft),
      .ctl_rb_write      (ctl_rb_write),
      .ctl_rb_addr       (ctl_rb_addr),
      .ctl_rb_wdata      (ctl_rb_wdata),
      .fft_rb_ack        (fft_rb_ack),
      .fft_rb_rdata      (fft_rb_rdata),
      .fft_rb_err        (fft_rb_err),
      .ctl_job_start     (ctl_job_start),
      .ctl_job_desc      (ctl_job_desc),
      .ctl_job_abort     (ctl_job_abort),
      .fft_idle          (fft_idle),
      .wipe_blk_ready    (wipe_blk_ready),
      .wipe_blk_kind     (wipe_blk_kind),
      .wipe_blk_pass     (wipe_blk_pass),
      .wipe_blk_plane    (wipe_blk_plane),
      .wipe_blk_sub      (wipe_blk_sub),
      .wipe_blk_last_pass(wipe_blk_last_pass),
      .wipe_blk_last     (wipe_blk_last),
      .wipe_blk_exp      (wipe_blk_exp),
      .wipe_blk_bin      (wipe_blk_bin),
      .wipe_blk_seg      (wipe_blk_seg),
      .wipe_blk_row      (wipe_blk_row),
      .fft_blk_take      (fft_blk_take),
      .wipe_out_valid    (wipe_out_valid),
      .wipe_out_re       (wipe_out_re),
      .wipe_out_im       (wipe_out_im),
      .det_frame_ready   (det_frame_ready),
      .fft_out_valid     (fft_out_valid),
      .fft_out_re        (fft_out_re),
      .fft_out_im        (fft_out_im),
      .fft_out_idx       (fft_out_idx),
      .fft_out_sof       (fft_out_sof),
      .fft_out_eof       (fft_out_eof),
      .fft_out_pass      (fft_out_pass),
      .fft_out_plane     (fft_out_plane),
      .fft_out_bin       (fft_out_bin),
      .fft_out_seg       (fft_out_seg),
      .fft_out_row       (fft_out_row),
      .fft_out_exp       (fft_out_exp),
      .fft_out_last_pass (fft_out_last_pass),
      .fft_out_last      (fft_out_last),
      .fft_sat_count     (fft_sat_count),
      .icm_tone_valid    (icm_tone_valid),
      .icm_tone_freq     (icm_tone_freq),
      .icm_exc_half      (icm_exc_half),
      .icm_exc_max       (icm_exc_max),
      .ctl_rpt_idx       (ctl_rpt_idx),
      .fft_rpt_word      (fft_rpt_word)
  );

  // Push keeps a segmented window within 8,192 cells, so the window index of
  // a write-back fits the peak search's 13-bit point.
  assign det_wb_point = det_wb_cell[MGN_POINT_W-1:0];
  wire unused_wb_cell = det_wb_cell[MGN_POINT_W];

  mgn_det u_det (
      .clk_core         (clk_core),
      .core_rst_n       (core_rst_n),
      .ctl_rb_req       (ctl_rb_req_det),
      .ctl_rb_write     (ctl_rb_write),
      .ctl_rb_addr      (ctl_rb_addr),
      .ctl_rb_wdata     (ctl_rb_wdata),
      .det_rb_ack       (det_rb_ack),
      .det_rb_rdata     (det_rb_rdata),
      .det_rb_err       (det_rb_err),
      .ctl_job_start    (ctl_job_start),
      .ctl_job_desc     (ctl_job_desc),
      .ctl_job_abort    (ctl_job_abort),
      .det_idle         (det_idle),
      .fft_out_valid    (fft_out_valid),
      .fft_out_re       (fft_out_re),
      .fft_out_im       (fft_out_im),
      .fft_out_idx      (fft_out_idx),
      .fft_out_sof      (fft_out_sof),
      .fft_out_eof      (fft_out_eof),
      .fft_out_pass     (fft_out_pass),
      .fft_out_plane    (fft_out_plane),
      .fft_out_bin      (fft_out_bin),
      .fft_out_seg      (fft_out_seg),
      .fft_out_row      (fft_out_row),
      .fft_out_exp      (fft_out_exp),
      .fft_out_last_pass(fft_out_last_pass),
      .fft_out_last     (fft_out_last),
      .det_frame_ready  (det_frame_ready),
      .det_wb_valid     (det_wb_valid),
      .det_wb_value     (det_wb_value),
      .det_wb_point     (det_wb_cell),
      .det_wb_bin       (det_wb_bin),
      .det_wb_plane     (det_wb_plane),
      .det_wb_final     (det_wb_final),
      .det_wb_eof       (det_wb_eof),
      .det_acc_done     (det_acc_done),
      .det_passes_done  (det_passes_done),
      .pk_zone_req      (pk_zone_req),
      .pk_zone_none     (pk_zone_none),
      .pk_zone_plane    (pk_zone_plane),
      .pk_zone_bin      (pk_zone_bin),
      .pk_zone_point    ({1'b0, pk_zone_point}),
      .det_zone_valid   (det_zone_valid),
      .det_zone_value   (det_zone_value),
      .det_dump_valid   (det_dump_valid),
      .det_dump_data    (det_dump_data),
      .det_dump_last    (det_dump_last),
      .ctl_dump_ready   (ctl_dump_ready),
      .det_done         (det_done),
      .det_sat_count    (det_sat_count),
      .gpc_cand_table   (gpc_cand_table),
      .pk_peak_list     (pk_peak_list),
      .gpc_tap_ready    (gpc_tap_ready),
      .det_tap_cands    (det_tap_cands),
      .det_tap_valid    (det_tap_valid),
      .det_tap_cand     (det_tap_cand),
      .det_tap_pass     (det_tap_pass),
      .det_tap_re       (det_tap_re),
      .det_tap_im       (det_tap_im),
      .det_tap_ctr_valid(det_tap_ctr_valid),
      .det_tap_ctr_cand (det_tap_ctr_cand),
      .det_tap_lo_valid (det_tap_lo_valid),
      .det_tap_lo_cand  (det_tap_lo_cand),
      .det_tap_hi_valid (det_tap_hi_valid),
      .det_tap_hi_cand  (det_tap_hi_cand),
      .det_tap_stat     (det_tap_stat)
  );

  mgn_pk u_pk (
      .clk_core       (clk_core),
      .core_rst_n     (core_rst_n),
      .ctl_rb_req     (ctl_rb_req_pk),
      .ctl_rb_write   (ctl_rb_write),
      .ctl_rb_addr    (ctl_rb_addr),
      .ctl_rb_wdata   (ctl_rb_wdata),
      .pk_rb_ack      (pk_rb_ack),
      .pk_rb_rdata    (pk_rb_rdata),
      .pk_rb_err      (pk_rb_err),
      .ctl_job_start  (ctl_job_start),
      .ctl_job_desc   (ctl_job_desc),
      .ctl_job_abort  (ctl_job_abort),
      .pk_idle        (pk_idle),
      .det_wb_valid   (det_wb_valid),
      .det_wb_value   (det_wb_value),
      .det_wb_point   (det_wb_point),
      .det_wb_bin     (det_wb_bin),
      .det_wb_plane   (det_wb_plane),
      .det_wb_final   (det_wb_final),
      .det_wb_eof     (det_wb_eof),
      .det_acc_done   (det_acc_done),
      .det_passes_done(det_passes_done),
      .det_zone_valid (det_zone_valid),
      .det_zone_value (det_zone_value),
      .det_done       (det_done),
      .det_sat_count  (det_sat_count),
      .fft_sat_count  (fft_sat_count),
      .pk_zone_req    (pk_zone_req),
      .pk_zone_none   (pk_zone_none),
      .pk_zone_plane  (pk_zone_plane),
      .pk_zone_bin    (pk_zone_bin),
      .pk_zone_point  (pk_zone_point),
      .pk_done        (pk_done),
      .ctl_rpt_idx    (ctl_rpt_idx),
      .pk_rpt_word    (pk_rpt_word),
      .pk_peak_list   (pk_peak_list)
  );

  mgn_icm u_icm (
      .clk_core        (clk_core),
      .core_rst_n      (core_rst_n),
      .ctl_rb_req      (ctl_rb_req_icm),
      .ctl_rb_write    (ctl_rb_write),
      .ctl_rb_addr     (ctl_rb_addr),
      .ctl_rb_wdata    (ctl_rb_wdata),
      .icm_rb_ack      (icm_rb_ack),
      .icm_rb_rdata    (icm_rb_rdata),
      .icm_rb_err      (icm_rb_err),
      .icm_irq         (icm_irq),
      .icm_rd_req      (icm_rd_req),
      .icm_rd_tick     (icm_rd_tick),
      .icm_rd_len      (icm_rd_len),
      .icm_rd_cancel   (icm_rd_cancel),
      .icm_rd_ready    (icm_rd_ready),
      .snap_rd1_valid  (snap_rd1_valid),
      .snap_rd1_i      (snap_rd1_i),
      .snap_rd1_q      (snap_rd1_q),
      .snap_rd1_last   (snap_rd1_last),
      .snap_rd1_err    (snap_rd1_err),
      .fe_a_tap_valid  (fe_a_tap_valid),
      .fe_a_tap_i      (fe_a_tap_i),
      .fe_a_tap_q      (fe_a_tap_q),
      .fe_a_tap_tick   (fe_a_tap_tick),
      .fe_a_tap_gap    (fe_a_tap_gap),
      .fe_a_tap_flush  (fe_a_tap_flush),
      .fe_b_tap_valid  (fe_b_tap_valid),
      .fe_b_tap_i      (fe_b_tap_i),
      .fe_b_tap_q      (fe_b_tap_q),
      .fe_b_tap_tick   (fe_b_tap_tick),
      .fe_b_tap_gap    (fe_b_tap_gap),
      .fe_b_tap_flush  (fe_b_tap_flush),
      .icm_tone_valid  (icm_tone_valid),
      .icm_tone_freq   (icm_tone_freq),
      .icm_exc_half    (icm_exc_half),
      .icm_exc_max     (icm_exc_max),
      .icm_notch_engage(icm_notch_engage),
      .icm_notch_seed  (icm_notch_seed),
      .icm_notch_freeze(icm_notch_freeze),
      .icm_notch_shift (icm_notch_shift),
      .icm_notch_step  (icm_notch_step),
      .fe_notch_freq   (fe_notch_freq)
  );

  mgn_gpc u_gpc (
      .clk_core         (clk_core),
      .core_rst_n       (core_rst_n),
      .ctl_rb_req       (ctl_rb_req_gpc),
      .ctl_rb_write     (ctl_rb_write),
      .ctl_rb_addr      (ctl_rb_addr),
      .ctl_rb_wdata     (ctl_rb_wdata),
      .gpc_rb_ack       (gpc_rb_ack),
      .gpc_rb_rdata     (gpc_rb_rdata),
      .gpc_rb_err       (gpc_rb_err),
      .ctl_job_start    (ctl_job_start),
      .ctl_job_desc     (ctl_job_desc),
      .ctl_job_seq      (ctl_job_seq),
      .ctl_job_abort    (ctl_job_abort),
      .gpc_idle         (gpc_idle),
      .det_done         (det_done),
      .gpc_done         (gpc_done),
      .gpc_cand_table   (gpc_cand_table),
      .det_tap_cands    (det_tap_cands),
      .det_tap_valid    (det_tap_valid),
      .det_tap_cand     (det_tap_cand),
      .det_tap_pass     (det_tap_pass),
      .det_tap_re       (det_tap_re),
      .det_tap_im       (det_tap_im),
      .det_tap_ctr_valid(det_tap_ctr_valid),
      .det_tap_ctr_cand (det_tap_ctr_cand),
      .det_tap_lo_valid (det_tap_lo_valid),
      .det_tap_lo_cand  (det_tap_lo_cand),
      .det_tap_hi_valid (det_tap_hi_valid),
      .det_tap_hi_cand  (det_tap_hi_cand),
      .det_tap_stat     (det_tap_stat),
      .gpc_tap_ready    (gpc_tap_ready),
      .ctl_rpt_idx      (ctl_rpt_idx),
      .gpc_rpt_word     (gpc_rpt_word)
  );

  mgn_trk u_trk (
      .clk_core          (clk_core),
      .core_rst_n        (core_rst_n),
      .ctl_rb_req        (ctl_rb_req_trk),
      .ctl_rb_write      (ctl_rb_write),
      .ctl_rb_addr       (ctl_rb_addr),
      .ctl_rb_wdata      (ctl_rb_wdata),
      .trk_rb_ack        (trk_rb_ack),
      .trk_rb_rdata      (trk_rb_rdata),
      .trk_rb_err        (trk_rb_err),
      .trk_irq           (trk_irq),
      .fe_a_out_valid    (fe_a_out_valid),
      .fe_a_out_i        (fe_a_out_i),
      .fe_a_out_q        (fe_a_out_q),
      .fe_a_out_tick     (fe_a_out_tick),
      .fe_a_out_gap      (fe_a_out_gap),
      .fe_a_rate         (fe_a_rate),
      .fe_b_out_valid    (fe_b_out_valid),
      .fe_b_out_i        (fe_b_out_i),
      .fe_b_out_q        (fe_b_out_q),
      .fe_b_out_tick     (fe_b_out_tick),
      .fe_b_out_gap      (fe_b_out_gap),
      .fe_b_rate         (fe_b_rate),
      .fe_tick           (fe_tick),
      .trk_dump_valid    (trk_dump_valid),
      .trk_dump_ch       (trk_dump_ch),
      .trk_dump_gen      (trk_dump_gen),
      .trk_dump_tick     (trk_dump_tick),
      .trk_dump_ms       (trk_dump_ms),
      .trk_dump_flags    (trk_dump_flags),
      .trk_dump_boc      (trk_dump_boc),
      .trk_dump_epoch    (trk_dump_epoch),
      .trk_dump_e_i      (trk_dump_e_i),
      .trk_dump_e_q      (trk_dump_e_q),
      .trk_dump_p_i      (trk_dump_p_i),
      .trk_dump_p_q      (trk_dump_p_q),
      .trk_dump_l_i      (trk_dump_l_i),
      .trk_dump_l_q      (trk_dump_l_q),
      .trk_dump_ve_i     (trk_dump_ve_i),
      .trk_dump_ve_q     (trk_dump_ve_q),
      .trk_dump_vl_i     (trk_dump_vl_i),
      .trk_dump_vl_q     (trk_dump_vl_q),
      .trk_dump_carr_freq(trk_dump_carr_freq),
      .trk_dump_code_freq(trk_dump_code_freq),
      .lpa_nco_valid     (lpa_nco_valid),
      .lpa_nco_ch        (lpa_nco_ch),
      .lpa_nco_gen       (lpa_nco_gen),
      .lpa_nco_carr_freq (lpa_nco_carr_freq),
      .lpa_nco_code_freq (lpa_nco_code_freq),
      .trk_gen           (trk_gen),
      .lpa_gen_bump      (lpa_gen_bump),
      .lpa_gen_bump_ch   (lpa_gen_bump_ch),
      .lpa_bitsync_valid (lpa_bitsync_valid),
      .lpa_bitsync_ch    (lpa_bitsync_ch),
      .lpa_bitsync_ms    (lpa_bitsync_ms),
      .lpa_ho_valid      (lpa_ho_valid),
      .lpa_ho_ch         (lpa_ho_ch),
      .lpa_ho_tick       (lpa_ho_tick),
      .lpa_ho_chip       (lpa_ho_chip),
      .lpa_ho_code_phase (lpa_ho_code_phase),
      .lpa_ho_code_freq  (lpa_ho_code_freq),
      .lpa_ho_carr_freq  (lpa_ho_carr_freq),
      .lpa_ho_carr_phase (lpa_ho_carr_phase),
      .trk_ho_ack        (trk_ho_ack),
      .trk_ho_err        (trk_ho_err),
      .lpa_jump_valid    (lpa_jump_valid),
      .lpa_jump_ch       (lpa_jump_ch),
      .lpa_jump_gen      (lpa_jump_gen),
      .lpa_jump_dir      (lpa_jump_dir),
      .lpa_epoch_tick    (lpa_epoch_tick),
      .lpa_epoch_arm     (lpa_epoch_arm),
      .trk_epoch_done    (trk_epoch_done),
      .trk_mem_req       (trk_mem_req),
      .trk_mem_addr      (trk_mem_addr),
      .trk_mem_seek      (trk_mem_seek),
      .trk_mem_age       (trk_mem_age),
      .cgen_mem_gnt      (cgen_mem_gnt),
      .cgen_mem_rvalid   (cgen_mem_rvalid),
      .cgen_mem_rdata    (cgen_mem_rdata)
  );

  mgn_lpa u_lpa (
      .clk_core          (clk_core),
      .core_rst_n        (core_rst_n),
      .ctl_rb_req        (ctl_rb_req_lpa),
      .ctl_rb_write      (ctl_rb_write),
      .ctl_rb_addr       (ctl_rb_addr),
      .ctl_rb_wdata      (ctl_rb_wdata),
      .lpa_rb_ack        (lpa_rb_ack),
      .lpa_rb_rdata      (lpa_rb_rdata),
      .lpa_rb_err        (lpa_rb_err),
      .lpa_irq           (lpa_irq),
      .fe_tick           (fe_tick),
      .fe_evt_gap_a      (fe_evt_gap_a),
      .fe_evt_gap_b      (fe_evt_gap_b),
      .ctl_job_start     (ctl_job_start),
      .ctl_job_desc      (ctl_job_desc),
      .ctl_job_seq       (ctl_job_seq),
      .ctl_rpt_tap_valid (ctl_rpt_tap_valid),
      .ctl_rpt_tap_idx   (ctl_rpt_tap_idx),
      .ctl_rpt_tap_word  (ctl_rpt_tap_word),
      .trk_dump_valid    (trk_dump_valid),
      .trk_dump_ch       (trk_dump_ch),
      .trk_dump_gen      (trk_dump_gen),
      .trk_dump_tick     (trk_dump_tick),
      .trk_dump_ms       (trk_dump_ms),
      .trk_dump_flags    (trk_dump_flags),
      .trk_dump_boc      (trk_dump_boc),
      .trk_dump_epoch    (trk_dump_epoch),
      .trk_dump_e_i      (trk_dump_e_i),
      .trk_dump_e_q      (trk_dump_e_q),
      .trk_dump_p_i      (trk_dump_p_i),
      .trk_dump_p_q      (trk_dump_p_q),
      .trk_dump_l_i      (trk_dump_l_i),
      .trk_dump_l_q      (trk_dump_l_q),
      .trk_dump_ve_i     (trk_dump_ve_i),
      .trk_dump_ve_q     (trk_dump_ve_q),
      .trk_dump_vl_i     (trk_dump_vl_i),
      .trk_dump_vl_q     (trk_dump_vl_q),
      .trk_dump_carr_freq(trk_dump_carr_freq),
      .trk_dump_code_freq(trk_dump_code_freq),
      .lpa_nco_valid     (lpa_nco_valid),
      .lpa_nco_ch        (lpa_nco_ch),
      .lpa_nco_gen       (lpa_nco_gen),
      .lpa_nco_carr_freq (lpa_nco_carr_freq),
      .lpa_nco_code_freq (lpa_nco_code_freq),
      .trk_gen           (trk_gen),
      .lpa_gen_bump      (lpa_gen_bump),
      .lpa_gen_bump_ch   (lpa_gen_bump_ch),
      .lpa_bitsync_valid (lpa_bitsync_valid),
      .lpa_bitsync_ch    (lpa_bitsync_ch),
      .lpa_bitsync_ms    (lpa_bitsync_ms),
      .lpa_ho_valid      (lpa_ho_valid),
      .lpa_ho_ch         (lpa_ho_ch),
      .lpa_ho_tick       (lpa_ho_tick),
      .lpa_ho_chip       (lpa_ho_chip),
      .lpa_ho_code_phase (lpa_ho_code_phase),
      .lpa_ho_code_freq  (lpa_ho_code_freq),
      .lpa_ho_carr_freq  (lpa_ho_carr_freq),
      .lpa_ho_carr_phase (lpa_ho_carr_phase),
      .trk_ho_ack        (trk_ho_ack),
      .trk_ho_err        (trk_ho_err),
      .lpa_jump_valid    (lpa_jump_valid),
      .lpa_jump_ch       (lpa_jump_ch),
      .lpa_jump_gen      (lpa_jump_gen),
      .lpa_jump_dir      (lpa_jump_dir),
      .lpa_epoch_tick    (lpa_epoch_tick),
      .lpa_epoch_arm     (lpa_epoch_arm),
      .trk_epoch_done    (trk_epoch_done)
  );

  mgn_ctl u_ctl (
      .clk_core         (clk_core),
      .core_rst_n       (core_rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .irq              (irq),
      .ctl_rb_req_fe    (ctl_rb_req_fe),
      .ctl_rb_req_snap  (ctl_rb_req_snap),
      .ctl_rb_req_cgen  (ctl_rb_req_cgen),
      .ctl_rb_req_wipe  (ctl_rb_req_wipe),
      .ctl_rb_req_fft   (ctl_rb_req_fft),
      .ctl_rb_req_det   (ctl_rb_req_det),
      .ctl_rb_req_pk    (ctl_rb_req_pk),
      .ctl_rb_req_icm   (ctl_rb_req_icm),
      .ctl_rb_req_gpc   (ctl_rb_req_gpc),
      .ctl_rb_req_trk   (ctl_rb_req_trk),
      .ctl_rb_req_lpa   (ctl_rb_req_lpa),
      .ctl_rb_write     (ctl_rb_write),
      .ctl_rb_addr      (ctl_rb_addr),
      .ctl_rb_wdata     (ctl_rb_wdata),
      .fe_rb_ack        (fe_rb_ack),
      .fe_rb_rdata      (fe_rb_rdata),
      .fe_rb_err        (fe_rb_err),
      .snap_rb_ack      (snap_rb_ack),
      .snap_rb_rdata    (snap_rb_rdata),
      .snap_rb_err      (snap_rb_err),
      .cgen_rb_ack      (cgen_rb_ack),
      .cgen_rb_rdata    (cgen_rb_rdata),
      .cgen_rb_err      (cgen_rb_err),
      .wipe_rb_ack      (wipe_rb_ack),
      .wipe_rb_rdata    (wipe_rb_rdata),
      .wipe_rb_err      (wipe_rb_err),
      .fft_rb_ack       (fft_rb_ack),
      .fft_rb_rdata     (fft_rb_rdata),
      .fft_rb_err       (fft_rb_err),
      .det_rb_ack       (det_rb_ack),
      .det_rb_rdata     (det_rb_rdata),
      .det_rb_err       (det_rb_err),
      .pk_rb_ack        (pk_rb_ack),
      .pk_rb_rdata      (pk_rb_rdata),
      .pk_rb_err        (pk_rb_err),
      .icm_rb_ack       (icm_rb_ack),
      .icm_rb_rdata     (icm_rb_rdata),
      .icm_rb_err       (icm_rb_err),
      .gpc_rb_ack       (gpc_rb_ack),
      .gpc_rb_rdata     (gpc_rb_rdata),
      .gpc_rb_err       (gpc_rb_err),
      .trk_rb_ack       (trk_rb_ack),
      .trk_rb_rdata     (trk_rb_rdata),
      .trk_rb_err       (trk_rb_err),
      .lpa_rb_ack       (lpa_rb_ack),
      .lpa_rb_rdata     (lpa_rb_rdata),
      .lpa_rb_err       (lpa_rb_err),
      .ctl_job_start    (ctl_job_start),
      .ctl_job_desc     (ctl_job_desc),
      .ctl_job_seq      (ctl_job_seq),
      .ctl_job_abort    (ctl_job_abort),
      .snap_idle        (snap_idle),
      .cgen_idle        (cgen_idle),
      .wipe_idle        (wipe_idle),
      .fft_idle         (fft_idle),
      .det_idle         (det_idle),
      .pk_idle          (pk_idle),
      .gpc_idle         (gpc_idle),
      .fe_a_rate        (fe_a_rate),
      .fe_a_band        (fe_a_band),
      .fe_b_rate        (fe_b_rate),
      .fe_b_band        (fe_b_band),
      .wipe_job_err     (wipe_job_err),
      .det_dump_valid   (det_dump_valid),
      .det_dump_data    (det_dump_data),
      .det_dump_last    (det_dump_last),
      .ctl_dump_ready   (ctl_dump_ready),
      .det_done         (det_done),
      .pk_done          (pk_done),
      .gpc_done         (gpc_done),
      .ctl_rpt_idx      (ctl_rpt_idx),
      .pk_rpt_word      (pk_rpt_word),
      .fft_rpt_word     (fft_rpt_word),
      .gpc_rpt_word     (gpc_rpt_word),
      .ctl_rpt_tap_valid(ctl_rpt_tap_valid),
      .ctl_rpt_tap_idx  (ctl_rpt_tap_idx),
      .ctl_rpt_tap_word (ctl_rpt_tap_word),
      .fe_evt_gap_a     (fe_evt_gap_a),
      .fe_evt_gap_b     (fe_evt_gap_b),
      .fe_evt_ovf       (fe_evt_ovf),
      .fe_evt_hist      (fe_evt_hist),
      .snap_evt         (snap_evt),
      .icm_irq          (icm_irq),
      .trk_irq          (trk_irq),
      .lpa_irq          (lpa_irq)
  );

endmodule
