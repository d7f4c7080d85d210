// Tracking channels. Placeholder body: the register window answers every
// access with an error and no channel runs.
module mgn_trk (
    input  wire        clk_core,
    input  wire        core_rst_n,
    input  wire        ctl_rb_req,
    input  wire        ctl_rb_write,
    input  wire [11:0] ctl_rb_addr,
    input  wire [31:0] ctl_rb_wdata,
    output reg         trk_rb_ack,
    output wire [31:0] trk_rb_rdata,
    output wire        trk_rb_err,
    output wire        trk_irq,
    input  wire        fe_a_out_valid,
    input  wire [ 7:0] fe_a_out_i,
    input  wire [ 7:0] fe_a_out_q,
    input  wire [47:0] fe_a_out_tick,
    input  wire        fe_a_out_gap,
    input  wire [ 1:0] fe_a_rate,
    input  wire        fe_b_out_valid,
    input  wire [ 7:0] fe_b_out_i,
    input  wire [ 7:0] fe_b_out_q,
    input  wire [47:0] fe_b_out_tick,
    input  wire        fe_b_out_gap,
    input  wire [ 1:0] fe_b_rate,
    output wire        trk_dump_valid,
    output wire [ 4:0] trk_dump_ch,
    output wire [ 3:0] trk_dump_gen,
    output wire [47:0] trk_dump_tick,
    output wire [ 4:0] trk_dump_ms,
    output wire [ 3:0] trk_dump_flags,
    output wire [31:0] trk_dump_e_i,
    output wire [31:0] trk_dump_e_q,
    output wire [31:0] trk_dump_p_i,
    output wire [31:0] trk_dump_p_q,
    output wire [31:0] trk_dump_l_i,
    output wire [31:0] trk_dump_l_q,
    output wire [31:0] trk_dump_carr_freq,
    output wire [31:0] trk_dump_code_freq,
    input  wire        lpa_nco_valid,
    input  wire [ 4:0] lpa_nco_ch,
    input  wire [ 3:0] lpa_nco_gen,
    input  wire [31:0] lpa_nco_carr_freq,
    input  wire [31:0] lpa_nco_code_freq,
    output wire [95:0] trk_gen,
    input  wire        lpa_gen_bump,
    input  wire [ 4:0] lpa_gen_bump_ch,
    input  wire        lpa_bitsync_valid,
    input  wire [ 4:0] lpa_bitsync_ch,
    input  wire [ 4:0] lpa_bitsync_ms,
    input  wire        lpa_ho_valid,
    input  wire [ 4:0] lpa_ho_ch,
    input  wire [47:0] lpa_ho_tick,
    input  wire [19:0] lpa_ho_chip,
    input  wire [31:0] lpa_ho_code_phase,
    input  wire [31:0] lpa_ho_code_freq,
    input  wire [31:0] lpa_ho_carr_freq,
    input  wire [31:0] lpa_ho_carr_phase,
    output wire        trk_ho_ack,
    output wire [ 1:0] trk_ho_err,
    input  wire [47:0] lpa_epoch_tick,
    input  wire        lpa_epoch_arm,
    output wire        trk_epoch_done
);

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      trk_rb_ack <= 1'b0;
    end else begin
      trk_rb_ack <= ctl_rb_req;
    end
  end

  assign trk_rb_rdata = 32'd0;
  assign trk_rb_err = trk_rb_ack;
  assign trk_irq = 1'b0;
  assign trk_dump_valid = 1'b0;
  assign trk_dump_ch = 5'd0;
  assign trk_dump_gen = 4'd0;
  assign trk_dump_tick = 48'd0;
  assign trk_dump_ms = 5'd0;
  assign trk_dump_flags = 4'd0;
  assign trk_dump_e_i = 32'd0;
  assign trk_dump_e_q = 32'd0;
  assign trk_dump_p_i = 32'd0;
  assign trk_dump_p_q = 32'd0;
  assign trk_dump_l_i = 32'd0;
  assign trk_dump_l_q = 32'd0;
  assign trk_dump_carr_freq = 32'd0;
  assign trk_dump_code_freq = 32'd0;
  assign trk_gen = 96'd0;
  assign trk_ho_ack = lpa_ho_valid;
  assign trk_ho_err = {1'b0, lpa_ho_valid};
  assign trk_epoch_done = 1'b0;

endmodule
