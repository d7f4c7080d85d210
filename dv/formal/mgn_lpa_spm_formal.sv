// Side-peak monitor against a free queue head, tracking unit and configuration
module mgn_lpa_spm_formal (
    input wire         clk_core,
    input wire         core_rst_n,
    input wire         head_pop,
    input wire [409:0] head_data,
    input wire [ 95:0] trk_gen,
    input wire [767:0] cfg_spm,
    input wire [ 23:0] cfg_override,
    input wire [  7:0] lemma_margin,
    input wire [ 36:0] lemma_sum
);

  `include "mgn_defs.vh"
  `include "mgn_lpa_defs.vh"

  localparam [2:0] SPM_IDLE = 3'd0;
  localparam [2:0] SPM_READ = 3'd1;
  localparam [2:0] SPM_LOAD = 3'd2;
  localparam [2:0] SPM_SQUARE = 3'd3;
  localparam [2:0] SPM_SCALE = 3'd4;
  localparam [2:0] SPM_COMPARE = 3'd5;
  localparam [2:0] SPM_WRITE = 3'd6;
  localparam [7:0] HOLD_BOUND = 8'd20;

  wire                                     lpa_jump_valid;
  wire [                     MGN_CH_W-1:0] lpa_jump_ch;
  wire [                    MGN_GEN_W-1:0] lpa_jump_gen;
  wire                                     lpa_jump_dir;
  wire                                     event_side_peak;
  wire [MGN_CHANNELS*LPA_SPM_STATUS_W-1:0] status_spm;
  wire                                     spm_ready;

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

  // The engine pops only while the monitor is ready, because mgn_lpa holds
  // the engine with engine_hold = HOLD | ~spm_ready.
  reg formal_init_q = 1'b1;

  always @(posedge clk_core) formal_init_q <= 1'b0;

  wire [MGN_CH_W-1:0] head_ch = head_data[LPA_DUMP_CH_LSB+:MGN_CH_W];
  wire [MGN_GEN_W-1:0] head_gen = head_data[LPA_DUMP_GEN_LSB+:MGN_GEN_W];
  wire [31:0] head_cfg = cfg_spm[head_ch*32+:32];
  wire head_jump = head_data[LPA_DUMP_FLAGS_LSB+LPA_FLAG_JUMP];

  always @(*) begin
    assume (core_rst_n == !formal_init_q);
    assume (!head_pop || spm_ready);
    assume (!head_pop || head_ch < MGN_CHANNELS);
  end

  // The monitor's record: the channels that wait for their jump and the
  // generation each waits on, and the status each event should leave.
  logic [MGN_CHANNELS-1:0] waiting_q;
  logic [MGN_CHANNELS-1:0][MGN_GEN_W-1:0] wait_gen_q;
  logic [MGN_CHANNELS-1:0][7:0] events_q;
  logic [MGN_CHANNELS-1:0] dir_q;
  logic [MGN_CHANNELS-1:0] over_q;

  wire waits = waiting_q[head_ch] && head_gen == wait_gen_q[head_ch];
  wire counted = (trk_gen[head_ch*MGN_GEN_W+:MGN_GEN_W] == head_gen) && head_cfg[LPA_SPM_ON] &&
      head_data[LPA_DUMP_BOC] && !head_data[LPA_DUMP_FLAGS_LSB+LPA_FLAG_GAP] && !head_jump && !waits;
  wire take = head_pop && counted;

  // dump in hand and its window end
  logic [MGN_CH_W-1:0] hand_ch_q;
  logic [MGN_GEN_W-1:0] hand_gen_q;
  logic [7:0] hand_margin_q;
  // cycles since the monitor took its last dump
  logic [7:0] busy_q;
  logic [1:0] requests_q;
  logic judged_q;
  logic win_q;
  logic pick_vl_q;
  logic over_now_q;

  wire [36:0] sum_ve = u_spm.spm_sum_ve_q;
  wire [36:0] sum_vl = u_spm.spm_sum_vl_q;
  wire [36:0] sum_p = u_spm.spm_sum_p_q;
  // the margin product after the first steps of the shift-and-add, most
  // significant margin bit first
  function automatic [45:0] scale_part(input [7:0] margin, input [36:0] sum, input [3:0] steps);
    scale_part = {9'd0, sum};
    for (int k = 0; k < 8; k++) begin
      if (k < steps) scale_part = (scale_part << 1) + (margin[7-k] ? {9'd0, sum} : 46'd0);
    end
  endfunction

`ifdef SPM_JUDGE
  // the product as the lemma below states it, so the induction needs no multiplier
  wire [45:0] bar = scale_part(hand_margin_q, sum_p, 4'd8);
`else
  wire [45:0] bar = {37'd0, 1'b1, hand_margin_q} * {9'd0, sum_p};
`endif
  wire rule_win_ve = {1'b0, sum_ve, 8'd0} > bar;
  wire rule_win_vl = {1'b0, sum_vl, 8'd0} > bar;
  wire rule_pick_vl = rule_win_vl && (!rule_win_ve || sum_vl > sum_ve);

  // The monitor's own judgement, which SPM_JUDGE holds to the rule above
  wire win_ve = u_spm.spm_win_ve;
  wire win_vl = u_spm.spm_win_vl;
  wire pick_vl = u_spm.spm_pick_vl;
  wire judging = (u_spm.spm_state_q == SPM_COMPARE);

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      waiting_q     <= '0;
      wait_gen_q    <= '0;
      events_q      <= '0;
      dir_q         <= '0;
      over_q        <= '0;
      hand_ch_q     <= '0;
      hand_gen_q    <= '0;
      hand_margin_q <= '0;
      busy_q        <= '0;
      requests_q    <= '0;
      judged_q      <= 1'b0;
      win_q         <= 1'b0;
      pick_vl_q     <= 1'b0;
      over_now_q    <= 1'b0;
    end else begin
      if (head_pop && (head_jump || head_gen != wait_gen_q[head_ch])) begin
        waiting_q[head_ch] <= 1'b0;
      end
      if (lpa_jump_valid) begin
        waiting_q[lpa_jump_ch]  <= 1'b1;
        wait_gen_q[lpa_jump_ch] <= lpa_jump_gen;
      end

      if (busy_q != 8'hFF) busy_q <= busy_q + 8'd1;
      if (take) begin
        hand_ch_q     <= head_ch;
        hand_gen_q    <= head_gen;
        hand_margin_q <= head_cfg[LPA_SPM_MARGIN_LSB+:8];
        busy_q        <= 8'd1;
        requests_q    <= 2'd0;
      end else if (lpa_jump_valid && requests_q != 2'd3) begin
        requests_q <= requests_q + 2'd1;
      end

      judged_q <= judging;
      if (judging) begin
        win_q      <= win_ve || win_vl;
        pick_vl_q  <= pick_vl;
        over_now_q <= cfg_override[hand_ch_q];
      end
      if (judging && (win_ve || win_vl)) begin
        if (events_q[hand_ch_q] != 8'hFF) events_q[hand_ch_q] <= events_q[hand_ch_q] + 8'd1;
        dir_q[hand_ch_q]  <= pick_vl;
        over_q[hand_ch_q] <= cfg_override[hand_ch_q];
      end
    end
  end

  logic status_ok;

  always @(*) begin
    status_ok = 1'b1;
    for (int ch = 0; ch < MGN_CHANNELS; ch++) begin
      status_ok = status_ok && status_spm[ch*LPA_SPM_STATUS_W+:LPA_SPM_STATUS_W] ==
          {over_q[ch], dir_q[ch], events_q[ch]};
    end
  end

`ifdef SPM_JUDGE
  // counts_by_rule, proved in the ordering job
  always @(*) begin
    if (core_rst_n) assume (!head_pop || u_spm.spm_start == counted);
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      judged_by_rule :
      assert (!judging || (win_ve == rule_win_ve && win_vl == rule_win_vl && pick_vl == rule_pick_vl));
      // eight shift-and-add steps give (256 + M) x S for every margin and sum
      lemma_scale_is_product :
      assert (scale_part(lemma_margin, lemma_sum, 4'd8) == {37'd0, 1'b1, lemma_margin} * {9'd0, lemma_sum});
    end
  end
`else
  always @(posedge clk_core) begin
    if (core_rst_n) begin
      // ordering
      counts_by_rule : assert (!head_pop || u_spm.spm_start == counted);
      no_judgement_while_waiting : assert (!u_spm.spm_start || !waits);
      event_after_judgement : assert (!(event_side_peak || lpa_jump_valid) || judged_q);
      one_request_per_window : assert (requests_q <= 2'd1);
      event_when_side_wins : assert (!judged_q || event_side_peak == win_q);
      request_unless_override : assert (!judged_q || lpa_jump_valid == (win_q && !over_now_q));
      request_toward_winner :
      assert (!lpa_jump_valid || (lpa_jump_dir == pick_vl_q && lpa_jump_ch == hand_ch_q &&
                                  lpa_jump_gen == hand_gen_q));
      status_matches_events : assert (status_ok);
      wait_matches_record :
      assert (u_spm.spm_await_q == (waiting_q | (lpa_jump_valid ? (24'd1 << lpa_jump_ch) : 24'd0)));
      // progress
      hold_bounded : assert (spm_ready || busy_q <= HOLD_BOUND);
      request_on_time : assert (!lpa_jump_valid || busy_q == HOLD_BOUND);
    end
  end
`endif

  // Induction helpers: the sequence against the cycles since the pop, and
  // the margin product as it is built.
  wire [2:0] state = u_spm.spm_state_q;
  wire [2:0] step = u_spm.spm_step_q;
  logic await_gen_ok;

  always @(*) begin
    await_gen_ok = 1'b1;
    for (int ch = 0; ch < MGN_CHANNELS; ch++) begin
      await_gen_ok = await_gen_ok && (!waiting_q[ch] || (lpa_jump_valid && lpa_jump_ch == ch) ||
                                      u_spm.spm_await_gen_q[ch] == wait_gen_q[ch]);
    end
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      inv_read : assert (state != SPM_READ || busy_q == 8'd1);
      inv_load : assert (state != SPM_LOAD || busy_q == 8'd2);
      inv_square : assert (state != SPM_SQUARE || busy_q == 8'd3 + {5'd0, step});
      inv_scale : assert (state != SPM_SCALE || busy_q == 8'd11 + {5'd0, step});
      inv_compare : assert (state != SPM_COMPARE || busy_q == 8'd19);
      inv_write : assert (state != SPM_WRITE || busy_q == 8'd11 || busy_q == 8'd20);
      inv_state : assert (state <= SPM_WRITE);
      inv_hand : assert (state == SPM_IDLE || (u_spm.spm_ch_q == hand_ch_q && u_spm.spm_gen_q == hand_gen_q &&
                                               u_spm.spm_margin_q == hand_margin_q && hand_ch_q < MGN_CHANNELS));
`ifdef SPM_JUDGE
      inv_scaled_0 : assert (!(state == SPM_SCALE && step == 3'd0) || u_spm.spm_scaled_q == scale_part(hand_margin_q, sum_p, 4'd0));
      inv_scaled_1 : assert (!(state == SPM_SCALE && step == 3'd1) || u_spm.spm_scaled_q == scale_part(hand_margin_q, sum_p, 4'd1));
      inv_scaled_2 : assert (!(state == SPM_SCALE && step == 3'd2) || u_spm.spm_scaled_q == scale_part(hand_margin_q, sum_p, 4'd2));
      inv_scaled_3 : assert (!(state == SPM_SCALE && step == 3'd3) || u_spm.spm_scaled_q == scale_part(hand_margin_q, sum_p, 4'd3));
      inv_scaled_4 : assert (!(state == SPM_SCALE && step == 3'd4) || u_spm.spm_scaled_q == scale_part(hand_margin_q, sum_p, 4'd4));
      inv_scaled_5 : assert (!(state == SPM_SCALE && step == 3'd5) || u_spm.spm_scaled_q == scale_part(hand_margin_q, sum_p, 4'd5));
      inv_scaled_6 : assert (!(state == SPM_SCALE && step == 3'd6) || u_spm.spm_scaled_q == scale_part(hand_margin_q, sum_p, 4'd6));
      inv_scaled_7 : assert (!(state == SPM_SCALE && step == 3'd7) || u_spm.spm_scaled_q == scale_part(hand_margin_q, sum_p, 4'd7));
      inv_compared : assert (state != SPM_COMPARE || u_spm.spm_scaled_q == bar);
`endif
      inv_pulses : assert (!(lpa_jump_valid || event_side_peak) || state == SPM_WRITE);
      inv_requests : assert (state == SPM_IDLE || state == SPM_WRITE || requests_q == 2'd0);
      inv_judged : assert (judged_q == (state == SPM_WRITE && busy_q == 8'd20));
`ifndef SPM_JUDGE
      inv_await_gen : assert (await_gen_ok);
`endif
    end
  end

  // reachability
  always @(posedge clk_core) begin
    if (core_rst_n) begin
      cover_request : cover (lpa_jump_valid);
      cover_event_under_override : cover (event_side_peak && !lpa_jump_valid);
      cover_ignored_while_waiting : cover (head_pop && waits && !head_jump && !formal_init_q);
    end
  end

endmodule
