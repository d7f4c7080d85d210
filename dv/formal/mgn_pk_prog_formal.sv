// Abort and done bounds of mgn_pk against a free environment
`ifndef PK_DONE_BOUND
`define PK_DONE_BOUND 255
`endif
`ifndef PK_ABORT_BOUND
`define PK_ABORT_BOUND 0
`endif

module mgn_pk_prog_formal (
    `include "mgn_unit_formal_ports.svh"
    input wire        det_wb_valid,
    input wire [31:0] det_wb_value,
    input wire [12:0] det_wb_point,
    input wire [ 6:0] det_wb_bin,
    input wire [ 6:0] det_wb_plane,
    input wire        det_wb_final,
    input wire        det_wb_eof,
    input wire        det_acc_done,
    input wire [15:0] det_passes_done,
    input wire        det_zone_valid,
    input wire [31:0] det_zone_value,
    input wire        det_done,
    input wire [31:0] det_sat_count,
    input wire [31:0] fft_sat_count,
    input wire [ 4:0] ctl_rpt_idx
);

  wire         pk_rb_ack;
  wire [ 31:0] pk_rb_rdata;
  wire         pk_rb_err;
  wire         pk_idle;
  wire         pk_zone_req;
  wire         pk_zone_none;
  wire [  6:0] pk_zone_plane;
  wire [  6:0] pk_zone_bin;
  wire [ 12:0] pk_zone_point;
  wire         pk_done;
  wire [ 63:0] pk_rpt_word;
  wire [479:0] pk_peak_list;

  mgn_pk u_unit (.*);

  // the done runs leave the abort bound out
  mgn_job_formal #(
`ifdef PK_DONE
      .ABORT_CHECKED(0),
`endif
      .ABORT_BOUND  (`PK_ABORT_BOUND)
  ) u_job (
      .*,
      .unit_idle   (pk_idle),
      .aborting    (),
      .abort_cycles()
  );

`ifdef PK_DONE
  // The detector raises det_acc_done before det_done, each once per job.
  reg job_live_q;
  reg acc_seen_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      job_live_q <= 1'b0;
      acc_seen_q <= 1'b0;
    end else if (ctl_job_start) begin
      job_live_q <= 1'b1;
      acc_seen_q <= 1'b0;
    end else if (ctl_job_abort || pk_done) begin
      job_live_q <= 1'b0;
    end else if (det_acc_done) begin
      acc_seen_q <= 1'b1;
    end
  end

  // cycles from det_done to pk_done
  wire det_seen;

  mgn_bound_formal #(
      .BOUND  (`PK_DONE_BOUND),
      .COUNT_W(9)
  ) u_done (
      .clk_core    (clk_core),
      .core_rst_n  (core_rst_n),
      .phase_clear (ctl_job_start),
      .phase_end   (ctl_job_abort || pk_done),
      .phase_begin (det_done),
      .phase_on    (det_seen),
      .phase_cycles()
  );

  always @(*) begin
    if (!job_live_q || acc_seen_q) assume (!det_acc_done);
    if (!job_live_q || !acc_seen_q || det_seen) assume (!det_done);
  end
`endif

endmodule
