// Correlation engine invariants: register bus, block takes, frame issue and output frames

module mgn_fft_chk #(
    parameter int AbortBound = 1
) (
    input logic        clk_core,
    input logic        core_rst_n,
    input logic        ctl_rb_req,
    input logic        fft_rb_ack,
    input logic [31:0] fft_rb_rdata,
    input logic        fft_rb_err,
    input logic        ctl_job_start,
    input logic        ctl_job_abort,
    input logic        fft_idle,
    input logic        wipe_blk_ready,
    input logic        fft_blk_take,
    input logic        det_frame_ready,
    input logic        fft_out_valid,
    input logic        fft_out_sof,
    input logic        fft_out_eof,
    input logic [12:0] fft_out_idx,
    input logic [10:0] fft_out_pass,
    input logic [ 6:0] fft_out_plane,
    input logic [ 6:0] fft_out_bin,
    input logic [ 5:0] fft_out_exp,
    input logic        fft_out_last_pass,
    input logic        fft_out_last,
    input logic [ 3:0] job_log2n,
    input logic [ 7:0] job_nrot,
    input logic [ 3:0] job_nsub,
    input logic        issue_inverse,
    input logic        take_any,
    input logic        slot_free,
    input logic        prod_valid,
    input logic        wipe_in_valid,
    input logic        wipe_sample,
    input logic        wipe_active,
    input logic        wipe_out_valid,
    input logic        pad_active,
    input logic        pad_frame,
    input logic        job_segment,
    input logic [12:0] inv_rot_next,
    input logic [ 7:0] fft_out_seg,
    input logic [ 7:0] fft_out_row,
    input logic        job_active
);

  default clocking @(posedge clk_core);
  endclocking
  default disable iff (!core_rst_n);

  logic [13:0] frame_points;
  assign frame_points = 14'd1 << job_log2n;

  // register bus
  ack_follows_req :
  assert property (ctl_rb_req |=> fft_rb_ack)
  else $error("mgn_fft: register request not answered in the next cycle");

  ack_only_after_req :
  assert property (fft_rb_ack |-> $past(ctl_rb_req))
  else $error("mgn_fft: ack without a request");

  quiet_without_ack :
  assert property (!fft_rb_ack |-> fft_rb_rdata == 32'd0 && !fft_rb_err)
  else $error("mgn_fft: read data or error outside an ack");

  // block takes and frame issue
  take_needs_ready :
  assert property (fft_blk_take |-> $past(wipe_blk_ready))
  else $error("mgn_fft: block taken while wipe offered none");

  inverse_needs_grid :
  assert property (issue_inverse |-> det_frame_ready)
  else $error("mgn_fft: inverse frame issued while the grid was not ready");

  issue_into_free_slot :
  assert property (take_any || issue_inverse |-> slot_free)
  else $error("mgn_fft: frame issued into a busy tag slot");

  one_issue_per_cycle :
  assert property (!(take_any && issue_inverse))
  else $error("mgn_fft: two frames issued in one cycle");

  one_input_source :
  assert property (!(prod_valid && wipe_in_valid))
  else $error("mgn_fft: product and wipe samples met at the pipeline input");

  wipe_block_unbroken :
  assert property (wipe_active && !ctl_job_abort |-> wipe_sample)
  else $error("mgn_fft: wipe block broke off inside a frame");

  // segmented jobs
  pad_only_in_code_frames :
  assert property (pad_active |-> pad_frame && job_segment)
  else $error("mgn_fft: zero padding outside a segmented code frame");

  wipe_quiet_while_padding :
  assert property (pad_active |-> !wipe_out_valid)
  else $error("mgn_fft: wipe sent more than half a segmented code frame");

  segmented_inverse_unrotated :
  assert property (issue_inverse && job_segment |-> inv_rot_next == 13'd0)
  else $error("mgn_fft: segmented inverse frame with a rotation");

  // output frames
  frame_unbroken :
  assert property (fft_out_valid && !fft_out_eof && !ctl_job_abort |=> fft_out_valid && !fft_out_sof)
  else $error("mgn_fft: output frame broke off before its last cell");

  frame_starts_with_sof :
  assert property (fft_out_eof |=> !fft_out_valid || fft_out_sof)
  else $error("mgn_fft: output frame started without sof");

  sof_at_index_zero :
  assert property (fft_out_sof |-> fft_out_valid && fft_out_idx == 13'd0)
  else $error("mgn_fft: first cell is not at index 0");

  eof_at_last_index :
  assert property (fft_out_eof |-> fft_out_valid && fft_out_idx == 13'(frame_points - 1'b1))
  else $error("mgn_fft: last cell is not at index N - 1");

  tag_stable_in_frame :
  assert property (fft_out_valid && !fft_out_sof |-> $stable(
      {fft_out_pass, fft_out_plane, fft_out_bin, fft_out_seg, fft_out_row, fft_out_exp,
       fft_out_last_pass, fft_out_last}
  ))
  else $error("mgn_fft: frame tag changed inside a frame");

  bin_in_range :
  assert property (fft_out_valid |-> 12'(fft_out_bin) < 12'(job_nrot) * 12'(job_nsub))
  else $error("mgn_fft: bin beyond NROT x NSUB");

  last_frame_ends_job :
  assert property (fft_out_eof && fft_out_last |-> ##[1:64] !job_active)
  else $error("mgn_fft: the job outlived its last frame");

  // abort and idle
  abort_reaches_idle :
  assert property (ctl_job_abort |-> ##2 fft_idle)
  else $error("mgn_fft: not idle two cycles after an abort");

  abort_silences_output :
  assert property (ctl_job_abort |=> !fft_out_valid)
  else $error("mgn_fft: output after an abort");

  idle_means_no_job :
  assert property (fft_idle |-> !job_active)
  else $error("mgn_fft: idle while a job is active");

  // coverage of the frame sequences
  cover_back_to_back :
  cover property (fft_out_eof ##1 fft_out_sof);

  cover_abort_mid_frame :
  cover property (fft_out_valid && !fft_out_eof ##0 ctl_job_abort);

  cover_padded_code_frame :
  cover property (pad_active ##1 !pad_active);

  // Abort bound, the concurrent twin of fft_prog:abort. After ctl_job_abort the
  // unit must show idle within AbortBound + 1 cycles, unless a new job starts.
  mgn_cycle_bound_chk #(
      .Bound  (AbortBound),
      .Waiting("mgn_fft: still busy"),
      .Since  ("an abort")
  ) abort_bounded (
      .clk_core  (clk_core),
      .core_rst_n(core_rst_n),
      .start     (ctl_job_abort),
      .stop      (ctl_job_start || fft_idle),
      .check     (1'b1),
      .counting  ()
  );

endmodule

bind mgn_fft mgn_fft_chk u_mgn_fft_chk (
    .clk_core         (clk_core),
    .core_rst_n       (core_rst_n),
    .ctl_rb_req       (ctl_rb_req),
    .fft_rb_ack       (fft_rb_ack),
    .fft_rb_rdata     (fft_rb_rdata),
    .fft_rb_err       (fft_rb_err),
    .ctl_job_start    (ctl_job_start),
    .ctl_job_abort    (ctl_job_abort),
    .fft_idle         (fft_idle),
    .wipe_blk_ready   (wipe_blk_ready),
    .fft_blk_take     (fft_blk_take),
    .det_frame_ready  (det_frame_ready),
    .fft_out_valid    (fft_out_valid),
    .fft_out_sof      (fft_out_sof),
    .fft_out_eof      (fft_out_eof),
    .fft_out_idx      (fft_out_idx),
    .fft_out_pass     (fft_out_pass),
    .fft_out_plane    (fft_out_plane),
    .fft_out_bin      (fft_out_bin),
    .fft_out_exp      (fft_out_exp),
    .fft_out_last_pass(fft_out_last_pass),
    .fft_out_last     (fft_out_last),
    .job_log2n        (job_log2n),
    .job_nrot         (job_nrot),
    .job_nsub         (job_nsub),
    .issue_inverse    (u_sched.issue_inverse),
    .take_any         (u_sched.take_any),
    .slot_free        (u_sched.slot_free),
    .prod_valid       (prod_valid),
    .wipe_in_valid    (wipe_in_valid),
    .wipe_sample      (wipe_sample),
    .wipe_active      (wipe_active),
    .wipe_out_valid   (wipe_out_valid),
    .pad_active       (pad_active),
    .pad_frame        (pad_frame),
    .job_segment      (job_segment),
    .inv_rot_next     (u_sched.cur_rot),
    .fft_out_seg      (fft_out_seg),
    .fft_out_row      (fft_out_row),
    .job_active       (job_active)
);
