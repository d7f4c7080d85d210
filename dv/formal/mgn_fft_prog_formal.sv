// Abort bound of mgn_fft against a free environment
`ifndef FFT_ABORT_BOUND
`define FFT_ABORT_BOUND 1
`endif

module mgn_fft_prog_formal (
    input wire          clk_core,
    input wire          core_rst_n,
    input wire          ctl_rb_req,
    input wire          ctl_rb_write,
    input wire [  11:0] ctl_rb_addr,
    input wire [  31:0] ctl_rb_wdata,
    input wire          ctl_job_start,
    input wire [1023:0] ctl_job_desc,
    input wire          ctl_job_abort,
    input wire          wipe_blk_ready,
    input wire [   1:0] wipe_blk_kind,
    input wire [  10:0] wipe_blk_pass,
    input wire [   6:0] wipe_blk_plane,
    input wire [   2:0] wipe_blk_sub,
    input wire          wipe_blk_last_pass,
    input wire          wipe_blk_last,
    input wire [   5:0] wipe_blk_exp,
    input wire [   6:0] wipe_blk_bin,
    input wire [   7:0] wipe_blk_seg,
    input wire [   7:0] wipe_blk_row,
    input wire          wipe_out_valid,
    input wire [  15:0] wipe_out_re,
    input wire [  15:0] wipe_out_im,
    input wire          det_frame_ready,
    input wire [   7:0] icm_tone_valid,
    input wire [ 255:0] icm_tone_freq,
    input wire [  15:0] icm_exc_half,
    input wire [  12:0] icm_exc_max,
    input wire [   4:0] ctl_rpt_idx
);

  localparam integer ABORT_BOUND = `FFT_ABORT_BOUND;

  wire        fft_rb_ack;
  wire [31:0] fft_rb_rdata;
  wire        fft_rb_err;
  wire        fft_idle;
  wire        fft_blk_take;
  wire        fft_out_valid;
  wire [15:0] fft_out_re;
  wire [15:0] fft_out_im;
  wire [12:0] fft_out_idx;
  wire        fft_out_sof;
  wire        fft_out_eof;
  wire [10:0] fft_out_pass;
  wire [ 6:0] fft_out_plane;
  wire [ 6:0] fft_out_bin;
  wire [ 7:0] fft_out_seg;
  wire [ 7:0] fft_out_row;
  wire [ 5:0] fft_out_exp;
  wire        fft_out_last_pass;
  wire        fft_out_last;
  wire [31:0] fft_sat_count;
  wire [63:0] fft_rpt_word;

  mgn_fft u_unit (
      .clk_core          (clk_core),
      .core_rst_n        (core_rst_n),
      .ctl_rb_req        (ctl_rb_req),
      .ctl_rb_write      (ctl_rb_write),
      .ctl_rb_addr       (ctl_rb_addr),
      .ctl_rb_wdata      (ctl_rb_wdata),
      .fft_rb_ack        (fft_rb_ack),
      .fft_rb_rdata      (fft_rb_rdata),
      .fft_rb_err        (fft_rb_err),
      .ctl_job_start     (ctl_job_start),
      .ctl_job_desc      (ctl_job_desc),
      .ctl_job_abort     (ctl_job_abort),
      .fft_idle          (fft_idle),
      .wipe_blk_ready    (wipe_blk_ready),
      .wipe_blk_kind     (wipe_blk_kind),
      .wipe_blk_pass     (wipe_blk_pass),
      .wipe_blk_plane    (wipe_blk_plane),
      .wipe_blk_sub      (wipe_blk_sub),
      .wipe_blk_last_pass(wipe_blk_last_pass),
      .wipe_blk_last     (wipe_blk_last),
      .wipe_blk_exp      (wipe_blk_exp),
      .wipe_blk_bin      (wipe_blk_bin),
      .wipe_blk_seg      (wipe_blk_seg),
      .wipe_blk_row      (wipe_blk_row),
      .fft_blk_take      (fft_blk_take),
      .wipe_out_valid    (wipe_out_valid),
      .wipe_out_re       (wipe_out_re),
      .wipe_out_im       (wipe_out_im),
      .det_frame_ready   (det_frame_ready),
      .fft_out_valid     (fft_out_valid),
      .fft_out_re        (fft_out_re),
      .fft_out_im        (fft_out_im),
      .fft_out_idx       (fft_out_idx),
      .fft_out_sof       (fft_out_sof),
      .fft_out_eof       (fft_out_eof),
      .fft_out_pass      (fft_out_pass),
      .fft_out_plane     (fft_out_plane),
      .fft_out_bin       (fft_out_bin),
      .fft_out_seg       (fft_out_seg),
      .fft_out_row       (fft_out_row),
      .fft_out_exp       (fft_out_exp),
      .fft_out_last_pass (fft_out_last_pass),
      .fft_out_last      (fft_out_last),
      .fft_sat_count     (fft_sat_count),
      .icm_tone_valid    (icm_tone_valid),
      .icm_tone_freq     (icm_tone_freq),
      .icm_exc_half      (icm_exc_half),
      .icm_exc_max       (icm_exc_max),
      .ctl_rpt_idx       (ctl_rpt_idx),
      .fft_rpt_word      (fft_rpt_word)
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
    if (!fft_idle) assume (!ctl_job_start);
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
    end else if (ctl_job_start || fft_idle) begin
      aborting_q <= 1'b0;
    end else if (aborting_q) begin
      abort_cycles_q <= abort_cycles_q + 8'd1;
    end
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
`ifdef FFT_ABORT
      abort_bounded : assert (!aborting_q || abort_cycles_q <= ABORT_BOUND);
`endif
    end
  end

endmodule
