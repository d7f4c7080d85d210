// Abort bound of mgn_wipe against a free environment
`ifndef WIPE_ABORT_BOUND
`define WIPE_ABORT_BOUND 8
`endif

module mgn_wipe_prog_formal (
    input wire          clk_core,
    input wire          core_rst_n,
    input wire          ctl_rb_req,
    input wire          ctl_rb_write,
    input wire [  11:0] ctl_rb_addr,
    input wire [  31:0] ctl_rb_wdata,
    input wire          ctl_job_start,
    input wire [1023:0] ctl_job_desc,
    input wire          ctl_job_abort,
    input wire          snap_rd0_valid,
    input wire [   1:0] snap_rd0_i,
    input wire [   1:0] snap_rd0_q,
    input wire          snap_rd0_last,
    input wire [   1:0] snap_rd0_err,
    input wire          cgen_acq_ready,
    input wire          cgen_acq_chip,
    input wire          cgen_acq_slot,
    input wire          fft_blk_take
);

  localparam integer ABORT_BOUND = `WIPE_ABORT_BOUND;

  wire        wipe_rb_ack;
  wire [31:0] wipe_rb_rdata;
  wire        wipe_rb_err;
  wire        wipe_idle;
  wire [ 1:0] wipe_job_err;
  wire        wipe_rd_req;
  wire [47:0] wipe_rd_tick;
  wire [23:0] wipe_rd_len;
  wire        wipe_rd_cancel;
  wire        wipe_rd_ready;
  wire        wipe_gen_load;
  wire [19:0] wipe_gen_chip;
  wire        wipe_gen_step;
  wire        wipe_gen_mark;
  wire        wipe_gen_restore;
  wire        wipe_blk_ready;
  wire [ 1:0] wipe_blk_kind;
  wire [10:0] wipe_blk_pass;
  wire [ 6:0] wipe_blk_plane;
  wire [ 2:0] wipe_blk_sub;
  wire [ 6:0] wipe_blk_bin;
  wire [ 7:0] wipe_blk_seg;
  wire [ 7:0] wipe_blk_row;
  wire        wipe_blk_last_pass;
  wire        wipe_blk_last;
  wire [ 5:0] wipe_blk_exp;
  wire        wipe_out_valid;
  wire [15:0] wipe_out_re;
  wire [15:0] wipe_out_im;

  mgn_wipe u_unit (
      .clk_core          (clk_core),
      .core_rst_n        (core_rst_n),
      .ctl_rb_req        (ctl_rb_req),
      .ctl_rb_write      (ctl_rb_write),
      .ctl_rb_addr       (ctl_rb_addr),
      .ctl_rb_wdata      (ctl_rb_wdata),
      .wipe_rb_ack       (wipe_rb_ack),
      .wipe_rb_rdata     (wipe_rb_rdata),
      .wipe_rb_err       (wipe_rb_err),
      .ctl_job_start     (ctl_job_start),
      .ctl_job_desc      (ctl_job_desc),
      .ctl_job_abort     (ctl_job_abort),
      .wipe_idle         (wipe_idle),
      .wipe_job_err      (wipe_job_err),
      .wipe_rd_req       (wipe_rd_req),
      .wipe_rd_tick      (wipe_rd_tick),
      .wipe_rd_len       (wipe_rd_len),
      .wipe_rd_cancel    (wipe_rd_cancel),
      .snap_rd0_valid    (snap_rd0_valid),
      .wipe_rd_ready     (wipe_rd_ready),
      .snap_rd0_i        (snap_rd0_i),
      .snap_rd0_q        (snap_rd0_q),
      .snap_rd0_last     (snap_rd0_last),
      .snap_rd0_err      (snap_rd0_err),
      .wipe_gen_load     (wipe_gen_load),
      .wipe_gen_chip     (wipe_gen_chip),
      .wipe_gen_step     (wipe_gen_step),
      .wipe_gen_mark     (wipe_gen_mark),
      .wipe_gen_restore  (wipe_gen_restore),
      .cgen_acq_ready    (cgen_acq_ready),
      .cgen_acq_chip     (cgen_acq_chip),
      .cgen_acq_slot     (cgen_acq_slot),
      .wipe_blk_ready    (wipe_blk_ready),
      .wipe_blk_kind     (wipe_blk_kind),
      .wipe_blk_pass     (wipe_blk_pass),
      .wipe_blk_plane    (wipe_blk_plane),
      .wipe_blk_sub      (wipe_blk_sub),
      .wipe_blk_bin      (wipe_blk_bin),
      .wipe_blk_seg      (wipe_blk_seg),
      .wipe_blk_row      (wipe_blk_row),
      .wipe_blk_last_pass(wipe_blk_last_pass),
      .wipe_blk_last     (wipe_blk_last),
      .wipe_blk_exp      (wipe_blk_exp),
      .fft_blk_take      (fft_blk_take),
      .wipe_out_valid    (wipe_out_valid),
      .wipe_out_re       (wipe_out_re),
      .wipe_out_im       (wipe_out_im)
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
    if (!wipe_idle) assume (!ctl_job_start);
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
    end else if (ctl_job_start || wipe_idle) begin
      aborting_q <= 1'b0;
    end else if (aborting_q) begin
      abort_cycles_q <= abort_cycles_q + 8'd1;
    end
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
`ifdef WIPE_ABORT
      abort_bounded : assert (!aborting_q || abort_cycles_q <= ABORT_BOUND);
`endif

      // FIFO levels, which induction does not see on its own
      inv_update_queue : assert (u_unit.u_fill.u_update.u_queue.fifo_count_q <= 4'd8);
    end
  end

endmodule
