// Confirmation and fine frequency. Placeholder body: no job uses it, so it
// reports done with the grid and offers zero report words.
module mgn_gpc (
    input  wire          clk_core,
    input  wire          core_rst_n,
    input  wire          ctl_rb_req,
    input  wire          ctl_rb_write,
    input  wire [  11:0] ctl_rb_addr,
    input  wire [  31:0] ctl_rb_wdata,
    output reg           gpc_rb_ack,
    output wire [  31:0] gpc_rb_rdata,
    output wire          gpc_rb_err,
    input  wire          ctl_job_start,
    input  wire [1023:0] ctl_job_desc,
    input  wire [  31:0] ctl_job_seq,
    input  wire          ctl_job_abort,
    output wire          gpc_idle,
    input  wire          det_done,
    output wire          gpc_done,
    input  wire [   4:0] ctl_rpt_idx,
    output wire [  63:0] gpc_rpt_word
);

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      gpc_rb_ack <= 1'b0;
    end else begin
      gpc_rb_ack <= ctl_rb_req;
    end
  end

  assign gpc_rb_rdata = 32'd0;
  assign gpc_rb_err = gpc_rb_ack;
  assign gpc_idle = 1'b1;
  assign gpc_done = det_done;
  assign gpc_rpt_word = 64'd0;

endmodule
