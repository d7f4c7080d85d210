// Confirmation invariants: register bus, tap FIFO bound, lag RAM port sharing and job steps

module mgn_gpc_chk #(
    parameter int AbortBound  = 6,
    parameter int FollowBound = 1,
    parameter int DoneBound   = 4095
) (
    input logic       clk_core,
    input logic       core_rst_n,
    input logic       ctl_rb_req,
    input logic       gpc_rb_ack,
    input logic       ctl_job_start,
    input logic       ctl_job_abort,
    input logic       gpc_idle,
    input logic       det_done,
    input logic       gpc_done,
    input logic       det_tap_valid,
    input logic       gpc_tap_ready,
    input logic [9:0] fifo_count,
    input logic       fifo_overflow,
    input logic       lag_read,
    input logic       lag_write,
    input logic       combining,
    input logic       mac_busy,
    input logic [2:0] cfg_detector,
    input logic [4:0] cfg_m,
    input logic [6:0] cfg_cand_n
);

  `include "mgn_defs.vh"

  default clocking @(posedge clk_core);
  endclocking
  default disable iff (!core_rst_n);

  // register bus
  ack_within_16 :
  assert property (ctl_rb_req |-> ##[1:16] gpc_rb_ack)
  else $error("mgn_gpc: register request not answered within 16 cycles");

  // The frame-issue threshold keeps five frames of room, so the FIFO never fills.
  fifo_never_overflows :
  assert property (!fifo_overflow)
  else $error("mgn_gpc: tap FIFO pushed while full");

  ready_follows_count :
  assert property (fifo_count > 10'd192 |-> !gpc_tap_ready)
  else $error("mgn_gpc: frame issue allowed above the FIFO threshold");

  // Lag sum reads sit on even cycles and write-backs on odd ones.
  lag_read_write_apart :
  assert property (!(lag_read && lag_write))
  else $error("mgn_gpc: lag RAM read and write in one cycle");

  combine_after_drain :
  assert property (combining |-> !mac_busy && fifo_count == 10'd0)
  else $error("mgn_gpc: combination while lag products are still in flight");

  // job steps
  logic job_live;
  logic det_done_seen;
  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      job_live      <= 1'b0;
      det_done_seen <= 1'b0;
    end else if (ctl_job_start) begin
      job_live      <= 1'b1;
      det_done_seen <= 1'b0;
    end else begin
      if (ctl_job_abort || gpc_done) job_live <= 1'b0;
      if (det_done) det_done_seen <= 1'b1;
    end
  end

  // an abort ends the job, so this also forbids gpc_done after an abort
  done_only_in_job :
  assert property (gpc_done |-> job_live && det_done_seen)
  else $error("mgn_gpc: gpc_done outside a job or before det_done");

  done_is_pulse :
  assert property (gpc_done |=> !gpc_done)
  else $error("mgn_gpc: gpc_done longer than one cycle");

  abort_to_idle :
  assert property (ctl_job_abort |-> ##[1:8] gpc_idle)
  else $error("mgn_gpc: not idle within 8 cycles of an abort");

  no_tap_after_abort :
  assert property (ctl_job_abort |=> !det_tap_valid)
  else $error("mgn_gpc: tap output after an abort");

  cover_frame_held :
  cover property (!gpc_tap_ready);

  cover_fifo_deep :
  cover property (fifo_count > 10'd64);

  // Abort bound, the concurrent twin of gpc_prog:abort. After ctl_job_abort the
  // unit must show idle within AbortBound + 1 cycles, unless a new job starts.
  mgn_cycle_bound_chk #(
      .Bound  (AbortBound),
      .Waiting("mgn_gpc: still busy"),
      .Since  ("an abort")
  ) abort_bounded (
      .clk_core  (clk_core),
      .core_rst_n(core_rst_n),
      .start     (ctl_job_abort),
      .stop      (ctl_job_start || gpc_idle),
      .check     (1'b1),
      .counting  ()
  );

  // Done bounds, the concurrent twins of gpc_prog:follow and gpc_prog:done.
  // A job without confirmation ends two cycles after det_done. A GPCDD job
  // with M = 2 and one candidate ends within DoneBound + 1 cycles, provided no
  // tap arrives after det_done. Larger GPCDD and MCDD jobs are not checked.
  wire  follow = cfg_detector != MGN_DET_GPCDD && cfg_detector != MGN_DET_MCDD;
  wire  smallest = cfg_detector == MGN_DET_GPCDD && cfg_m == 5'd2 && cfg_cand_n == 7'd1;
  logic done_counting;
  logic tap_late_q;
  wire  done_ends = ctl_job_start || ctl_job_abort || gpc_done;
  wire  done_start = det_done && job_live && !done_counting && !done_ends;

  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) tap_late_q <= 1'b0;
    else if (done_ends) tap_late_q <= 1'b0;
    else if (done_counting && det_tap_valid) tap_late_q <= 1'b1;
  end

  mgn_cycle_bound_chk #(
      .Bound  (FollowBound),
      .Waiting("mgn_gpc: no gpc_done"),
      .Since  ("det_done")
  ) follow_done_bounded (
      .clk_core  (clk_core),
      .core_rst_n(core_rst_n),
      .start     (done_start),
      .stop      (done_ends),
      .check     (follow),
      .counting  (done_counting)
  );

  mgn_cycle_bound_chk #(
      .Bound  (DoneBound),
      .Waiting("mgn_gpc: no gpc_done"),
      .Since  ("det_done")
  ) done_bounded (
      .clk_core  (clk_core),
      .core_rst_n(core_rst_n),
      .start     (done_start),
      .stop      (done_ends),
      .check     (smallest && !tap_late_q),
      .counting  ()
  );

endmodule

bind mgn_gpc mgn_gpc_chk u_mgn_gpc_chk (
    .clk_core     (clk_core),
    .core_rst_n   (core_rst_n),
    .ctl_rb_req   (ctl_rb_req),
    .gpc_rb_ack   (gpc_rb_ack),
    .ctl_job_start(ctl_job_start),
    .ctl_job_abort(ctl_job_abort),
    .gpc_idle     (gpc_idle),
    .det_done     (det_done),
    .gpc_done     (gpc_done),
    .det_tap_valid(det_tap_valid),
    .gpc_tap_ready(gpc_tap_ready),
    .fifo_count   (fifo_count),
    .fifo_overflow(fifo_overflow),
    .lag_read     (u_mac.issue_read),
    .lag_write    (u_mac.write_valid),
    .combining    (combining),
    .mac_busy     (u_mac.busy),
    .cfg_detector (cfg_detector),
    .cfg_m        (cfg_m),
    .cfg_cand_n   (cfg_cand_n)
);
