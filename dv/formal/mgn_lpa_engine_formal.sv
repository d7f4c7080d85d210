// Loop-assist engine against a free queue head, configuration and state RAM
module mgn_lpa_engine_formal (
    input wire         clk_core,
    input wire         core_rst_n,
    input wire         head_valid,
    input wire [409:0] head_data,
    input wire [ 95:0] trk_gen,
    input wire         bump_valid,
    input wire [  4:0] bump_ch,
    input wire         taken_valid,
    input wire [  4:0] taken_ch,
    input wire         cfg_hold,
    input wire [ 23:0] cfg_override,
    input wire [767:0] cfg_carr_k,
    input wire [767:0] cfg_carr_f,
    input wire [767:0] cfg_code_k,
    input wire [ 14:0] cfg_pl_on,
    input wire [ 14:0] cfg_pl_off,
    input wire [  2:0] cfg_pl_shift,
    input wire [  3:0] cfg_cn_log2w,
    input wire [ 15:0] cfg_cn_on,
    input wire [ 15:0] cfg_cn_off,
    input wire [  7:0] cfg_bs_min
);

  `include "mgn_defs.vh"
  `include "mgn_lpa_defs.vh"

  wire                 head_pop;
  wire                 lpa_nco_valid;
  wire [MGN_CH_W-1:0]  lpa_nco_ch;
  wire [MGN_GEN_W-1:0] lpa_nco_gen;

  mgn_lpa_engine u_engine (
      .clk              (clk_core),
      .rst_n            (core_rst_n),
      .head_valid       (head_valid),
      .head_data        (head_data),
      .head_pop         (head_pop),
      .trk_gen          (trk_gen),
      .bump_valid       (bump_valid),
      .bump_ch          (bump_ch),
      .taken_valid      (taken_valid),
      .taken_ch         (taken_ch),
      .cfg_hold         (cfg_hold),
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
      .lpa_nco_carr_freq(),
      .lpa_nco_code_freq(),
      .lpa_bitsync_valid(),
      .lpa_bitsync_ch   (),
      .lpa_bitsync_ms   (),
      .event_pop        (),
      .event_stale      (),
      .event_gap        (),
      .event_aligned    (),
      .event_lock       (),
      .event_loss       (),
      .event_cn_loss    (),
      .event_ch         (),
      .status_seen      (),
      .status_gen       (),
      .status_plock     (),
      .status_clock     (),
      .status_bitsync   (),
      .status_bs_ms     (),
      .status_cn0       (),
      .status_lock_avg  ()
  );

  // reset in the first cycle only
  reg formal_init_q = 1'b1;

  always @(posedge clk_core) formal_init_q <= 1'b0;

  always @(*) begin
    assume (core_rst_n == !formal_init_q);
    assume (head_data[LPA_DUMP_CH_LSB+:MGN_CH_W] < MGN_CHANNELS);
  end

  // the dump taken last: its channel, generation, whether it was stale,
  // and the NCO updates since
  wire [MGN_CH_W-1:0] head_ch = head_data[LPA_DUMP_CH_LSB+:MGN_CH_W];
  wire [MGN_GEN_W-1:0] head_gen = head_data[LPA_DUMP_GEN_LSB+:MGN_GEN_W];
  wire head_stale = trk_gen[head_ch*MGN_GEN_W+:MGN_GEN_W] != head_gen;
  reg [MGN_CH_W-1:0] taken_ch_q;
  reg [MGN_GEN_W-1:0] taken_gen_q;
  reg taken_stale_q;
  reg [1:0] updates_q;
  reg [MGN_CHANNELS-1:0] override_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      taken_ch_q    <= {MGN_CH_W{1'b0}};
      taken_gen_q   <= {MGN_GEN_W{1'b0}};
      taken_stale_q <= 1'b1;
      updates_q     <= 2'd0;
      override_q    <= {MGN_CHANNELS{1'b0}};
    end else begin
      override_q <= cfg_override;
      if (head_pop) begin
        taken_ch_q    <= head_ch;
        taken_gen_q   <= head_gen;
        taken_stale_q <= head_stale;
        updates_q     <= 2'd0;
      end else if (lpa_nco_valid && updates_q != 2'd3) begin
        updates_q <= updates_q + 2'd1;
      end
    end
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      pop_when_idle : assert (!head_pop || (head_valid && !cfg_hold &&
                                            u_engine.eng_state_q == LPA_SEQ_IDLE));
      one_update_per_dump : assert (updates_q <= 2'd1);
      update_of_taken_dump :
      assert (!lpa_nco_valid || (lpa_nco_ch == taken_ch_q && lpa_nco_gen == taken_gen_q &&
                                 !taken_stale_q));
      no_update_under_override : assert (!lpa_nco_valid || !override_q[lpa_nco_ch]);
    end
  end

  // Induction helpers: the sequence state against the dump taken last.
  wire [4:0] state = u_engine.eng_state_q;
  wire before_update = state != LPA_SEQ_IDLE && (state < LPA_SEQ_FILT ||
      (state == LPA_SEQ_FILT && u_engine.eng_step_q <= 3'd6));
  wire after_update = state == LPA_SEQ_LOCK || state == LPA_SEQ_LOCK_WAIT ||
      state == LPA_SEQ_BITSYNC || state == LPA_SEQ_WRITE;

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      inv_step :
      assert ((state != LPA_SEQ_FILT || u_engine.eng_step_q <= 3'd6) &&
              (state != LPA_SEQ_D_WAIT || u_engine.eng_step_q == 3'd0));
      inv_known_state : assert (state == LPA_SEQ_IDLE || before_update || after_update);
      inv_in_hand :
      assert (state == LPA_SEQ_IDLE || (u_engine.eng_ch_q == taken_ch_q &&
                                        u_engine.eng_gen_q == taken_gen_q && !taken_stale_q));
      inv_none_before : assert (!before_update || (updates_q == 2'd0 && !lpa_nco_valid));
      inv_pulse_after :
      assert (!lpa_nco_valid || (state == LPA_SEQ_LOCK && updates_q == 2'd0));
      inv_count : assert (updates_q <= 2'd1);
      inv_channel : assert (taken_ch_q < MGN_CHANNELS);
      inv_nco_fields :
      assert (!lpa_nco_valid || (lpa_nco_ch == u_engine.eng_ch_q &&
                                 lpa_nco_gen == u_engine.eng_gen_q));
    end
  end

  // reachability
  always @(posedge clk_core) begin
    if (core_rst_n) begin
      cover_update : cover (lpa_nco_valid);
      cover_stale_dropped : cover (head_pop && head_stale);
    end
  end

endmodule
