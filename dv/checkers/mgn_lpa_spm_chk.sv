// Side-peak monitor: jump requests, window sums and the one-dump-at-a-time rule

module mgn_lpa_spm_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        head_pop,
    input logic        head_counts,
    input logic [ 4:0] head_ch,
    input logic [ 3:0] head_gen,
    input logic        head_stale,
    input logic [95:0] trk_gen,
    input logic [23:0] cfg_override,
    input logic [ 2:0] state,
    input logic [ 2:0] step,
    input logic [ 4:0] ch,
    input logic [ 3:0] gen,
    input logic        win,
    input logic [36:0] sum_ve,
    input logic [36:0] sum_vl,
    input logic [36:0] sum_p,
    input logic [36:0] power,
    input logic        lpa_jump_valid,
    input logic [ 4:0] lpa_jump_ch,
    input logic [ 3:0] lpa_jump_gen,
    input logic        lpa_jump_dir,
    input logic        event_side_peak,
    input logic        head_jump,
    input logic [23:0] await_q,
    input logic [239:0] status_spm
);

  localparam logic [2:0] Idle = 3'd0;
  localparam logic [2:0] Square = 3'd3;
  localparam logic [2:0] Compare = 3'd5;
  localparam logic [36:0] SumMax = 37'd136902082560;
  localparam int unsigned RequestCycles = 25;
  localparam logic [7:0] HoldCycles = 8'd20;

  // generation moves of each channel since its counted dump left the queue
  logic [23:0] gen_moved_q;
  logic [95:0] trk_gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_moved_q <= '0;
      trk_gen_q   <= '0;
    end else begin
      trk_gen_q <= trk_gen;
      for (int c = 0; c < 24; c++) begin
        if (trk_gen[c*4+:4] != trk_gen_q[c*4+:4]) gen_moved_q[c] <= 1'b1;
      end
      if (head_pop && head_counts) gen_moved_q[head_ch] <= 1'b0;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // counted dumps
  counted_dump_is_current :
  assert property (head_pop && head_counts |-> !head_stale)
  else $error("mgn_lpa_spm: stale dump of channel %0d counted", head_ch);

  counted_dump_finds_idle :
  assert property (head_pop && head_counts |-> state == Idle)
  else $error("mgn_lpa_spm: dump of channel %0d counted while busy", head_ch);

  dump_done_in_time :
  assert property (head_pop && head_counts |=> ##[0:RequestCycles] state == Idle)
  else $error("mgn_lpa_spm: window update longer than %0d cycles", RequestCycles);

  // window sums never wrap and stay within their bound
  sums_never_wrap :
  assert property (state == Square && step >= 3'd2 |->
                   (({1'b0, step < 3'd4 ? sum_ve : step < 3'd6 ? sum_vl : sum_p} + {1'b0, power})
                    >> 37) == 0)
  else $error("mgn_lpa_spm: window sum of channel %0d would wrap", ch);

  sums_bounded :
  assert property (sum_ve <= SumMax && sum_vl <= SumMax && sum_p <= SumMax)
  else $error("mgn_lpa_spm: window sum above 255 x 2^29");

  power_bounded :
  assert property (power <= 37'd1 << 28)
  else $error("mgn_lpa_spm: square above 2^28");

  // jump requests
  jump_only_after_win :
  assert property (lpa_jump_valid |-> $past(state == Compare && win) && $past(ch) == lpa_jump_ch)
  else $error("mgn_lpa_spm: jump request for channel %0d without a winning window end", lpa_jump_ch);

  jump_never_under_override :
  assert property (lpa_jump_valid |-> !(($past(cfg_override) >> lpa_jump_ch) & 24'd1))
  else $error("mgn_lpa_spm: jump request for channel %0d under override", lpa_jump_ch);

  jump_window_generation :
  assert property (lpa_jump_valid |-> lpa_jump_gen == $past(gen))
  else $error("mgn_lpa_spm: jump request with generation %0d for a window of %0d", lpa_jump_gen,
              $past(gen));

  jump_current_generation :
  assert property (lpa_jump_valid && !gen_moved_q[lpa_jump_ch]
                   |-> lpa_jump_gen == trk_gen[lpa_jump_ch*4+:4])
  else $error("mgn_lpa_spm: jump request for channel %0d with generation %0d, current %0d",
              lpa_jump_ch, lpa_jump_gen, trk_gen[lpa_jump_ch*4+:4]);

  jump_raises_event :
  assert property (lpa_jump_valid |-> event_side_peak)
  else $error("mgn_lpa_spm: jump request without a side-peak event");

  event_only_after_win :
  assert property (event_side_peak |-> $past(state == Compare && win))
  else $error("mgn_lpa_spm: side-peak event without a winning window end");

  pulses :
  assert property (lpa_jump_valid |=> !lpa_jump_valid)
  else $error("mgn_lpa_spm: jump request longer than one cycle");

  // cycles and requests since the last counted dump
  logic [7:0] since_pop_q;
  logic [1:0] requests_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_pop_q <= '0;
      requests_q  <= '0;
    end else if (head_pop && head_counts) begin
      since_pop_q <= 8'd1;
      requests_q  <= 2'd0;
    end else begin
      if (since_pop_q != 8'hFF) since_pop_q <= since_pop_q + 8'd1;
      if (lpa_jump_valid && requests_q != 2'd3) requests_q <= requests_q + 2'd1;
    end
  end

  // The engine waits while the monitor is busy, so the hold must end in time.
  hold_bounded :
  assert property (state != Idle |-> since_pop_q <= HoldCycles)
  else $error("mgn_lpa_spm: busy %0d cycles after its dump, above %0d", $sampled(since_pop_q), HoldCycles);

  request_on_time :
  assert property (lpa_jump_valid |-> since_pop_q == HoldCycles)
  else $error("mgn_lpa_spm: jump request %0d cycles after its dump", $sampled(since_pop_q));

  one_request_per_window :
  assert property (requests_q <= 2'd1)
  else $error("mgn_lpa_spm: two jump requests for one window end");

  // Channels waiting for their jump, kept here from the requests and the
  // dumps that leave the queue.
  logic [23:0] waiting_q;
  logic [23:0][3:0] wait_gen_q;
  logic [23:0][7:0] events_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q  <= '0;
      wait_gen_q <= '0;
      events_q   <= '0;
    end else begin
      if (head_pop && (head_jump || head_gen != wait_gen_q[head_ch])) waiting_q[head_ch] <= 1'b0;
      if (lpa_jump_valid) begin
        waiting_q[lpa_jump_ch]  <= 1'b1;
        wait_gen_q[lpa_jump_ch] <= lpa_jump_gen;
      end
      if (event_side_peak && events_q[ch] != 8'hFF) events_q[ch] <= events_q[ch] + 8'd1;
    end
  end

  no_judgement_while_waiting :
  assert property (head_pop && head_counts |-> !(waiting_q[head_ch] && !head_jump &&
                                                 head_gen == wait_gen_q[head_ch]))
  else $error("mgn_lpa_spm: dump of channel %0d counted while it waits for its jump", $sampled(head_ch));

  wait_matches_requests :
  assert property (await_q == (waiting_q | (lpa_jump_valid ? (24'd1 << lpa_jump_ch) : 24'd0)))
  else $error("mgn_lpa_spm: waiting channels %06h, expected %06h", $sampled(await_q), $sampled(waiting_q));

  // SPM_STATUS against the events and requests
  status_counts_events :
  assert property (status_spm[ch*10+:8] == ((event_side_peak && events_q[ch] != 8'hFF) ?
                                             events_q[ch] + 8'd1 : events_q[ch]))
  else $error("mgn_lpa_spm: SPM_STATUS of channel %0d counts %0d events", $sampled(ch),
              $sampled(status_spm[ch*10+:8]));

  status_direction_of_request :
  assert property (lpa_jump_valid |-> status_spm[lpa_jump_ch*10+8] == lpa_jump_dir &&
                                      !status_spm[lpa_jump_ch*10+9])
  else $error("mgn_lpa_spm: SPM_STATUS of channel %0d differs from its request", $sampled(lpa_jump_ch));

  cover_jump :
  cover property (lpa_jump_valid);

  cover_event_under_override :
  cover property (event_side_peak && !lpa_jump_valid);

endmodule

bind mgn_lpa_spm mgn_lpa_spm_chk u_mgn_lpa_spm_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .head_pop       (head_pop),
    .head_counts    (head_counts),
    .head_ch        (head_ch),
    .head_gen       (head_gen),
    .head_stale     (head_stale),
    .trk_gen        (trk_gen),
    .cfg_override   (cfg_override),
    .state          (spm_state_q),
    .step           (spm_step_q),
    .ch             (spm_ch_q),
    .gen            (spm_gen_q),
    .win            (spm_win),
    .sum_ve         (spm_sum_ve_q),
    .sum_vl         (spm_sum_vl_q),
    .sum_p          (spm_sum_p_q),
    .power          (spm_power),
    .lpa_jump_valid (lpa_jump_valid),
    .lpa_jump_ch    (lpa_jump_ch),
    .lpa_jump_gen   (lpa_jump_gen),
    .lpa_jump_dir   (lpa_jump_dir),
    .event_side_peak(event_side_peak),
    .head_jump      (head_data[LPA_DUMP_FLAGS_LSB+LPA_FLAG_JUMP]),
    .await_q        (spm_await_q),
    .status_spm     (status_spm)
);
