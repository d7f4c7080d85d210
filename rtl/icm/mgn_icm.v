// Interference monitor. Placeholder body: reader 1 stays idle and the
// register window answers every access with an error.
module mgn_icm (
    input  wire        clk_core,
    input  wire        core_rst_n,
    input  wire        ctl_rb_req,
    input  wire        ctl_rb_write,
    input  wire [11:0] ctl_rb_addr,
    input  wire [31:0] ctl_rb_wdata,
    output reg         icm_rb_ack,
    output wire [31:0] icm_rb_rdata,
    output wire        icm_rb_err,
    output wire        icm_irq,
    output wire        icm_rd_req,
    output wire [47:0] icm_rd_tick,
    output wire [23:0] icm_rd_len,
    output wire        icm_rd_cancel,
    output wire        icm_rd_ready,
    input  wire        snap_rd1_valid,
    input  wire [ 1:0] snap_rd1_i,
    input  wire [ 1:0] snap_rd1_q,
    input  wire        snap_rd1_last,
    input  wire [ 1:0] snap_rd1_err,
    input  wire        fe_a_tap_valid,
    input  wire [ 7:0] fe_a_tap_i,
    input  wire [ 7:0] fe_a_tap_q,
    input  wire [47:0] fe_a_tap_tick,
    input  wire        fe_b_tap_valid,
    input  wire [ 7:0] fe_b_tap_i,
    input  wire [ 7:0] fe_b_tap_q,
    input  wire [47:0] fe_b_tap_tick
);

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      icm_rb_ack <= 1'b0;
    end else begin
      icm_rb_ack <= ctl_rb_req;
    end
  end

  assign icm_rb_rdata = 32'd0;
  assign icm_rb_err = icm_rb_ack;
  assign icm_irq = 1'b0;
  assign icm_rd_req = 1'b0;
  assign icm_rd_tick = 48'd0;
  assign icm_rd_len = 24'd0;
  assign icm_rd_cancel = 1'b0;
  assign icm_rd_ready = 1'b0;

endmodule
