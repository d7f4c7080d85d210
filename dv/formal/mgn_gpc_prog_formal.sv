// Abort and done bounds of mgn_gpc against a free environment
`ifndef GPC_DONE_BOUND
`define GPC_DONE_BOUND 4095
`endif
`ifndef GPC_ABORT_BOUND
`define GPC_ABORT_BOUND 6
`endif

module mgn_gpc_prog_formal (
    input wire          clk_core,
    input wire          core_rst_n,
    input wire          ctl_rb_req,
    input wire          ctl_rb_write,
    input wire [  11:0] ctl_rb_addr,
    input wire [  31:0] ctl_rb_wdata,
    input wire          ctl_job_start,
    input wire [1023:0] ctl_job_desc,
    input wire [  31:0] ctl_job_seq,
    input wire          ctl_job_abort,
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

  localparam integer ABORT_BOUND = `GPC_ABORT_BOUND;

  wire          gpc_rb_ack;
  wire [  31:0] gpc_rb_rdata;
  wire          gpc_rb_err;
  wire          gpc_idle;
  wire          gpc_done;
  wire [1727:0] gpc_cand_table;
  wire          gpc_tap_ready;
  wire [  63:0] gpc_rpt_word;

  mgn_gpc u_unit (
      .clk_core         (clk_core),
      .core_rst_n       (core_rst_n),
      .ctl_rb_req       (ctl_rb_req),
      .ctl_rb_write     (ctl_rb_write),
      .ctl_rb_addr      (ctl_rb_addr),
      .ctl_rb_wdata     (ctl_rb_wdata),
      .gpc_rb_ack       (gpc_rb_ack),
      .gpc_rb_rdata     (gpc_rb_rdata),
      .gpc_rb_err       (gpc_rb_err),
      .ctl_job_start    (ctl_job_start),
      .ctl_job_desc     (ctl_job_desc),
      .ctl_job_seq      (ctl_job_seq),
      .ctl_job_abort    (ctl_job_abort),
      .gpc_idle         (gpc_idle),
      .det_done         (det_done),
      .gpc_done         (gpc_done),
      .gpc_cand_table   (gpc_cand_table),
      .det_tap_cands    (det_tap_cands),
      .det_tap_valid    (det_tap_valid),
      .det_tap_cand     (det_tap_cand),
      .det_tap_pass     (det_tap_pass),
      .det_tap_re       (det_tap_re),
      .det_tap_im       (det_tap_im),
      .det_tap_ctr_valid(det_tap_ctr_valid),
      .det_tap_ctr_cand (det_tap_ctr_cand),
      .det_tap_lo_valid (det_tap_lo_valid),
      .det_tap_lo_cand  (det_tap_lo_cand),
      .det_tap_hi_valid (det_tap_hi_valid),
      .det_tap_hi_cand  (det_tap_hi_cand),
      .det_tap_stat     (det_tap_stat),
      .gpc_tap_ready    (gpc_tap_ready),
      .ctl_rpt_idx      (ctl_rpt_idx),
      .gpc_rpt_word     (gpc_rpt_word)
  );

  // reset in the first cycle only
  reg formal_init_q = 1'b1;

  always @(posedge clk_core) formal_init_q <= 1'b0;

  always @(*) begin
    assume (core_rst_n == !formal_init_q);
  end

  // The control unit starts a job only when every unit is idle, and never
  // starts and aborts in one cycle.
  always @(*) begin
    if (!gpc_idle) assume (!ctl_job_start);
    assume (!(ctl_job_start && ctl_job_abort));
  end

  // cycles from an abort to the idle flag
  reg aborting_q;
  reg [7:0] abort_cycles_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      aborting_q     <= 1'b0;
      abort_cycles_q <= 8'd0;
    end else if (ctl_job_abort) begin
      aborting_q     <= 1'b1;
      abort_cycles_q <= 8'd0;
    end else if (ctl_job_start || gpc_idle) begin
      aborting_q <= 1'b0;
    end else if (aborting_q) begin
      abort_cycles_q <= abort_cycles_q + 8'd1;
    end
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
`ifdef GPC_ABORT
      abort_bounded : assert (!aborting_q || abort_cycles_q <= ABORT_BOUND);
`endif
    end
  end

`ifdef GPC_DONE
  // One job at a time, one det_done per job, no taps after it. The job is the smallest the
  // descriptor allows: GPCDD with M = 2 and one candidate, or any detector
  // without confirmation in the follow run.
  localparam integer DONE_BOUND = `GPC_DONE_BOUND;

  wire [2:0] desc_detector = ctl_job_desc[32*MGN_DW_CTRL+MGN_CTRL_DET_LSB+:3];
  wire [4:0] desc_m = ctl_job_desc[32*MGN_DW_PASS+MGN_PASS_GPC_M_LSB+:5];
  wire [6:0] desc_cand_n = ctl_job_desc[32*MGN_DW_THRESH+MGN_THRESH_CAND_N_LSB+:7];

  reg job_live_q;
  reg det_seen_q;
  reg [12:0] done_cycles_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      job_live_q    <= 1'b0;
      det_seen_q    <= 1'b0;
      done_cycles_q <= 13'd0;
    end else if (ctl_job_start) begin
      job_live_q    <= 1'b1;
      det_seen_q    <= 1'b0;
      done_cycles_q <= 13'd0;
    end else if (ctl_job_abort || gpc_done) begin
      job_live_q <= 1'b0;
      det_seen_q <= 1'b0;
    end else begin
      if (det_done) begin
        det_seen_q    <= 1'b1;
        done_cycles_q <= 13'd0;
      end else if (det_seen_q) begin
        done_cycles_q <= done_cycles_q + 13'd1;
      end
    end
  end

  always @(*) begin
    if (!job_live_q || det_seen_q) assume (!det_done && !det_tap_valid);
    if (job_live_q) assume (!ctl_job_start);
    if (ctl_job_start) begin
`ifdef GPC_FOLLOW
      assume (desc_detector != MGN_DET_GPCDD && desc_detector != MGN_DET_MCDD);
`else
      assume (desc_detector == MGN_DET_GPCDD && desc_m == 5'd2 && desc_cand_n == 7'd1);
`endif
    end
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      done_bounded : assert (!det_seen_q || done_cycles_q <= DONE_BOUND);
`ifdef GPC_FOLLOW
      inv_follow_wait :
      assert (!job_live_q || det_seen_q ||
              (u_unit.state == 3'd1 && u_unit.follow_done == 2'd0 && !gpc_done));
      inv_follow_seen :
      assert (!det_seen_q || done_cycles_q != 13'd0 ||
              (u_unit.state == 3'd1 && u_unit.follow_done == 2'd1));
      inv_follow_done : assert (!det_seen_q || done_cycles_q != 13'd1 || gpc_done);
`endif
    end
  end
`endif

endmodule
