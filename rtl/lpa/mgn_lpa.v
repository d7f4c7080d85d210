// Loop assist for all tracking channels. Dumps from mgn_trk queue up and one
// engine handles them in turn: discriminators, loop filters and NCO writes,
// lock detectors and bit sync. Beside it sit the side-peak monitor of the BOC
// channels, the measurement-epoch time base, the hand-off unit that starts a
// channel from a report peak, and the register window.
module mgn_lpa (
    input  wire          clk_core,
    input  wire          core_rst_n,
    input  wire          ctl_rb_req,
    input  wire          ctl_rb_write,
    input  wire [  11:0] ctl_rb_addr,
    input  wire [  31:0] ctl_rb_wdata,
    output wire          lpa_rb_ack,
    output wire [  31:0] lpa_rb_rdata,
    output wire          lpa_rb_err,
    output wire          lpa_irq,
    input  wire [  47:0] fe_tick,
    input  wire          fe_evt_gap_a,
    input  wire          fe_evt_gap_b,
    input  wire          ctl_job_start,
    input  wire [1023:0] ctl_job_desc,
    input  wire [  31:0] ctl_job_seq,
    input  wire          ctl_rpt_tap_valid,
    input  wire [   4:0] ctl_rpt_tap_idx,
    input  wire [  63:0] ctl_rpt_tap_word,
    input  wire          trk_dump_valid,
    input  wire [   4:0] trk_dump_ch,
    input  wire [   3:0] trk_dump_gen,
    input  wire [  47:0] trk_dump_tick,
    input  wire [   4:0] trk_dump_ms,
    input  wire [   4:0] trk_dump_flags,
    input  wire          trk_dump_boc,
    input  wire [   4:0] trk_dump_epoch,
    input  wire [  31:0] trk_dump_e_i,
    input  wire [  31:0] trk_dump_e_q,
    input  wire [  31:0] trk_dump_p_i,
    input  wire [  31:0] trk_dump_p_q,
    input  wire [  31:0] trk_dump_l_i,
    input  wire [  31:0] trk_dump_l_q,
    input  wire [  31:0] trk_dump_ve_i,
    input  wire [  31:0] trk_dump_ve_q,
    input  wire [  31:0] trk_dump_vl_i,
    input  wire [  31:0] trk_dump_vl_q,
    input  wire [  31:0] trk_dump_carr_freq,
    input  wire [  31:0] trk_dump_code_freq,
    output wire          lpa_nco_valid,
    output wire [   4:0] lpa_nco_ch,
    output wire [   3:0] lpa_nco_gen,
    output wire [  31:0] lpa_nco_carr_freq,
    output wire [  31:0] lpa_nco_code_freq,
    input  wire [  95:0] trk_gen,
    output wire          lpa_gen_bump,
    output wire [   4:0] lpa_gen_bump_ch,
    output wire          lpa_bitsync_valid,
    output wire [   4:0] lpa_bitsync_ch,
    output wire [   4:0] lpa_bitsync_ms,
    output wire          lpa_ho_valid,
    output wire [   4:0] lpa_ho_ch,
    output wire [  47:0] lpa_ho_tick,
    output wire [  19:0] lpa_ho_chip,
    output wire [  31:0] lpa_ho_code_phase,
    output wire [  31:0] lpa_ho_code_freq,
    output wire [  31:0] lpa_ho_carr_freq,
    output wire [  31:0] lpa_ho_carr_phase,
    input  wire          trk_ho_ack,
    input  wire [   2:0] trk_ho_err,
    output wire          lpa_jump_valid,
    output wire [   4:0] lpa_jump_ch,
    output wire [   3:0] lpa_jump_gen,
    output wire          lpa_jump_dir,
    output wire [  47:0] lpa_epoch_tick,
    output wire          lpa_epoch_arm,
    input  wire          trk_epoch_done
);

  `include "mgn_defs.vh"
  `include "mgn_lpa_defs.vh"

  wire [                   LPA_DUMP_W-1:0] queue_in;
  wire                                     head_valid;
  wire [                   LPA_DUMP_W-1:0] head_data;
  wire                                     head_pop;
  wire                                     queue_drop;
  wire [                   LPA_QUEUE_AW:0] queue_level;
  wire [                   LPA_QUEUE_AW:0] queue_high;

  wire                                     cfg_hold;
  wire                                     spm_ready;
  wire                                     engine_hold;
  wire [                 MGN_CHANNELS-1:0] cfg_override;
  wire [              MGN_CHANNELS*32-1:0] cfg_carr_k;
  wire [              MGN_CHANNELS*32-1:0] cfg_carr_f;
  wire [              MGN_CHANNELS*32-1:0] cfg_code_k;
  wire [              MGN_CHANNELS*32-1:0] cfg_spm;
  wire [                   LPA_LOCK_W-1:0] cfg_pl_on;
  wire [                   LPA_LOCK_W-1:0] cfg_pl_off;
  wire [                              2:0] cfg_pl_shift;
  wire [                              3:0] cfg_cn_log2w;
  wire [                     LPA_CN_W-1:0] cfg_cn_on;
  wire [                     LPA_CN_W-1:0] cfg_cn_off;
  wire [                     LPA_BS_W-1:0] cfg_bs_min;
  wire                                     cfg_epoch_en;
  wire                                     epoch_arm;
  wire [                   MGN_TICK_W-1:0] cfg_epoch_start;
  wire [                             31:0] cfg_epoch_period;
  wire                                     broken_clear;
  wire                                     ho_go;
  wire [                     MGN_CH_W-1:0] cfg_ho_ch;
  wire [                   LPA_PEAK_W-1:0] cfg_ho_peak;
  wire [                             31:0] cfg_ho_seq;
  wire [                 LPA_MARGIN_W-1:0] cfg_ho_margin;
  wire [                             31:0] cfg_ho_ratio;

  wire                                     event_pop;
  wire                                     event_stale;
  wire                                     event_gap;
  wire                                     event_aligned;
  wire                                     event_side_peak;
  wire                                     event_bitsync;
  wire [                     MGN_CH_W-1:0] event_bitsync_ch;
  wire                                     event_lock;
  wire                                     event_loss;
  wire                                     event_cn_loss;
  wire [                     MGN_CH_W-1:0] event_ch;
  wire                                     event_epoch;
  wire                                     event_broken;
  wire                                     event_ho_done;
  wire                                     event_ho_err;
  wire                                     ho_taken;
  wire [                     MGN_CH_W-1:0] ho_taken_ch;

  wire [                   MGN_TICK_W-1:0] epoch_last;
  wire [                             31:0] epoch_count;
  wire                                     epoch_broken;
  wire                                     ho_busy;
  wire [              LPA_HO_RESULT_W-1:0] ho_result;
  wire [             LPA_KEPT_REPORTS-1:0] kept_complete;
  wire [             LPA_KEPT_REPORTS-1:0] kept_job;
  wire [          LPA_KEPT_REPORTS*32-1:0] kept_seq;
  wire [                 MGN_CHANNELS-1:0] status_seen;
  wire [       MGN_CHANNELS*MGN_GEN_W-1:0] status_gen;
  wire [                 MGN_CHANNELS-1:0] status_plock;
  wire [                 MGN_CHANNELS-1:0] status_clock;
  wire [                 MGN_CHANNELS-1:0] status_bitsync;
  wire [     MGN_CHANNELS*LPA_EPOCH_W-1:0] status_bs_ms;
  wire [        MGN_CHANNELS*LPA_CN_W-1:0] status_cn0;
  wire [      MGN_CHANNELS*LPA_LOCK_W-1:0] status_lock_avg;
  wire [MGN_CHANNELS*LPA_SPM_STATUS_W-1:0] status_spm;

  // dump record
  assign queue_in = {
    1'b0,
    trk_dump_vl_q,
    trk_dump_vl_i,
    trk_dump_ve_q,
    trk_dump_ve_i,
    trk_dump_boc,
    trk_dump_epoch,
    trk_dump_code_freq,
    trk_dump_carr_freq,
    trk_dump_l_q,
    trk_dump_l_i,
    trk_dump_p_q,
    trk_dump_p_i,
    trk_dump_e_q,
    trk_dump_e_i,
    trk_dump_flags,
    trk_dump_ms,
    trk_dump_gen,
    trk_dump_ch
  };

  mgn_lpa_queue u_queue (
      .clk       (clk_core),
      .rst_n     (core_rst_n),
      .in_valid  (trk_dump_valid),
      .in_data   (queue_in),
      .head_valid(head_valid),
      .head_data (head_data),
      .head_pop  (head_pop),
      .drop      (queue_drop),
      .level     (queue_level),
      .high_water(queue_high)
  );

  mgn_lpa_engine u_engine (
      .clk              (clk_core),
      .rst_n            (core_rst_n),
      .head_valid       (head_valid),
      .head_data        (head_data),
      .head_pop         (head_pop),
      .trk_gen          (trk_gen),
      .bump_valid       (lpa_gen_bump),
      .bump_ch          (lpa_gen_bump_ch),
      .taken_valid      (ho_taken),
      .taken_ch         (ho_taken_ch),
      .cfg_hold         (engine_hold),
      .cfg_override     (cfg_override),
      .cfg_carr_k       (cfg_carr_k),
      .cfg_carr_f       (cfg_carr_f),
      .cfg_code_k       (cfg_code_k),
      .cfg_pl_on        (cfg_pl_on),
      .cfg_pl_off       (cfg_pl_off),
      .cfg_pl_shift     (cfg_pl_shift),
      .cfg_cn_log2w     (cfg_cn_log2w),
      .cfg_cn_on        (cfg_cn_on),
      .cfg_cn_off       (cfg_cn_off),
      .cfg_bs_min       (cfg_bs_min),
      .lpa_nco_valid    (lpa_nco_valid),
      .lpa_nco_ch       (lpa_nco_ch),
      .lpa_nco_gen      (lpa_nco_gen),
      .lpa_nco_carr_freq(lpa_nco_carr_freq),
      .lpa_nco_code_freq(lpa_nco_code_freq),
      .lpa_bitsync_valid(lpa_bitsync_valid),
      .lpa_bitsync_ch   (lpa_bitsync_ch),
      .lpa_bitsync_ms   (lpa_bitsync_ms),
      .event_pop        (event_pop),
      .event_stale      (event_stale),
      .event_gap        (event_gap),
      .event_aligned    (event_aligned),
      .event_lock       (event_lock),
      .event_loss       (event_loss),
      .event_cn_loss    (event_cn_loss),
      .event_ch         (event_ch),
      .status_seen      (status_seen),
      .status_gen       (status_gen),
      .status_plock     (status_plock),
      .status_clock     (status_clock),
      .status_bitsync   (status_bitsync),
      .status_bs_ms     (status_bs_ms),
      .status_cn0       (status_cn0),
      .status_lock_avg  (status_lock_avg)
  );

  mgn_lpa_spm u_spm (
      .clk            (clk_core),
      .rst_n          (core_rst_n),
      .head_pop       (head_pop),
      .head_data      (head_data),
      .trk_gen        (trk_gen),
      .cfg_spm        (cfg_spm),
      .cfg_override   (cfg_override),
      .lpa_jump_valid (lpa_jump_valid),
      .lpa_jump_ch    (lpa_jump_ch),
      .lpa_jump_gen   (lpa_jump_gen),
      .lpa_jump_dir   (lpa_jump_dir),
      .event_side_peak(event_side_peak),
      .status_spm     (status_spm),
      .spm_ready      (spm_ready)
  );

  // The engine needs about 90 cycles a dump and the monitor about 20, but
  // the engine still waits for a free monitor, so no counted dump is missed.
  assign engine_hold = cfg_hold | ~spm_ready;

  // searched decisions and symbol channels both raise the bit-sync event
  assign event_bitsync = lpa_bitsync_valid | event_aligned;
  assign event_bitsync_ch = lpa_bitsync_valid ? lpa_bitsync_ch : event_ch;

  mgn_lpa_time u_time (
      .clk           (clk_core),
      .rst_n         (core_rst_n),
      .enable        (cfg_epoch_en),
      .arm           (epoch_arm),
      .start_tick    (cfg_epoch_start),
      .period        (cfg_epoch_period),
      .gap_a         (fe_evt_gap_a),
      .gap_b         (fe_evt_gap_b),
      .broken_clear  (broken_clear),
      .trk_epoch_done(trk_epoch_done),
      .lpa_epoch_tick(lpa_epoch_tick),
      .lpa_epoch_arm (lpa_epoch_arm),
      .epoch_last    (epoch_last),
      .epoch_count   (epoch_count),
      .broken        (epoch_broken),
      .epoch_event   (event_epoch),
      .broken_event  (event_broken)
  );

  mgn_lpa_handoff u_handoff (
      .clk              (clk_core),
      .rst_n            (core_rst_n),
      .fe_tick          (fe_tick),
      .ctl_job_start    (ctl_job_start),
      .ctl_job_desc     (ctl_job_desc),
      .ctl_job_seq      (ctl_job_seq),
      .ctl_rpt_tap_valid(ctl_rpt_tap_valid),
      .ctl_rpt_tap_idx  (ctl_rpt_tap_idx),
      .ctl_rpt_tap_word (ctl_rpt_tap_word),
      .cmd_go           (ho_go),
      .cmd_ch           (cfg_ho_ch),
      .cmd_peak         (cfg_ho_peak),
      .cmd_seq          (cfg_ho_seq),
      .cfg_margin       (cfg_ho_margin),
      .cfg_ratio        (cfg_ho_ratio),
      .lpa_ho_valid     (lpa_ho_valid),
      .lpa_ho_ch        (lpa_ho_ch),
      .lpa_ho_tick      (lpa_ho_tick),
      .lpa_ho_chip      (lpa_ho_chip),
      .lpa_ho_code_phase(lpa_ho_code_phase),
      .lpa_ho_code_freq (lpa_ho_code_freq),
      .lpa_ho_carr_freq (lpa_ho_carr_freq),
      .lpa_ho_carr_phase(lpa_ho_carr_phase),
      .trk_ho_ack       (trk_ho_ack),
      .trk_ho_err       (trk_ho_err),
      .busy             (ho_busy),
      .result           (ho_result),
      .event_done       (event_ho_done),
      .event_err        (event_ho_err),
      .taken            (ho_taken),
      .taken_ch         (ho_taken_ch),
      .kept_complete    (kept_complete),
      .kept_job         (kept_job),
      .kept_seq         (kept_seq)
  );

  mgn_lpa_regs u_regs (
      .clk             (clk_core),
      .rst_n           (core_rst_n),
      .ctl_rb_req      (ctl_rb_req),
      .ctl_rb_write    (ctl_rb_write),
      .ctl_rb_addr     (ctl_rb_addr),
      .ctl_rb_wdata    (ctl_rb_wdata),
      .lpa_rb_ack      (lpa_rb_ack),
      .lpa_rb_rdata    (lpa_rb_rdata),
      .lpa_rb_err      (lpa_rb_err),
      .lpa_irq         (lpa_irq),
      .cfg_hold        (cfg_hold),
      .cfg_override    (cfg_override),
      .cfg_carr_k      (cfg_carr_k),
      .cfg_carr_f      (cfg_carr_f),
      .cfg_code_k      (cfg_code_k),
      .cfg_spm         (cfg_spm),
      .cfg_pl_on       (cfg_pl_on),
      .cfg_pl_off      (cfg_pl_off),
      .cfg_pl_shift    (cfg_pl_shift),
      .cfg_cn_log2w    (cfg_cn_log2w),
      .cfg_cn_on       (cfg_cn_on),
      .cfg_cn_off      (cfg_cn_off),
      .cfg_bs_min      (cfg_bs_min),
      .cfg_epoch_en    (cfg_epoch_en),
      .epoch_arm       (epoch_arm),
      .cfg_epoch_start (cfg_epoch_start),
      .cfg_epoch_period(cfg_epoch_period),
      .broken_clear    (broken_clear),
      .ho_go           (ho_go),
      .cfg_ho_ch       (cfg_ho_ch),
      .cfg_ho_peak     (cfg_ho_peak),
      .cfg_ho_seq      (cfg_ho_seq),
      .cfg_ho_margin   (cfg_ho_margin),
      .cfg_ho_ratio    (cfg_ho_ratio),
      .lpa_gen_bump    (lpa_gen_bump),
      .lpa_gen_bump_ch (lpa_gen_bump_ch),
      .event_pop       (event_pop),
      .event_stale     (event_stale),
      .event_gap       (event_gap),
      .event_lock      (event_lock),
      .event_loss      (event_loss),
      .event_cn_loss   (event_cn_loss),
      .event_ch        (event_ch),
      .event_bitsync   (event_bitsync),
      .event_bitsync_ch(event_bitsync_ch),
      .event_side_peak (event_side_peak),
      .event_drop      (queue_drop),
      .event_epoch     (event_epoch),
      .event_broken    (event_broken),
      .event_ho_done   (event_ho_done),
      .event_ho_err    (event_ho_err),
      .queue_level     (queue_level),
      .queue_high      (queue_high),
      .epoch_next      (lpa_epoch_tick),
      .epoch_last      (epoch_last),
      .epoch_count     (epoch_count),
      .epoch_armed     (lpa_epoch_arm),
      .epoch_broken    (epoch_broken),
      .ho_busy         (ho_busy),
      .ho_result       (ho_result),
      .ho_tick         (lpa_ho_tick),
      .ho_chip         (lpa_ho_chip),
      .ho_code_phase   (lpa_ho_code_phase),
      .ho_code_freq    (lpa_ho_code_freq),
      .ho_carr_freq    (lpa_ho_carr_freq),
      .kept_complete   (kept_complete),
      .kept_job        (kept_job),
      .kept_seq        (kept_seq),
      .status_seen     (status_seen),
      .status_gen      (status_gen),
      .status_plock    (status_plock),
      .status_clock    (status_clock),
      .status_bitsync  (status_bitsync),
      .status_bs_ms    (status_bs_ms),
      .status_cn0      (status_cn0),
      .status_lock_avg (status_lock_avg),
      .status_spm      (status_spm)
  );

endmodule
