// Grid accumulation invariants: register bus, store port sharing, streams and job steps

module mgn_det_chk #(
    parameter int AbortBound = 9,
    parameter int DoneBound  = 4095,
    parameter int ZoneWait   = 6
) (
    input logic        clk_core,
    input logic        core_rst_n,
    input logic        ctl_rb_req,
    input logic        det_rb_ack,
    input logic        ctl_job_start,
    input logic        ctl_job_abort,
    input logic        det_idle,
    input logic        fft_out_valid,
    input logic        fft_out_eof,
    input logic        accepting,
    input logic        det_wb_valid,
    input logic        det_acc_done,
    input logic        det_done,
    input logic        det_dump_valid,
    input logic [63:0] det_dump_data,
    input logic        det_dump_last,
    input logic        ctl_dump_ready,
    input logic        acc_sum_en,
    input logic        acc_prev_en,
    input logic        scan_rd_en,
    input logic        prev_read,
    input logic        sum_read,
    input logic        prev_write,
    input logic        sum_write,
    input logic        seg_read,
    input logic        seg_write,
    input logic        seg_store_en,
    input logic        last_frame_end,
    input logic        pk_zone_req,
    input logic [12:0] cfg_point_mask,
    input logic [ 7:0] cfg_nrot,
    input logic [ 3:0] cfg_nsub,
    input logic [ 6:0] cfg_planes,
    input logic [ 7:0] cfg_segments,
    input logic        cfg_dump
);

  default clocking @(posedge clk_core);
  endclocking
  default disable iff (!core_rst_n);

  // register bus
  ack_within_16 :
  assert property (ctl_rb_req |-> ##[1:16] det_rb_ack)
  else $error("mgn_det: register request not answered within 16 cycles");

  // Reads sit on one phase and writes on the other, so the single-port
  // stores never see a read and a write of accumulation in one cycle.
  sum_read_write_apart :
  assert property (!(sum_read && sum_write))
  else $error("mgn_det: sum store read and write in one cycle");

  prev_read_write_apart :
  assert property (!(prev_write && prev_read))
  else $error("mgn_det: previous-output store read and write in one cycle");

  scan_not_during_accumulation :
  assert property (!(scan_rd_en && (acc_sum_en || acc_prev_en || seg_store_en)))
  else $error("mgn_det: scan and accumulation on the stores at once");

  // segmented jobs read every store at R and write it at R+9
  seg_read_write_apart :
  assert property (!(seg_read && seg_write))
  else $error("mgn_det: segmented read and write of the stores in one cycle");

  cover_seg_write :
  cover property (seg_write);

  // input frames arrive without gaps
  frame_without_gaps :
  assert property (fft_out_valid && !fft_out_eof && accepting && !ctl_job_abort |=>
                   fft_out_valid || ctl_job_abort)
  else $error("mgn_det: gap inside an input frame");

  // dump stream
  dump_holds :
  assert property (det_dump_valid && !ctl_dump_ready && !ctl_job_abort |=>
                   det_dump_valid && $stable(
      det_dump_data
  ) && $stable(
      det_dump_last
  ))
  else $error("mgn_det: dump word changed or dropped while waiting for ready");

  // job steps
  logic acc_done_seen;
  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) acc_done_seen <= 1'b0;
    else if (ctl_job_start || ctl_job_abort) acc_done_seen <= 1'b0;
    else if (det_acc_done) acc_done_seen <= 1'b1;
  end

  done_after_accumulation :
  assert property (det_done |-> acc_done_seen)
  else $error("mgn_det: det_done before det_acc_done");

  done_is_pulse :
  assert property (det_done |=> !det_done)
  else $error("mgn_det: det_done longer than one cycle");

  quiet_when_idle :
  assert property (det_idle |-> !det_wb_valid)
  else $error("mgn_det: write-back while idle");

  abort_to_idle :
  assert property (ctl_job_abort |-> ##[1:32] det_idle)
  else $error("mgn_det: not idle within 32 cycles of an abort");

  cover_abort_in_frame :
  cover property (fft_out_valid && accepting ##1 ctl_job_abort);

  cover_dump_stall :
  cover property (det_dump_valid && !ctl_dump_ready);

  // Abort bound, the concurrent twin of det_prog:abort. After ctl_job_abort the
  // unit must show idle within AbortBound + 1 cycles, unless a new job starts.
  // A register request may start a debug read that holds the scan for three
  // cycles, so one during the wait ends the check, as in the proof.
  mgn_cycle_bound_chk #(
      .Bound  (AbortBound),
      .Waiting("mgn_det: still busy"),
      .Since  ("an abort")
  ) abort_bounded (
      .clk_core  (clk_core),
      .core_rst_n(core_rst_n),
      .start     (ctl_job_abort),
      .stop      (ctl_job_start || det_idle || ctl_rb_req),
      .check     (1'b1),
      .counting  ()
  );

  // Done bound, the concurrent twin of det_prog:done. At the smallest grid
  // (N = 256, one rotation, one sub-offset, one plane, no segments, no dump)
  // det_done follows the last frame within DoneBound + 1 cycles. A late zone
  // request from mgn_pk or a register request ends the check, as the proof
  // assumes neither.
  logic done_counting;
  logic done_acc_seen_q;
  logic zone_asked_q;
  logic excused_q;
  int zone_wait_q;

  wire smallest = cfg_point_mask == 13'd255 && cfg_nrot == 8'd1 && cfg_nsub == 4'd1 &&
      cfg_planes == 7'd1 && cfg_segments == 8'd0 && !cfg_dump;
  wire done_ends = ctl_job_start || ctl_job_abort || det_done;

  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      done_acc_seen_q <= 1'b0;
      zone_asked_q    <= 1'b0;
      excused_q       <= 1'b0;
      zone_wait_q     <= 0;
    end else if (done_ends) begin
      done_acc_seen_q <= 1'b0;
      zone_asked_q    <= 1'b0;
      excused_q       <= 1'b0;
      zone_wait_q     <= 0;
    end else begin
      if (det_acc_done) done_acc_seen_q <= 1'b1;
      if (pk_zone_req) zone_asked_q <= 1'b1;
      if (done_acc_seen_q && !zone_asked_q && !pk_zone_req) zone_wait_q <= zone_wait_q + 1;
      if (ctl_rb_req || zone_wait_q > ZoneWait) excused_q <= 1'b1;
    end
  end

  mgn_cycle_bound_chk #(
      .Bound  (DoneBound),
      .Waiting("mgn_det: no det_done"),
      .Since  ("the last frame")
  ) done_bounded (
      .clk_core  (clk_core),
      .core_rst_n(core_rst_n),
      .start     (last_frame_end && !done_counting && !done_ends),
      .stop      (done_ends),
      .check     (smallest && !excused_q),
      .counting  (done_counting)
  );

endmodule

bind mgn_det mgn_det_chk u_mgn_det_chk (
    .clk_core      (clk_core),
    .core_rst_n    (core_rst_n),
    .ctl_rb_req    (ctl_rb_req),
    .det_rb_ack    (det_rb_ack),
    .ctl_job_start (ctl_job_start),
    .ctl_job_abort (ctl_job_abort),
    .det_idle      (det_idle),
    .fft_out_valid (fft_out_valid),
    .fft_out_eof   (fft_out_eof),
    .accepting     (accepting),
    .det_wb_valid  (det_wb_valid),
    .det_acc_done  (det_acc_done),
    .det_done      (det_done),
    .det_dump_valid(det_dump_valid),
    .det_dump_data (det_dump_data),
    .det_dump_last (det_dump_last),
    .ctl_dump_ready(ctl_dump_ready),
    .acc_sum_en    (u_grid.acc_sum_en),
    .acc_prev_en   (u_grid.acc_prev_en),
    .scan_rd_en    (scan_rd_en),
    .prev_read     (u_grid.u_accum.op_access_r && u_grid.u_accum.is_pcdd),
    .sum_read      (u_grid.u_accum.access_4),
    .prev_write    (u_grid.u_accum.access_3 && u_grid.u_accum.is_pcdd),
    .sum_write     (u_grid.u_accum.access_7),
    .seg_read      (u_grid.u_seg.access_r),
    .seg_write     (u_grid.u_seg.access_p[9]),
    .seg_store_en  (u_grid.seg_sum_en || u_grid.seg_prev_en),
    .last_frame_end(in_last_eof),
    .pk_zone_req   (pk_zone_req),
    .cfg_point_mask(cfg_point_mask),
    .cfg_nrot      (cfg_nrot),
    .cfg_nsub      (cfg_nsub),
    .cfg_planes    (cfg_planes),
    .cfg_segments  (cfg_segments),
    .cfg_dump      (cfg_dump)
);
