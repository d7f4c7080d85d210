// Grid accumulation with the peak search behind it. With use_pk low the
// zone request comes from the testbench instead of mgn_pk.
module mgn_det_tb (
    input wire clk_core,
    input wire core_rst_n,
    input wire use_pk,

    input  wire        ctl_rb_req,
    input  wire        ctl_rb_write,
    input  wire [11:0] ctl_rb_addr,
    input  wire [31:0] ctl_rb_wdata,
    output wire        det_rb_ack,
    output wire [31:0] det_rb_rdata,
    output wire        det_rb_err,
    input  wire        ctl_rb_req_pk,
    output wire        pk_rb_ack,
    output wire [31:0] pk_rb_rdata,
    output wire        pk_rb_err,

    input  wire          ctl_job_start,
    input  wire [1023:0] ctl_job_desc,
    input  wire          ctl_job_abort,
    output wire          det_idle,
    output wire          pk_idle,

    input  wire        fft_out_valid,
    input  wire [15:0] fft_out_re,
    input  wire [15:0] fft_out_im,
    input  wire [12:0] fft_out_idx,
    input  wire        fft_out_sof,
    input  wire        fft_out_eof,
    input  wire [10:0] fft_out_pass,
    input  wire [ 6:0] fft_out_plane,
    input  wire [ 6:0] fft_out_bin,
    input  wire [ 7:0] fft_out_seg,
    input  wire [ 7:0] fft_out_row,
    input  wire [ 5:0] fft_out_exp,
    input  wire        fft_out_last_pass,
    input  wire        fft_out_last,
    input  wire [31:0] fft_sat_count,
    output wire        det_frame_ready,

    output wire        det_wb_valid,
    output wire [31:0] det_wb_value,
    output wire [13:0] det_wb_point,
    output wire [ 6:0] det_wb_bin,
    output wire [ 6:0] det_wb_plane,
    output wire        det_wb_final,
    output wire        det_wb_eof,
    output wire        det_acc_done,
    output wire [15:0] det_passes_done,

    input  wire        pk_zone_req,
    input  wire        pk_zone_none,
    input  wire [ 6:0] pk_zone_plane,
    input  wire [ 6:0] pk_zone_bin,
    input  wire [13:0] pk_zone_point,
    output wire        det_zone_valid,
    output wire [31:0] det_zone_value,

    output wire        det_dump_valid,
    output wire [63:0] det_dump_data,
    output wire        det_dump_last,
    input  wire        ctl_dump_ready,

    output wire        det_done,
    output wire [31:0] det_sat_count,
    output wire        pk_done,
    input  wire [ 4:0] ctl_rpt_idx,
    output wire [63:0] pk_rpt_word
);

  wire          unit_zone_req;
  wire          unit_zone_none;
  wire [   6:0] unit_zone_plane;
  wire [   6:0] unit_zone_bin;
  wire [  12:0] unit_zone_point;

  // confirmation tap: candidates from the peak list only, frame issue never held
  wire [ 479:0] pk_peak_list;
  wire [1727:0] tap_cands;
  wire          tap_valid;
  wire [   5:0] tap_cand;
  wire [   3:0] tap_pass;
  wire [  15:0] tap_re;
  wire [  15:0] tap_im;
  wire          tap_ctr_valid;
  wire [   5:0] tap_ctr_cand;
  wire          tap_lo_valid;
  wire [   5:0] tap_lo_cand;
  wire          tap_hi_valid;
  wire [   5:0] tap_hi_cand;
  wire [  31:0] tap_stat;

  mgn_det u_det (
      .clk_core         (clk_core),
      .core_rst_n       (core_rst_n),
      .ctl_rb_req       (ctl_rb_req),
      .ctl_rb_write     (ctl_rb_write),
      .ctl_rb_addr      (ctl_rb_addr),
      .ctl_rb_wdata     (ctl_rb_wdata),
      .det_rb_ack       (det_rb_ack),
      .det_rb_rdata     (det_rb_rdata),
      .det_rb_err       (det_rb_err),
      .ctl_job_start    (ctl_job_start),
      .ctl_job_desc     (ctl_job_desc),
      .ctl_job_abort    (ctl_job_abort),
      .det_idle         (det_idle),
      .fft_out_valid    (fft_out_valid),
      .fft_out_re       (fft_out_re),
      .fft_out_im       (fft_out_im),
      .fft_out_idx      (fft_out_idx),
      .fft_out_sof      (fft_out_sof),
      .fft_out_eof      (fft_out_eof),
      .fft_out_pass     (fft_out_pass),
      .fft_out_plane    (fft_out_plane),
      .fft_out_bin      (fft_out_bin),
      .fft_out_seg      (fft_out_seg),
      .fft_out_row      (fft_out_row),
      .fft_out_exp      (fft_out_exp),
      .fft_out_last_pass(fft_out_last_pass),
      .fft_out_last     (fft_out_last),
      .det_frame_ready  (det_frame_ready),
      .det_wb_valid     (det_wb_valid),
      .det_wb_value     (det_wb_value),
      .det_wb_point     (det_wb_point),
      .det_wb_bin       (det_wb_bin),
      .det_wb_plane     (det_wb_plane),
      .det_wb_final     (det_wb_final),
      .det_wb_eof       (det_wb_eof),
      .det_acc_done     (det_acc_done),
      .det_passes_done  (det_passes_done),
      .pk_zone_req      (use_pk ? unit_zone_req : pk_zone_req),
      .pk_zone_none     (use_pk ? unit_zone_none : pk_zone_none),
      .pk_zone_plane    (use_pk ? unit_zone_plane : pk_zone_plane),
      .pk_zone_bin      (use_pk ? unit_zone_bin : pk_zone_bin),
      .pk_zone_point    (use_pk ? {1'b0, unit_zone_point} : pk_zone_point),
      .det_zone_valid   (det_zone_valid),
      .det_zone_value   (det_zone_value),
      .det_dump_valid   (det_dump_valid),
      .det_dump_data    (det_dump_data),
      .det_dump_last    (det_dump_last),
      .ctl_dump_ready   (ctl_dump_ready),
      .det_done         (det_done),
      .det_sat_count    (det_sat_count),
      .gpc_cand_table   (1728'd0),
      .pk_peak_list     (pk_peak_list),
      .gpc_tap_ready    (1'b1),
      .det_tap_cands    (tap_cands),
      .det_tap_valid    (tap_valid),
      .det_tap_cand     (tap_cand),
      .det_tap_pass     (tap_pass),
      .det_tap_re       (tap_re),
      .det_tap_im       (tap_im),
      .det_tap_ctr_valid(tap_ctr_valid),
      .det_tap_ctr_cand (tap_ctr_cand),
      .det_tap_lo_valid (tap_lo_valid),
      .det_tap_lo_cand  (tap_lo_cand),
      .det_tap_hi_valid (tap_hi_valid),
      .det_tap_hi_cand  (tap_hi_cand),
      .det_tap_stat     (tap_stat)
  );

  mgn_pk u_pk (
      .clk_core       (clk_core),
      .core_rst_n     (core_rst_n),
      .ctl_rb_req     (ctl_rb_req_pk),
      .ctl_rb_write   (ctl_rb_write),
      .ctl_rb_addr    (ctl_rb_addr),
      .ctl_rb_wdata   (ctl_rb_wdata),
      .pk_rb_ack      (pk_rb_ack),
      .pk_rb_rdata    (pk_rb_rdata),
      .pk_rb_err      (pk_rb_err),
      .ctl_job_start  (ctl_job_start),
      .ctl_job_desc   (ctl_job_desc),
      .ctl_job_abort  (ctl_job_abort),
      .pk_idle        (pk_idle),
      .det_wb_valid   (det_wb_valid),
      .det_wb_value   (det_wb_value),
      .det_wb_point   (det_wb_point[12:0]),
      .det_wb_bin     (det_wb_bin),
      .det_wb_plane   (det_wb_plane),
      .det_wb_final   (det_wb_final),
      .det_wb_eof     (det_wb_eof),
      .det_acc_done   (det_acc_done),
      .det_passes_done(det_passes_done),
      .det_zone_valid (det_zone_valid),
      .det_zone_value (det_zone_value),
      .det_done       (det_done),
      .det_sat_count  (det_sat_count),
      .fft_sat_count  (fft_sat_count),
      .pk_zone_req    (unit_zone_req),
      .pk_zone_none   (unit_zone_none),
      .pk_zone_plane  (unit_zone_plane),
      .pk_zone_bin    (unit_zone_bin),
      .pk_zone_point  (unit_zone_point),
      .pk_done        (pk_done),
      .ctl_rpt_idx    (ctl_rpt_idx),
      .pk_rpt_word    (pk_rpt_word),
      .pk_peak_list   (pk_peak_list)
  );

endmodule
