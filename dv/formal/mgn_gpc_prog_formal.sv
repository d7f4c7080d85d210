// Abort and done bounds of mgn_gpc against a free environment
`ifndef GPC_DONE_BOUND
`define GPC_DONE_BOUND 4095
`endif
`ifndef GPC_ABORT_BOUND
`define GPC_ABORT_BOUND 6
`endif

module mgn_gpc_prog_formal (
    `include "mgn_unit_formal_ports.svh"
    input wire [  31:0] ctl_job_seq,
    input wire          det_done,
    input wire [1727:0] det_tap_cands,
    input wire          det_tap_valid,
    input wire [   5:0] det_tap_cand,
    input wire [   3:0] det_tap_pass,
    input wire [  15:0] det_tap_re,
    input wire [  15:0] det_tap_im,
    input wire          det_tap_ctr_valid,
    input wire [   5:0] det_tap_ctr_cand,
    input wire          det_tap_lo_valid,
    input wire [   5:0] det_tap_lo_cand,
    input wire          det_tap_hi_valid,
    input wire [   5:0] det_tap_hi_cand,
    input wire [  31:0] det_tap_stat,
    input wire [   4:0] ctl_rpt_idx
);

  `include "mgn_defs.vh"

  wire          gpc_rb_ack;
  wire [  31:0] gpc_rb_rdata;
  wire          gpc_rb_err;
  wire          gpc_idle;
  wire          gpc_done;
  wire [1727:0] gpc_cand_table;
  wire          gpc_tap_ready;
  wire [  63:0] gpc_rpt_word;

  mgn_gpc u_unit (.*);

  // the done runs leave the abort bound out
  mgn_job_formal #(
`ifdef GPC_DONE
      .ABORT_CHECKED(0),
`endif
      .ABORT_BOUND  (`GPC_ABORT_BOUND)
  ) u_job (
      .*,
      .unit_idle   (gpc_idle),
      .aborting    (),
      .abort_cycles()
  );

`ifdef GPC_DONE
  // One job at a time, one det_done per job, no taps after it. The job is the smallest the
  // descriptor allows: GPCDD with M = 2 and one candidate, or any detector
  // without confirmation in the follow run.
  wire [2:0] desc_detector = ctl_job_desc[32*MGN_DW_CTRL+MGN_CTRL_DET_LSB+:3];
  wire [4:0] desc_m = ctl_job_desc[32*MGN_DW_PASS+MGN_PASS_GPC_M_LSB+:5];
  wire [6:0] desc_cand_n = ctl_job_desc[32*MGN_DW_THRESH+MGN_THRESH_CAND_N_LSB+:7];

  reg job_live_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) job_live_q <= 1'b0;
    else if (ctl_job_start) job_live_q <= 1'b1;
    else if (ctl_job_abort || gpc_done) job_live_q <= 1'b0;
  end

  // cycles from det_done to gpc_done
  wire det_seen;
  wire [12:0] done_cycles;

  mgn_bound_formal #(
      .BOUND  (`GPC_DONE_BOUND),
      .COUNT_W(13)
  ) u_done (
      .clk_core    (clk_core),
      .core_rst_n  (core_rst_n),
      .phase_clear (ctl_job_start),
      .phase_end   (ctl_job_abort || gpc_done),
      .phase_begin (det_done),
      .phase_on    (det_seen),
      .phase_cycles(done_cycles)
  );

  always @(*) begin
    if (!job_live_q || det_seen) assume (!det_done && !det_tap_valid);
    if (job_live_q) assume (!ctl_job_start);
    if (ctl_job_start) begin
`ifdef GPC_FOLLOW
      assume (desc_detector != MGN_DET_GPCDD && desc_detector != MGN_DET_MCDD);
`else
      assume (desc_detector == MGN_DET_GPCDD && desc_m == 5'd2 && desc_cand_n == 7'd1);
`endif
    end
  end

`ifdef GPC_FOLLOW
  always @(posedge clk_core) begin
    if (core_rst_n) begin
      inv_follow_wait :
      assert (!job_live_q || det_seen ||
              (u_unit.state == 3'd1 && u_unit.follow_done == 2'd0 && !gpc_done));
      inv_follow_seen :
      assert (!det_seen || done_cycles != 13'd0 ||
              (u_unit.state == 3'd1 && u_unit.follow_done == 2'd1));
      inv_follow_done : assert (!det_seen || done_cycles != 13'd1 || gpc_done);
    end
  end
`endif
`endif

endmodule
