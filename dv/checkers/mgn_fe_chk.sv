// Front-end invariants: output tick phase and spacing, gap and flush flags, register response

module mgn_fe_stream_chk (
    input logic        clk_core,
    input logic        core_rst_n,
    input logic        out_valid,
    input logic        out_gap,
    input logic [47:0] out_tick,
    input logic [ 1:0] rate,
    input logic        evt_gap
);

  `include "mgn_defs.vh"
  `include "mgn_tick.vh"

  localparam logic [1:0] Rate2M = 2'd0;
  localparam logic [1:0] Rate4M = 2'd1;
  localparam logic [1:0] Rate20M = 2'd2;

  logic        seen_q;
  logic [47:0] last_tick_q;
  logic [ 1:0] run_rate_q;

  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      seen_q      <= 1'b0;
      last_tick_q <= '0;
    end else if (out_valid) begin
      seen_q      <= 1'b1;
      last_tick_q <= out_tick;
    end
  end

  // The sample shown in the acknowledge cycle of a rate write was made at the
  // old rate, so the checks use the rate of the cycle before.
  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) run_rate_q <= 2'd0;
    else run_rate_q <= rate;
  end

  default clocking @(posedge clk_core);
  endclocking
  default disable iff (!core_rst_n);

  // tick phase of decimated samples
  phase_4m :
  assert property (out_valid && run_rate_q == Rate4M |-> out_tick % 5 == 4)
  else $error("mgn_fe: 4.092 Msps sample on tick %0d", out_tick);

  phase_2m :
  assert property (out_valid && run_rate_q == Rate2M |-> out_tick % 10 == 9)
  else $error("mgn_fe: 2.046 Msps sample on tick %0d", out_tick);

  // spacing inside a run
  spacing :
  assert property (out_valid && !out_gap && seen_q |->
      out_tick - last_tick_q == (run_rate_q == Rate20M ? 1 : run_rate_q == Rate4M ? 5 : 10))
  else $error("mgn_fe: tick %0d follows %0d without a gap flag", out_tick, last_tick_q);

  // later in tick order, so across the wrap at 2^48 too
  ticks_rise :
  assert property (out_valid && seen_q |->
      out_tick != last_tick_q && mgn_tick_at_or_after(out_tick, last_tick_q))
  else $error("mgn_fe: tick %0d not after %0d", out_tick, last_tick_q);

  // gap event
  gap_event :
  assert property (evt_gap == (out_valid && out_gap))
  else $error("mgn_fe: gap event does not match the gap-flagged sample");

endmodule

module mgn_fe_tick_chk #(
    parameter int ENTRY_W = 75
) (
    input logic               clk_core,
    input logic               core_rst_n,
    input logic               fifo_valid,
    input logic [ENTRY_W-1:0] fifo_data,
    input logic               entry_valid,
    input logic [       47:0] entry_tick,
    input logic [        3:0] entry_phase
);

  // edge times below in picoseconds
  timeunit 1ps; timeprecision 1ps;

  // The tick registers are reset by the core reset alone, so what they load
  // must change only on clk_core edges while it is released. A front-end
  // reset that reached them between edges would load some flops and not
  // others.
  time core_edge_time = 0;

  always @(posedge clk_core) core_edge_time = $time;

  always @(fifo_valid) begin
    if (core_rst_n === 1'b1 && $time != core_edge_time) begin
      $error("mgn_fe: FIFO valid to the tick changed between clk_core edges at %0t", $time);
    end
  end

  always @(fifo_data) begin
    if (core_rst_n === 1'b1 && fifo_valid === 1'b1 && $time != core_edge_time) begin
      $error("mgn_fe: FIFO entry to the tick changed between clk_core edges at %0t", $time);
    end
  end

  default clocking @(posedge clk_core);
  endclocking
  default disable iff (!core_rst_n);

  // phase counter in step with the tick
  phase_matches_tick :
  assert property (entry_valid |-> entry_phase == entry_tick % 10)
  else $error("mgn_fe: entry phase %0d on tick %0d", entry_phase, entry_tick);

endmodule

module mgn_fe_chk (
    input logic        clk_core,
    input logic        core_rst_n,
    input logic        ctl_rb_req,
    input logic        fe_rb_ack,
    input logic [31:0] fe_rb_rdata,
    input logic        fe_rb_err,
    input logic [47:0] fe_tick,
    input logic        fe_a_out_valid,
    input logic        fe_a_out_gap,
    input logic [47:0] fe_a_out_tick,
    input logic [ 1:0] fe_a_rate,
    input logic        fe_evt_gap_a,
    input logic        fe_b_out_valid,
    input logic        fe_b_out_gap,
    input logic [47:0] fe_b_out_tick,
    input logic [ 1:0] fe_b_rate,
    input logic        fe_evt_gap_b,
    input logic        fe_a_tap_valid,
    input logic [47:0] fe_a_tap_tick,
    input logic        fe_a_tap_gap,
    input logic        fe_a_tap_flush,
    input logic        fe_b_tap_valid,
    input logic [47:0] fe_b_tap_tick,
    input logic        fe_b_tap_gap,
    input logic        fe_b_tap_flush,
    input logic        a_flush,
    input logic        b_flush,
    input logic [ 1:0] flush_pending,
    input logic [ 1:0] restart_pending
);

  // tap to output through four notches of seven stages and the output register
  localparam int ChainDelay = 29;

  default clocking @(posedge clk_core);
  endclocking
  default disable iff (!core_rst_n);

  // register bus
  ack_next_cycle :
  assert property (ctl_rb_req |=> fe_rb_ack)
  else $error("mgn_fe: no ack in the cycle after a request");

  ack_only_after_request :
  assert property (!ctl_rb_req |=> !fe_rb_ack)
  else $error("mgn_fe: ack without a request");

  rdata_zero_when_idle :
  assert property (!fe_rb_ack |-> fe_rb_rdata == '0 && !fe_rb_err)
  else $error("mgn_fe: read data or error outside an ack");

  // tick
  tick_never_falls :
  assert property (##1 fe_tick >= $past(fe_tick) || $past(fe_tick) == 48'hFFFF_FFFF_FFFF)
  else $error("mgn_fe: tick fell from %0d to %0d", $past(fe_tick), fe_tick);

  // notch input gap flags
  tap_gap_with_sample_a :
  assert property (fe_a_tap_gap |-> fe_a_tap_valid)
  else $error("mgn_fe: gap flag on the stream A tap without a sample");

  tap_gap_with_sample_b :
  assert property (fe_b_tap_gap |-> fe_b_tap_valid)
  else $error("mgn_fe: gap flag on the stream B tap without a sample");

  // flush flags
  tap_flush_with_gap_a :
  assert property (fe_a_tap_flush |-> fe_a_tap_gap)
  else $error("mgn_fe: flush flag on the stream A tap without the gap flag");

  tap_flush_with_gap_b :
  assert property (fe_b_tap_flush |-> fe_b_tap_gap)
  else $error("mgn_fe: flush flag on the stream B tap without the gap flag");

  // A write that changes RATE, BAND or IF discards every sample in flight, so
  // the next gap-flagged tap sample is the first of the new run.
  logic flush_owed_a_q;
  logic flush_owed_b_q;

  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      flush_owed_a_q <= 1'b0;
      flush_owed_b_q <= 1'b0;
    end else begin
      flush_owed_a_q <= a_flush || (flush_owed_a_q && !(fe_a_tap_valid && fe_a_tap_gap));
      flush_owed_b_q <= b_flush || (flush_owed_b_q && !(fe_b_tap_valid && fe_b_tap_gap));
    end
  end

  write_flush_reaches_tap_a :
  assert property (flush_owed_a_q && fe_a_tap_valid && fe_a_tap_gap |-> fe_a_tap_flush)
  else $error("mgn_fe: stream A run after a flushing write starts without the flush flag");

  write_flush_reaches_tap_b :
  assert property (flush_owed_b_q && fe_b_tap_valid && fe_b_tap_gap |-> fe_b_tap_flush)
  else $error("mgn_fe: stream B run after a flushing write starts without the flush flag");

  // a pending flush always has a restart to ride on
  flush_pending_restarts :
  assert property ((flush_pending & ~restart_pending) == 2'b00)
  else $error("mgn_fe: flush pending without a restart pending");

  cover_plain_gap_a :
  cover property (fe_a_tap_gap && !fe_a_tap_flush);
  cover_flush_a :
  cover property (fe_a_tap_flush);

  // every output sample left the tap exactly ChainDelay cycles before
  output_from_tap_a :
  assert property (fe_a_out_valid |-> $past(
      fe_a_tap_valid, ChainDelay
  ) && fe_a_out_tick == $past(
      fe_a_tap_tick, ChainDelay
  ) && fe_a_out_gap == $past(
      fe_a_tap_gap, ChainDelay
  ))
  else $error("mgn_fe: stream A output at tick %0d without its tap sample", fe_a_out_tick);

  output_from_tap_b :
  assert property (fe_b_out_valid |-> $past(
      fe_b_tap_valid, ChainDelay
  ) && fe_b_out_tick == $past(
      fe_b_tap_tick, ChainDelay
  ) && fe_b_out_gap == $past(
      fe_b_tap_gap, ChainDelay
  ))
  else $error("mgn_fe: stream B output at tick %0d without its tap sample", fe_b_out_tick);

  mgn_fe_stream_chk u_stream_a_chk (
      .clk_core  (clk_core),
      .core_rst_n(core_rst_n),
      .out_valid (fe_a_out_valid),
      .out_gap   (fe_a_out_gap),
      .out_tick  (fe_a_out_tick),
      .rate      (fe_a_rate),
      .evt_gap   (fe_evt_gap_a)
  );

  mgn_fe_stream_chk u_stream_b_chk (
      .clk_core  (clk_core),
      .core_rst_n(core_rst_n),
      .out_valid (fe_b_out_valid),
      .out_gap   (fe_b_out_gap),
      .out_tick  (fe_b_out_tick),
      .rate      (fe_b_rate),
      .evt_gap   (fe_evt_gap_b)
  );

endmodule

bind mgn_fe mgn_fe_chk u_fe_chk (
    .clk_core      (clk_core),
    .core_rst_n    (core_rst_n),
    .ctl_rb_req    (ctl_rb_req),
    .fe_rb_ack     (fe_rb_ack),
    .fe_rb_rdata   (fe_rb_rdata),
    .fe_rb_err     (fe_rb_err),
    .fe_tick       (fe_tick),
    .fe_a_out_valid(fe_a_out_valid),
    .fe_a_out_gap  (fe_a_out_gap),
    .fe_a_out_tick (fe_a_out_tick),
    .fe_a_rate     (fe_a_rate),
    .fe_evt_gap_a  (fe_evt_gap_a),
    .fe_b_out_valid(fe_b_out_valid),
    .fe_b_out_gap  (fe_b_out_gap),
    .fe_b_out_tick (fe_b_out_tick),
    .fe_b_rate     (fe_b_rate),
    .fe_evt_gap_b  (fe_evt_gap_b),
    .fe_a_tap_valid(fe_a_tap_valid),
    .fe_a_tap_tick (fe_a_tap_tick),
    .fe_a_tap_gap  (fe_a_tap_gap),
    .fe_a_tap_flush(fe_a_tap_flush),
    .fe_b_tap_valid(fe_b_tap_valid),
    .fe_b_tap_tick (fe_b_tap_tick),
    .fe_b_tap_gap  (fe_b_tap_gap),
    .fe_b_tap_flush(fe_b_tap_flush),
    .a_flush       (a_flush),
    .b_flush       (b_flush),
    .flush_pending ({u_stream_b.flush_pending_q, u_stream_a.flush_pending_q}),
    .restart_pending({u_stream_b.restart_pending_q, u_stream_a.restart_pending_q})
);

bind mgn_fe_tick mgn_fe_tick_chk #(
    .ENTRY_W(ENTRY_W)
) u_fe_tick_chk (
    .clk_core   (clk_core),
    .core_rst_n (core_rst_n),
    .fifo_valid (fifo_valid),
    .fifo_data  (fifo_data),
    .entry_valid(entry_valid),
    .entry_tick (entry_tick),
    .entry_phase(entry_phase)
);
