// Abort bound of mgn_cgen against a free environment
`ifndef CGEN_ABORT_BOUND
`define CGEN_ABORT_BOUND 0
`endif

module mgn_cgen_prog_formal (
    `include "mgn_unit_formal_ports.svh"
    input wire        wipe_gen_load,
    input wire [19:0] wipe_gen_chip,
    input wire        wipe_gen_step,
    input wire        wipe_gen_mark,
    input wire        wipe_gen_restore,
    input wire [  7:0] trk_mem_req,
    input wire [103:0] trk_mem_addr,
    input wire [  7:0] trk_mem_seek,
    input wire [ 63:0] trk_mem_age
);

  wire        cgen_rb_ack;
  wire [31:0] cgen_rb_rdata;
  wire        cgen_rb_err;
  wire        cgen_acq_ready;
  wire        cgen_acq_chip;
  wire        cgen_acq_ovl;
  wire        cgen_acq_slot;
  wire        cgen_idle;
  wire [ 7:0] cgen_mem_gnt;
  wire [ 7:0] cgen_mem_rvalid;
  wire [31:0] cgen_mem_rdata;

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
