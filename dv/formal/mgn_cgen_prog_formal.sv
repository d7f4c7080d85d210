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

  wire        cgen_rb_ack;
  wire [31:0] cgen_rb_rdata;
  wire        cgen_rb_err;
  wire        cgen_acq_ready;
  wire        cgen_acq_chip;
  wire        cgen_acq_ovl;
  wire        cgen_acq_slot;
  wire        cgen_idle;

  mgn_cgen u_unit (.*);

  mgn_job_formal #(
      .ABORT_BOUND(`CGEN_ABORT_BOUND)
  ) u_job (
      .*,
      .unit_idle   (cgen_idle),
      .aborting    (),
      .abort_cycles()
  );

endmodule
