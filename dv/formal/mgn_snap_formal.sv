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
    input wire [14:0] watch_word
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

  // The tick counter is assumed never to reach the top half of its range,
  // so tick sums in capture and readers cannot wrap.
  always @(*) begin
    assume (fe_a_out_tick <= TICK_CEILING);
    assume (fe_b_out_tick <= TICK_CEILING);
  end

  // Both streams run at 20.46 Msps (one tick per sample). The helpers below
  // relate ticks to word addresses without dividing by the step.
  always @(*) begin
    assume (fe_a_rate == MGN_RATE_20M);
    assume (fe_b_rate == MGN_RATE_20M);
  end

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

  // the word holds the sample of this tick in the current session
  function automatic holds(input [TICK_W-1:0] tick);
    reg [TICK_W-1:0] offset;
    begin
      offset = tick - watch_first_q;
      holds  = watch_valid_q && (offset <= 48'd7);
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

  // first tick of the next word to commit, and of the word being filled
  wire [TICK_W-1:0] next_commit = cap_written ? cap_last + 48'd1 : cap_t0;
  wire [TICK_W-1:0] fill_first = cap_wr_en ? next_commit + 48'd8 : next_commit;
  wire [TICK_W-1:0] last_offset = cap_last - cap_t0;
  wire [TICK_W-1:0] commit_offset = next_commit - cap_t0;
  wire [TICK_W-1:0] fill_offset = fill_first - cap_t0;

  // where the watched word must start if capture still holds it
  wire [ADDR_W-1:0] last_word = last_offset[NUM_W-1:3];
  wire [ADDR_W-1:0] watch_back = last_word - watch_word;
  wire [TICK_W-1:0] watch_expect = cap_last - 48'd7 - {30'd0, watch_back, 3'd0};
  wire watch_held = cap_written && (cap_wrapped || watch_word <= last_word);

  wire last_ok = cap_last <= TICK_CEILING && cap_last >= cap_t0 + 48'd7 && last_offset[2:0] == 3'd7;
  wire oldest_ok = cap_wrapped ? (cap_oldest == cap_last - LAP_SPAN) : (cap_oldest == cap_t0);
  wire pending_ok = cap_wr_first_tick == next_commit && cap_wr_last_tick == next_commit + 48'd7 &&
      cap_wr_addr == commit_offset[NUM_W-1:3] && commit_offset[2:0] == 3'd0 &&
      cap_wr_last_tick <= TICK_CEILING;
  wire filling_ok = cap_expect == fill_first + {45'd0, cap_lane} &&
      {cap_ptr, 3'd0} == fill_offset[NUM_W-1:0] && fill_offset[2:0] == 3'd0 &&
      (cap_lane == 3'd0 || cap_first == fill_first) && cap_expect <= TICK_CEILING + 48'd1;
  wire watch_ok = watch_valid_q && watch_first_q == watch_expect;

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      inv_step : assert (u_snap.cap_tick_step == 4'd1);
      inv_t0_range : assert (cap_t0 <= TICK_CEILING);
      inv_last : assert (!cap_written || last_ok);
      inv_unwrapped : assert (cap_wrapped || !cap_written || last_offset <= LAST_BEFORE_LAP);
      inv_wrapped : assert (!cap_wrapped || (cap_written && last_offset >= LAP_SPAN));
      inv_oldest : assert (oldest_ok);
      inv_pending : assert (!cap_wr_en || pending_ok);
      inv_filling : assert (!cap_running || cap_need_start || filling_ok);
      inv_watch : assert (!watch_held || watch_ok);
    end
  end

  mgn_snap_formal_reader u_reader0_inv (
      .clk_core    (clk_core),
      .core_rst_n  (core_rst_n),
      .cap_t0      (cap_t0),
      .cap_start   (cap_start),
      .rd_state    (u_snap.u_reader0.rd_state_q),
      .rd_restart  (u_snap.u_reader0.rd_restart_q),
      .rd_step     (u_snap.u_reader0.rd_step_q),
      .rd_start    (u_snap.u_reader0.rd_start_q),
      .setup_diff  (u_snap.u_reader0.setup_diff_q),
      .div_dividend(u_snap.u_reader0.div_dividend_q),
      .issue_tick  (u_snap.u_reader0.issue_tick_q),
      .issue_addr  (u_snap.u_reader0.issue_addr_q),
      .issue_lane  (u_snap.u_reader0.issue_lane_q)
  );

  mgn_snap_formal_reader u_reader1_inv (
      .clk_core    (clk_core),
      .core_rst_n  (core_rst_n),
      .cap_t0      (cap_t0),
      .cap_start   (cap_start),
      .rd_state    (u_snap.u_reader1.rd_state_q),
      .rd_restart  (u_snap.u_reader1.rd_restart_q),
      .rd_step     (u_snap.u_reader1.rd_step_q),
      .rd_start    (u_snap.u_reader1.rd_start_q),
      .setup_diff  (u_snap.u_reader1.setup_diff_q),
      .div_dividend(u_snap.u_reader1.div_dividend_q),
      .issue_tick  (u_snap.u_reader1.issue_tick_q),
      .issue_addr  (u_snap.u_reader1.issue_addr_q),
      .issue_lane  (u_snap.u_reader1.issue_lane_q)
  );

  // reachability
  always @(posedge clk_core) begin
    if (core_rst_n) begin
      cover_rd0_reads_watch : cover (rd0_on_watch && watch_valid_q);
      cover_rd1_reads_watch : cover (rd1_on_watch && watch_valid_q);
      cover_rd0_waits : cover (u_snap.rd0_waiting && u_snap.cap_written);
    end
  end

endmodule
