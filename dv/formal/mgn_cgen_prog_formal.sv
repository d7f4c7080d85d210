// Abort bound of mgn_cgen against a free environment
`ifndef CGEN_ABORT_BOUND
`define CGEN_ABORT_BOUND 0
`endif

module mgn_cgen_prog_formal (
    input wire          clk_core,
    input wire          core_rst_n,
    input wire          ctl_rb_req,
    input wire          ctl_rb_write,
    input wire [  11:0] ctl_rb_addr,
    input wire [  31:0] ctl_rb_wdata,
    input wire          ctl_job_start,
    input wire [1023:0] ctl_job_desc,
    input wire          ctl_job_abort,
    input wire          wipe_gen_load,
    input wire [  19:0] wipe_gen_chip,
    input wire          wipe_gen_step,
    input wire          wipe_gen_mark,
    input wire          wipe_gen_restore
);

  localparam integer ABORT_BOUND = `CGEN_ABORT_BOUND;

  wire        cgen_rb_ack;
  wire [31:0] cgen_rb_rdata;
  wire        cgen_rb_err;
  wire        cgen_acq_ready;
  wire        cgen_acq_chip;
  wire        cgen_acq_ovl;
  wire        cgen_acq_slot;
  wire        cgen_idle;

  mgn_cgen u_unit (
      .clk_core        (clk_core),
      .core_rst_n      (core_rst_n),
      .ctl_rb_req      (ctl_rb_req),
      .ctl_rb_write    (ctl_rb_write),
      .ctl_rb_addr     (ctl_rb_addr),
      .ctl_rb_wdata    (ctl_rb_wdata),
      .cgen_rb_ack     (cgen_rb_ack),
      .cgen_rb_rdata   (cgen_rb_rdata),
      .cgen_rb_err     (cgen_rb_err),
      .ctl_job_start   (ctl_job_start),
      .ctl_job_desc    (ctl_job_desc),
      .ctl_job_abort   (ctl_job_abort),
      .wipe_gen_load   (wipe_gen_load),
      .wipe_gen_chip   (wipe_gen_chip),
      .wipe_gen_step   (wipe_gen_step),
      .wipe_gen_mark   (wipe_gen_mark),
      .wipe_gen_restore(wipe_gen_restore),
      .cgen_acq_ready  (cgen_acq_ready),
      .cgen_acq_chip   (cgen_acq_chip),
      .cgen_acq_ovl    (cgen_acq_ovl),
      .cgen_acq_slot   (cgen_acq_slot),
      .cgen_idle       (cgen_idle)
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
    if (!cgen_idle) assume (!ctl_job_start);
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
    end else if (ctl_job_start || cgen_idle) begin
      aborting_q <= 1'b0;
    end else if (aborting_q) begin
      abort_cycles_q <= abort_cycles_q + 8'd1;
    end
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
`ifdef CGEN_ABORT
      abort_bounded : assert (!aborting_q || abort_cycles_q <= ABORT_BOUND);
`endif
    end
  end

endmodule
