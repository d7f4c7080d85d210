// Snapshot replay against capture, on the full unit with free RAM data
module mgn_snap_formal (
    input wire        clk_core,
    input wire        core_rst_n,
    input wire        ctl_rb_req,
    input wire        ctl_rb_write,
    input wire [11:0] ctl_rb_addr,
    input wire [31:0] ctl_rb_wdata,
    input wire        ctl_job_abort,
    input wire        fe_a_out_valid,
    input wire [ 7:0] fe_a_out_i,
    input wire [ 7:0] fe_a_out_q,
    input wire [47:0] fe_a_out_tick,
    input wire        fe_a_out_gap,
    input wire [ 1:0] fe_a_rate,
    input wire        fe_b_out_valid,
    input wire [ 7:0] fe_b_out_i,
    input wire [ 7:0] fe_b_out_q,
    input wire [47:0] fe_b_out_tick,
    input wire        fe_b_out_gap,
    input wire [ 1:0] fe_b_rate,
    input wire        wipe_rd_req,
    input wire [47:0] wipe_rd_tick,
    input wire [23:0] wipe_rd_len,
    input wire        wipe_rd_cancel,
    input wire        wipe_rd_ready,
    input wire        icm_rd_req,
    input wire [47:0] icm_rd_tick,
    input wire [23:0] icm_rd_len,
    input wire        icm_rd_cancel,
    input wire        icm_rd_ready,
    input wire [14:0] watch_word,
    input wire [47:0] tick_base
);

  `include "mgn_defs.vh"

  localparam integer TICK_W = 48;
  localparam integer ADDR_W = 15;
  localparam integer NUM_W = 18;
  localparam [TICK_W-1:0] TICK_CEILING = 48'h7FFF_FFFF_FFFF;
  localparam [TICK_W-1:0] LAP_SPAN = 48'd262143;
  localparam [TICK_W-1:0] LAST_BEFORE_LAP = 48'd262135;

  mgn_snap u_snap (
      .clk_core      (clk_core),
      .core_rst_n    (core_rst_n),
      .ctl_rb_req    (ctl_rb_req),
      .ctl_rb_write  (ctl_rb_write),
      .ctl_rb_addr   (ctl_rb_addr),
      .ctl_rb_wdata  (ctl_rb_wdata),
      .snap_rb_ack   (),
      .snap_rb_rdata (),
      .snap_rb_err   (),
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
      .snap_rd0_valid(),
      .snap_rd0_i    (),
      .snap_rd0_q    (),
      .snap_rd0_last (),
      .snap_rd0_err  (),
      .icm_rd_req    (icm_rd_req),
      .icm_rd_tick   (icm_rd_tick),
      .icm_rd_len    (icm_rd_len),
      .icm_rd_cancel (icm_rd_cancel),
      .icm_rd_ready  (icm_rd_ready),
      .snap_rd1_valid(),
      .snap_rd1_i    (),
      .snap_rd1_q    (),
      .snap_rd1_last (),
      .snap_rd1_err  (),
      .snap_evt      (),
      .snap_idle     ()
  );

  // reset in the first cycle only
  reg formal_init_q = 1'b1;

  always @(posedge clk_core) formal_init_q <= 1'b0;

  always @(*) begin
    assume (core_rst_n == !formal_init_q);
  end

  // Stream ticks lie in a window of 2^47 ticks from a free base, any tick but
  // fixed for the whole trace, so they may cross the wrap at 2^48. The RTL
  // compares ticks in tick order and adds them modulo 2^48, so it behaves
  // alike wherever the window lies; the helpers below measure every tick from
  // the base (rel), where no tick sum of capture wraps.
  reg [TICK_W-1:0] tick_base_q;

  always @(posedge clk_core) tick_base_q <= tick_base;

  always @(*) begin
    if (!formal_init_q) assume (tick_base == tick_base_q);
  end

  function automatic [TICK_W-1:0] rel(input [TICK_W-1:0] tick);
    rel = tick - tick_base;
  endfunction

  always @(*) begin
    assume (rel(fe_a_out_tick) <= TICK_CEILING);
    assume (rel(fe_b_out_tick) <= TICK_CEILING);
  end

  // One rate per run: the tick step is then a constant of the proof, which
  // keeps the induction small. A rate change restarts the session anyway.
`ifdef SNAP_RATE
  always @(*) begin
    assume (fe_a_rate == `SNAP_RATE);
    assume (fe_b_rate == `SNAP_RATE);
  end
`endif

  // probes
  wire              cap_restart = u_snap.u_capture.cap_restart;
  wire              cap_wr_en = u_snap.cap_wr_en;
  wire [ADDR_W-1:0] cap_wr_addr = u_snap.cap_wr_addr;
  wire [TICK_W-1:0] cap_wr_first_tick = u_snap.u_capture.wr_first_tick_q;
  wire              rd0_fire = u_snap.rd0_want && u_snap.rd0_grant;
  wire [ADDR_W-1:0] rd0_addr = u_snap.rd0_addr;
  wire [TICK_W-1:0] rd0_tick = u_snap.u_reader0.issue_tick_q;
  wire              rd1_fire = u_snap.rd1_want && u_snap.rd1_grant;
  wire [ADDR_W-1:0] rd1_addr = u_snap.rd1_addr;
  wire [TICK_W-1:0] rd1_tick = u_snap.u_reader1.issue_tick_q;

  // watched word, any address but fixed for the whole trace
  reg  [ADDR_W-1:0] watch_word_q;

  always @(posedge clk_core) watch_word_q <= watch_word;

  always @(*) begin
    if (!formal_init_q) assume (watch_word == watch_word_q);
  end

  // watched word shadow
  reg watch_valid_q;
  reg [TICK_W-1:0] watch_first_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      watch_valid_q <= 1'b0;
      watch_first_q <= {TICK_W{1'b0}};
    end else if (cap_restart) begin
      watch_valid_q <= 1'b0;
    end else if (cap_wr_en && cap_wr_addr == watch_word) begin
      watch_valid_q <= 1'b1;
      watch_first_q <= cap_wr_first_tick;
    end
  end

  // ticks of n samples at the session's step
  wire [3:0] step = u_snap.cap_tick_step;

  `include "mgn_snap_formal_ticks.svh"

  // the word holds the sample of this tick in the current session
  function automatic holds(input [TICK_W-1:0] tick);
    reg [TICK_W-1:0] offset;
    reg on_lane;
    integer lane;
    begin
      offset  = tick - watch_first_q;
      on_lane = 1'b0;
      for (lane = 0; lane < 8; lane = lane + 1) begin
        if (offset == ticks(step, lane)) on_lane = 1'b1;
      end
      holds = watch_valid_q && on_lane;
    end
  endfunction

  wire rd0_on_watch = rd0_fire && (rd0_addr == watch_word);
  wire rd1_on_watch = rd1_fire && (rd1_addr == watch_word);

  // replay never overtakes capture and never reads a lapped word
  always @(posedge clk_core) begin
    if (core_rst_n) begin
      rd0_reads_written_sample : assert (!rd0_on_watch || holds(rd0_tick));
      rd1_reads_written_sample : assert (!rd1_on_watch || holds(rd1_tick));
    end
  end

  // Induction helpers. Each one ties a piece of capture state to T0, so that
  // laps are covered without having to reach them.
  wire cap_running = u_snap.u_capture.cap_running_q;
  wire cap_need_start = u_snap.u_capture.cap_need_start_q;
  wire cap_written = u_snap.u_capture.cap_written_q;
  wire cap_wrapped = u_snap.u_capture.cap_wrapped_q;
  wire [TICK_W-1:0] cap_t0 = u_snap.u_capture.cap_t0_q;
  wire [TICK_W-1:0] cap_expect = u_snap.u_capture.cap_expect_q;
  wire [TICK_W-1:0] cap_last = u_snap.u_capture.cap_last_tick_q;
  wire [TICK_W-1:0] cap_oldest = u_snap.u_capture.cap_oldest_q;
  wire [ADDR_W-1:0] cap_ptr = u_snap.u_capture.cap_ptr_q;
  wire [2:0] cap_lane = u_snap.u_capture.cap_lane_q;
  wire [TICK_W-1:0] cap_first = u_snap.u_capture.cap_first_tick_q;
  wire [TICK_W-1:0] cap_wr_last_tick = u_snap.u_capture.wr_last_tick_q;
  wire cap_start = u_snap.cap_start;

  // Sample numbers in the session: the first sample of the next word to
  // commit, and the next sample to be taken.
  reg [TICK_W-1:0] commit_num_q;
  reg [TICK_W-1:0] fill_num_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      commit_num_q <= {TICK_W{1'b0}};
      fill_num_q   <= {TICK_W{1'b0}};
    end else if (u_snap.u_capture.cap_restart) begin
      commit_num_q <= {TICK_W{1'b0}};
      fill_num_q   <= 48'd1;
    end else begin
      if (cap_wr_en) commit_num_q <= commit_num_q + 48'd8;
      if (u_snap.u_capture.cap_append) fill_num_q <= fill_num_q + 48'd1;
    end
  end

  wire [TICK_W-1:0] last_num = commit_num_q - 48'd1;
  wire [TICK_W-1:0] fill_first_num = cap_wr_en ? commit_num_q + 48'd8 : commit_num_q;
  wire [TICK_W-1:0] next_commit = cap_t0 + ticks(step, commit_num_q);

  // where the watched word must start if capture still holds it
  wire [ADDR_W-1:0] last_word = last_num[NUM_W-1:3];
  wire [ADDR_W-1:0] watch_back = last_word - watch_word;
  wire [TICK_W-1:0] watch_expect = cap_last - ticks(step, {30'd0, watch_back, 3'd7});
  wire watch_held = cap_written && (cap_wrapped || watch_word <= last_word);

  wire step_ok = step == 4'd1 || step == 4'd5 || step == 4'd10;
  wire [TICK_W+3:0] commit_end = {4'd0, rel(cap_t0)} + wide_ticks(step, commit_num_q);
  wire [TICK_W+3:0] fill_end = {4'd0, rel(cap_t0)} + wide_ticks(step, fill_num_q);
  wire numbers_ok = commit_num_q[2:0] == 3'd0 && commit_end[TICK_W+3:TICK_W] == 4'd0 &&
      fill_end[TICK_W+3:TICK_W] == 4'd0;
  wire last_ok = rel(cap_last) <= TICK_CEILING && commit_num_q >= 48'd8 &&
      cap_last == next_commit - {44'd0, step};
  wire oldest_ok = rel(cap_oldest) >= rel(cap_t0) &&
      (cap_wrapped ? (cap_oldest == cap_last - ticks(step, LAP_SPAN)) : (cap_oldest == cap_t0));
  wire pending_ok = cap_wr_first_tick == next_commit &&
      cap_wr_last_tick == next_commit + ticks(step, 48'd7) &&
      cap_wr_addr == commit_num_q[NUM_W-1:3] && rel(cap_wr_last_tick) <= TICK_CEILING;
  wire fill_count_ok = fill_num_q == fill_first_num + {45'd0, cap_lane} &&
      {cap_ptr, cap_lane} == fill_num_q[NUM_W-1:0];
  wire fill_expect_ok = cap_expect == cap_t0 + ticks(step, fill_num_q) &&
      rel(cap_expect) <= TICK_CEILING + {44'd0, step};
  wire fill_first_ok = cap_lane == 3'd0 || cap_first == cap_expect - ticks(step, {45'd0, cap_lane});
  wire watch_ok = watch_valid_q && watch_first_q == watch_expect;
  wire capture_filling = cap_running && !cap_need_start;

  wire ok_step = step_ok;
  // T0 lies in the window once a session exists; before that the reset T0
  // may lie anywhere from the base, and capture holds and fills nothing
  wire ok_t0_range = u_snap.u_capture.cap_session_q ? rel(cap_t0) <= TICK_CEILING :
      (commit_num_q == 48'd0 && fill_num_q == 48'd0 && !cap_wr_en && !cap_written && !capture_filling);
  wire ok_numbers = numbers_ok;
  wire ok_last = !cap_written || last_ok;
  wire ok_unwrapped = cap_wrapped || !cap_written || last_num <= LAST_BEFORE_LAP;
  wire ok_wrapped = !cap_wrapped || (cap_written && last_num >= LAP_SPAN);
  wire ok_oldest = oldest_ok;
  wire ok_pending = !cap_wr_en || pending_ok;
  wire ok_fill_count = !capture_filling || fill_count_ok;
  wire ok_fill_expect = !capture_filling || fill_expect_ok;
  wire ok_fill_first = !capture_filling || fill_first_ok;
  wire ok_watch = !watch_held || watch_ok;
  wire ok_unwritten = cap_written || commit_num_q == 48'd0;
`ifdef SNAP_RATE
  wire ok_rate_step = step == `SNAP_STEP || (!u_snap.u_capture.cap_session_q && !cap_written &&
      !cap_wr_en && !capture_filling);
  wire ok_rate_reader0 = u_snap.u_reader0.rd_state_q <= 3'd1 ||
      u_snap.u_reader0.rd_state_q == 3'd5 || u_snap.u_reader0.rd_step_q == `SNAP_STEP;
  wire ok_rate_reader1 = u_snap.u_reader1.rd_state_q <= 3'd1 ||
      u_snap.u_reader1.rd_state_q == 3'd5 || u_snap.u_reader1.rd_step_q == `SNAP_STEP;
`else
  wire ok_rate_step = 1'b1;
  wire ok_rate_reader0 = 1'b1;
  wire ok_rate_reader1 = 1'b1;
`endif

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      inv_step : assert (ok_step);
      inv_t0_range : assert (ok_t0_range);
      inv_numbers : assert (ok_numbers);
      inv_last : assert (ok_last);
      inv_unwrapped : assert (ok_unwrapped);
      inv_wrapped : assert (ok_wrapped);
      inv_oldest : assert (ok_oldest);
      inv_pending : assert (ok_pending);
      inv_fill_count : assert (ok_fill_count);
      inv_fill_expect : assert (ok_fill_expect);
      inv_fill_first : assert (ok_fill_first);
      inv_watch : assert (ok_watch);
      inv_unwritten : assert (ok_unwritten);
      inv_rate_step : assert (ok_rate_step);
      inv_rate_reader0 : assert (ok_rate_reader0);
      inv_rate_reader1 : assert (ok_rate_reader1);
    end
  end

  wire reader0_ok;
  wire reader1_ok;

  mgn_snap_formal_reader u_reader0_inv (
      .clk_core    (clk_core),
      .core_rst_n  (core_rst_n),
      .tick_base   (tick_base),
      .cap_t0      (cap_t0),
      .cap_start   (cap_start),
      .cap_step    (step),
      .rd_state    (u_snap.u_reader0.rd_state_q),
      .rd_restart  (u_snap.u_reader0.rd_restart_q),
      .rd_step     (u_snap.u_reader0.rd_step_q),
      .rd_start    (u_snap.u_reader0.rd_start_q),
      .setup_diff  (u_snap.u_reader0.setup_diff_q),
      .div_dividend(u_snap.u_reader0.div_dividend_q),
      .div_low_bit (u_snap.u_reader0.div_low_bit_q),
      .div_rem     (u_snap.u_reader0.div_rem_q),
      .div_quot    (u_snap.u_reader0.div_quot_q),
      .div_count   (u_snap.u_reader0.div_count_q),
      .div_digit   (u_snap.u_reader0.div_digit),
      .setup_sum   (u_snap.u_reader0.setup_sum),
      .issue_fire  (u_snap.u_reader0.issue_fire),
      .issue_span  (u_snap.u_reader0.issue_span),
      .issue_tick  (u_snap.u_reader0.issue_tick_q),
      .issue_addr  (u_snap.u_reader0.issue_addr_q),
      .issue_lane  (u_snap.u_reader0.issue_lane_q),
      .cap_written (cap_written),
      .cap_last    (cap_last),
      .commit_num  (commit_num_q),
      .reader_ok   (reader0_ok)
  );

  mgn_snap_formal_reader u_reader1_inv (
      .clk_core    (clk_core),
      .core_rst_n  (core_rst_n),
      .tick_base   (tick_base),
      .cap_t0      (cap_t0),
      .cap_start   (cap_start),
      .cap_step    (step),
      .rd_state    (u_snap.u_reader1.rd_state_q),
      .rd_restart  (u_snap.u_reader1.rd_restart_q),
      .rd_step     (u_snap.u_reader1.rd_step_q),
      .rd_start    (u_snap.u_reader1.rd_start_q),
      .setup_diff  (u_snap.u_reader1.setup_diff_q),
      .div_dividend(u_snap.u_reader1.div_dividend_q),
      .div_low_bit (u_snap.u_reader1.div_low_bit_q),
      .div_rem     (u_snap.u_reader1.div_rem_q),
      .div_quot    (u_snap.u_reader1.div_quot_q),
      .div_count   (u_snap.u_reader1.div_count_q),
      .div_digit   (u_snap.u_reader1.div_digit),
      .setup_sum   (u_snap.u_reader1.setup_sum),
      .issue_fire  (u_snap.u_reader1.issue_fire),
      .issue_span  (u_snap.u_reader1.issue_span),
      .issue_tick  (u_snap.u_reader1.issue_tick_q),
      .issue_addr  (u_snap.u_reader1.issue_addr_q),
      .issue_lane  (u_snap.u_reader1.issue_lane_q),
      .cap_written (cap_written),
      .cap_last    (cap_last),
      .commit_num  (commit_num_q),
      .reader_ok   (reader1_ok)
  );

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      lemma_last_exact : assert (!cap_written || {4'd0, rel(cap_last)} + {48'd0, step} == commit_end);
    end
  end

  // A granted read of W is as many samples behind the newest sample as
  // lane 7 of W, less its own lane.
  wire [TICK_W+3:0] rd0_watch_distance = {34'd0, watch_back, 3'd7} -
      {49'd0, u_snap.u_reader0.issue_lane_q};
  wire [TICK_W+3:0] rd1_watch_distance = {34'd0, watch_back, 3'd7} -
      {49'd0, u_snap.u_reader1.issue_lane_q};

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      lemma_rd0_on_watch :
      assert (!rd0_on_watch || u_reader0_inv.sample_distance == rd0_watch_distance);
      lemma_rd1_on_watch :
      assert (!rd1_on_watch || u_reader1_inv.sample_distance == rd1_watch_distance);
    end
  end

  // The invariants are proved in parts, one job per part. Every job assumes
  // all of them as they stood two cycles back, which is the state before the
  // one a clocked assertion checks, so the parts together form one induction
  // and no part leans on another in the state it proves.
  wire invariants_ok = !core_rst_n || (ok_step && ok_t0_range && ok_numbers && ok_last &&
      ok_unwrapped && ok_wrapped && ok_oldest && ok_pending && ok_fill_count && ok_fill_expect &&
      ok_fill_first && ok_watch && ok_unwritten && ok_rate_step && ok_rate_reader0 &&
      ok_rate_reader1 && reader0_ok && reader1_ok);
  reg invariants_ok_q;
  reg invariants_ok_qq;

  always @(posedge clk_core) begin
    invariants_ok_q  <= invariants_ok;
    invariants_ok_qq <= invariants_ok_q;
  end

  always @(*) begin
    invariants_earlier : assume (invariants_ok_qq);
  end

  // reachability
  always @(posedge clk_core) begin
    if (core_rst_n) begin
      cover_rd0_reads_watch : cover (rd0_on_watch && watch_valid_q);
      cover_rd1_reads_watch : cover (rd1_on_watch && watch_valid_q);
      cover_rd0_waits : cover (u_snap.rd0_waiting && u_snap.cap_written);
      // a read while the held ticks straddle the wrap at 2^48 (LAST_TICK is
      // then below the oldest held tick as a number), which read checks
      // with plain unsigned compares never grant
      cover_rd0_reads_across_wrap : cover (rd0_fire && cap_written && cap_last < cap_oldest);
    end
  end

endmodule
