// Abort and done bounds of mgn_det against a free environment
`ifndef DET_DONE_BOUND
`define DET_DONE_BOUND 4095
`endif
`ifndef DET_ABORT_BOUND
`define DET_ABORT_BOUND 9
`endif

module mgn_det_prog_formal (
    `include "mgn_unit_formal_ports.svh"
    input wire          fft_out_valid,
    input wire [  15:0] fft_out_re,
    input wire [  15:0] fft_out_im,
    input wire [  12:0] fft_out_idx,
    input wire          fft_out_sof,
    input wire          fft_out_eof,
    input wire [  10:0] fft_out_pass,
    input wire [   6:0] fft_out_plane,
    input wire [   6:0] fft_out_bin,
    input wire [   7:0] fft_out_seg,
    input wire [   7:0] fft_out_row,
    input wire [   5:0] fft_out_exp,
    input wire          fft_out_last_pass,
    input wire          fft_out_last,
    input wire          pk_zone_req,
    input wire          pk_zone_none,
    input wire [   6:0] pk_zone_plane,
    input wire [   6:0] pk_zone_bin,
    input wire [  13:0] pk_zone_point,
    input wire          ctl_dump_ready,
    input wire [1727:0] gpc_cand_table,
    input wire [ 479:0] pk_peak_list,
    input wire          gpc_tap_ready
);

  `include "mgn_defs.vh"

  wire          det_rb_ack;
  wire [  31:0] det_rb_rdata;
  wire          det_rb_err;
  wire          det_idle;
  wire          det_frame_ready;
  wire          det_wb_valid;
  wire [  31:0] det_wb_value;
  wire [  13:0] det_wb_point;
  wire [   6:0] det_wb_bin;
  wire [   6:0] det_wb_plane;
  wire          det_wb_final;
  wire          det_wb_eof;
  wire          det_acc_done;
  wire [  15:0] det_passes_done;
  wire          det_zone_valid;
  wire [  31:0] det_zone_value;
  wire          det_dump_valid;
  wire [  63:0] det_dump_data;
  wire          det_dump_last;
  wire          det_done;
  wire [  31:0] det_sat_count;
  wire [1727:0] det_tap_cands;
  wire          det_tap_valid;
  wire [   5:0] det_tap_cand;
  wire [   3:0] det_tap_pass;
  wire [  15:0] det_tap_re;
  wire [  15:0] det_tap_im;
  wire          det_tap_ctr_valid;
  wire [   5:0] det_tap_ctr_cand;
  wire          det_tap_lo_valid;
  wire [   5:0] det_tap_lo_cand;
  wire          det_tap_hi_valid;
  wire [   5:0] det_tap_hi_cand;
  wire [  31:0] det_tap_stat;

  mgn_det u_unit (.*);

  wire aborting;
  wire [7:0] abort_cycles;

  // the done runs leave the abort bound out
  mgn_job_formal #(
`ifdef DET_DONE
      .ABORT_CHECKED(0),
`endif
      .ABORT_BOUND  (`DET_ABORT_BOUND)
  ) u_job (
      .*,
      .unit_idle(det_idle)
  );

  // A register write may start a debug read of the grid whenever the scan is
  // idle, which keeps the unit busy for three cycles. We leave it out while
  // an abort is pending.
  always @(*) begin
    if (aborting) assume (!ctl_rb_req);
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      // FIFO levels, which induction does not see on its own
      inv_dump_fifo : assert (u_unit.u_scan.u_dump_fifo.fifo_count_q <= 4'd8);

      // after an abort the scan only drains its dump FIFO, one word a cycle
      inv_abort_quiet :
      assert (!aborting || (u_unit.state == 3'd0 && u_unit.u_scan.state == 3'd0 &&
                            !u_unit.u_scan.issue_1 && !u_unit.u_scan.issue_2 &&
                            !u_unit.u_scan.issue_3 && !u_unit.u_scan.debug_1 &&
                            !u_unit.u_scan.debug_2 && !u_unit.u_scan.debug_3));
      inv_abort_drain :
      assert (!aborting || !u_unit.u_scan.draining ||
              abort_cycles + u_unit.u_scan.u_dump_fifo.fifo_count_q <= 8'd8);
    end
  end

`ifdef DET_DONE
  // One job at a time, at the smallest grid: N = 256, one rotation, one
  // sub-offset, one plane, no segments and no dump. Nothing arrives from
  // the transform after the last frame, and the peak search asks for its
  // zone within 6 cycles of det_acc_done, as mgn_pk does.
  wire [31:0] desc_ctrl = ctl_job_desc[32*MGN_DW_CTRL+:32];
  wire [31:0] desc_grid = ctl_job_desc[32*MGN_DW_GRID+:32];
  wire last_frame_end = fft_out_valid && fft_out_eof && fft_out_last;

  reg job_live_q;
  reg acc_seen_q;
  reg zone_asked_q;
  reg [2:0] zone_wait_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      job_live_q   <= 1'b0;
      acc_seen_q   <= 1'b0;
      zone_asked_q <= 1'b0;
      zone_wait_q  <= 3'd0;
    end else if (ctl_job_start) begin
      job_live_q   <= 1'b1;
      acc_seen_q   <= 1'b0;
      zone_asked_q <= 1'b0;
      zone_wait_q  <= 3'd0;
    end else if (ctl_job_abort || det_done) begin
      job_live_q <= 1'b0;
    end else begin
      if (det_acc_done) acc_seen_q <= 1'b1;
      if (pk_zone_req) zone_asked_q <= 1'b1;
      if (acc_seen_q && !zone_asked_q) zone_wait_q <= zone_wait_q + 3'd1;
    end
  end

  // cycles from the end of the last frame to det_done
  wire last_seen;

  mgn_bound_formal #(
      .BOUND  (`DET_DONE_BOUND),
      .COUNT_W(13)
  ) u_done (
      .clk_core    (clk_core),
      .core_rst_n  (core_rst_n),
      .phase_clear (ctl_job_start),
      .phase_end   (ctl_job_abort || det_done),
      .phase_begin (last_frame_end),
      .phase_on    (last_seen),
      .phase_cycles()
  );

  always @(*) begin
    if (job_live_q) assume (!ctl_job_start);
    if (!job_live_q || last_seen) assume (!fft_out_valid);
    if (!acc_seen_q || zone_asked_q) assume (!pk_zone_req);
    if (acc_seen_q && !zone_asked_q && zone_wait_q == 3'd6) assume (pk_zone_req);
    assume (!ctl_rb_req);
    if (ctl_job_start) begin
      assume (desc_ctrl[MGN_CTRL_LOG2N_LSB+:4] == 4'd8 && !desc_ctrl[MGN_CTRL_DUMP]);
      assume (desc_ctrl[MGN_CTRL_SEGMENTS_LSB+:MGN_SEG_W] == 0);
      assume (desc_grid[MGN_GRID_NROT_LSB+:8] == 8'd1 && desc_grid[MGN_GRID_NSUB_LSB+:4] == 4'd1);
      assume (desc_grid[MGN_GRID_PLANES_LSB+:7] == 7'd1);
    end
  end
`endif

endmodule
