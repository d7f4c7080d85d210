// Abort bound of mgn_fft against a free environment
`ifndef FFT_ABORT_BOUND
`define FFT_ABORT_BOUND 1
`endif

module mgn_fft_prog_formal (
    `include "mgn_unit_formal_ports.svh"
    input wire                wipe_blk_ready,
    input wire        [  1:0] wipe_blk_kind,
    input wire        [ 10:0] wipe_blk_pass,
    input wire        [  6:0] wipe_blk_plane,
    input wire        [  2:0] wipe_blk_sub,
    input wire                wipe_blk_last_pass,
    input wire                wipe_blk_last,
    input wire        [  5:0] wipe_blk_exp,
    input wire        [  6:0] wipe_blk_bin,
    input wire        [  7:0] wipe_blk_seg,
    input wire        [  7:0] wipe_blk_row,
    input wire                wipe_out_valid,
    input wire signed [ 15:0] wipe_out_re,
    input wire signed [ 15:0] wipe_out_im,
    input wire                det_frame_ready,
    input wire        [  7:0] icm_tone_valid,
    input wire        [255:0] icm_tone_freq,
    input wire        [ 15:0] icm_exc_half,
    input wire        [ 12:0] icm_exc_max,
    input wire        [  4:0] ctl_rpt_idx
);

  wire               fft_rb_ack;
  wire        [31:0] fft_rb_rdata;
  wire               fft_rb_err;
  wire               fft_idle;
  wire               fft_blk_take;
  wire               fft_out_valid;
  wire signed [15:0] fft_out_re;
  wire signed [15:0] fft_out_im;
  wire        [12:0] fft_out_idx;
  wire               fft_out_sof;
  wire               fft_out_eof;
  wire        [10:0] fft_out_pass;
  wire        [ 6:0] fft_out_plane;
  wire        [ 6:0] fft_out_bin;
  wire        [ 7:0] fft_out_seg;
  wire        [ 7:0] fft_out_row;
  wire signed [ 5:0] fft_out_exp;
  wire               fft_out_last_pass;
  wire               fft_out_last;
  wire        [31:0] fft_sat_count;
  wire        [63:0] fft_rpt_word;

  mgn_fft u_unit (.*);

  mgn_job_formal #(
      .ABORT_BOUND(`FFT_ABORT_BOUND)
  ) u_job (
      .*,
      .unit_idle   (fft_idle),
      .aborting    (),
      .abort_cycles()
  );

endmodule
