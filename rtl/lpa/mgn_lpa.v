// Loop assist. Placeholder body: the register window answers every access
// with an error and no loop runs.
module mgn_lpa (
    input  wire          clk_core,
    input  wire          core_rst_n,
    input  wire          ctl_rb_req,
    input  wire          ctl_rb_write,
    input  wire [  11:0] ctl_rb_addr,
    input  wire [  31:0] ctl_rb_wdata,
    output reg           lpa_rb_ack,
    output wire [  31:0] lpa_rb_rdata,
    output wire          lpa_rb_err,
    output wire          lpa_irq,
    input  wire [  47:0] fe_tick,
    input  wire          fe_evt_gap_a,
    input  wire          fe_evt_gap_b,
    input  wire          ctl_job_start,
    input  wire [1023:0] ctl_job_desc,
    input  wire [  31:0] ctl_job_seq,
    input  wire          ctl_rpt_tap_valid,
    input  wire [   4:0] ctl_rpt_tap_idx,
    input  wire [  63:0] ctl_rpt_tap_word,
    input  wire          trk_dump_valid,
    input  wire [   4:0] trk_dump_ch,
    input  wire [   3:0] trk_dump_gen,
    input  wire [  47:0] trk_dump_tick,
    input  wire [   4:0] trk_dump_ms,
    input  wire [   3:0] trk_dump_flags,
    input  wire [  31:0] trk_dump_e_i,
    input  wire [  31:0] trk_dump_e_q,
    input  wire [  31:0] trk_dump_p_i,
    input  wire [  31:0] trk_dump_p_q,
    input  wire [  31:0] trk_dump_l_i,
    input  wire [  31:0] trk_dump_l_q,
    input  wire [  31:0] trk_dump_carr_freq,
    input  wire [  31:0] trk_dump_code_freq,
    output wire          lpa_nco_valid,
    output wire [   4:0] lpa_nco_ch,
    output wire [   3:0] lpa_nco_gen,
    output wire [  31:0] lpa_nco_carr_freq,
    output wire [  31:0] lpa_nco_code_freq,
    input  wire [  95:0] trk_gen,
    output wire          lpa_gen_bump,
    output wire [   4:0] lpa_gen_bump_ch,
    output wire          lpa_bitsync_valid,
    output wire [   4:0] lpa_bitsync_ch,
    output wire [   4:0] lpa_bitsync_ms,
    output wire          lpa_ho_valid,
    output wire [   4:0] lpa_ho_ch,
    output wire [  47:0] lpa_ho_tick,
    output wire [  19:0] lpa_ho_chip,
    output wire [  31:0] lpa_ho_code_phase,
    output wire [  31:0] lpa_ho_code_freq,
    output wire [  31:0] lpa_ho_carr_freq,
    output wire [  31:0] lpa_ho_carr_phase,
    input  wire          trk_ho_ack,
    input  wire [   1:0] trk_ho_err,
    output wire [  47:0] lpa_epoch_tick,
    output wire          lpa_epoch_arm,
    input  wire          trk_epoch_done
);

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      lpa_rb_ack <= 1'b0;
    end else begin
      lpa_rb_ack <= ctl_rb_req;
    end
  end

  assign lpa_rb_rdata = 32'd0;
  assign lpa_rb_err = lpa_rb_ack;
  assign lpa_irq = 1'b0;
  assign lpa_nco_valid = 1'b0;
  assign lpa_nco_ch = 5'd0;
  assign lpa_nco_gen = 4'd0;
  assign lpa_nco_carr_freq = 32'd0;
  assign lpa_nco_code_freq = 32'd0;
  assign lpa_gen_bump = 1'b0;
  assign lpa_gen_bump_ch = 5'd0;
  assign lpa_bitsync_valid = 1'b0;
  assign lpa_bitsync_ch = 5'd0;
  assign lpa_bitsync_ms = 5'd0;
  assign lpa_ho_valid = 1'b0;
  assign lpa_ho_ch = 5'd0;
  assign lpa_ho_tick = 48'd0;
  assign lpa_ho_chip = 20'd0;
  assign lpa_ho_code_phase = 32'd0;
  assign lpa_ho_code_freq = 32'd0;
  assign lpa_ho_carr_freq = 32'd0;
  assign lpa_ho_carr_phase = 32'd0;
  assign lpa_epoch_tick = 48'd0;
  assign lpa_epoch_arm = 1'b0;

endmodule
