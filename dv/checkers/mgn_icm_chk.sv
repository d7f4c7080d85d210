// Interference monitor invariants: register response, input FIFO, reader
// handshake, lag store ownership, notch seeds; excision ranges in the engine

module mgn_icm_chk (
    input logic        clk_core,
    input logic        core_rst_n,
    input logic        ctl_rb_req,
    input logic        icm_rb_ack,
    input logic [31:0] icm_rb_rdata,
    input logic        icm_rb_err,
    input logic        icm_rd_req,
    input logic        icm_rd_ready,
    input logic        icm_rd_cancel,
    input logic        reading,
    input logic        fifo_push,
    input logic        fifo_in_ready,
    input logic        overrun,
    input logic        overrun_status,
    input logic        lag_take,
    input logic        lag_write,
    input logic        fft_busy,
    input logic        lag_busy,
    input logic [ 7:0] tone_valid,
    input logic [ 7:0] notch_seed,
    input logic [ 1:0] table_clear,
    input logic [ 1:0] stream_gap,
    input logic [ 1:0] stream_flush,
    input logic [ 1:0] tap_flush,
    input logic        table_ageing,
    input logic        ageing_stream,
    input logic        tap_sweep,
    input logic        sweep_stream,
    input logic        gap_abort,
    input logic        lag_restart,
    input logic        lag_relaunch
);

  default clocking @(posedge clk_core);
  endclocking
  default disable iff (!core_rst_n);

  // register bus
  rb_ack :
  assert property (ctl_rb_req |=> icm_rb_ack)
  else $error("mgn_icm: register request not answered in the next cycle");

  rb_no_extra_ack :
  assert property (!ctl_rb_req |=> !icm_rb_ack)
  else $error("mgn_icm: acknowledge without a request");

  rb_quiet :
  assert property (!icm_rb_ack |-> icm_rb_rdata == '0 && !icm_rb_err)
  else $error("mgn_icm: read data or error outside an acknowledge");

  // input FIFO
  fifo_no_overflow :
  assert property (fifo_push |-> fifo_in_ready)
  else $error("mgn_icm: push into a full input FIFO");

  overrun_reported :
  assert property (overrun |-> ##2 overrun_status)
  else $error("mgn_icm: a tap sample was lost without the overrun status");

  // the lag engine takes a sample at most every other cycle
  lag_spacing :
  assert property (lag_take |=> !lag_take)
  else $error("mgn_icm: lag engine took samples in back-to-back cycles");

  // reader 1
  reader_request_idle :
  assert property (icm_rd_req |-> !$past(reading))
  else $error("mgn_icm: reader 1 asked for a window while busy");

  reader_ready_only_reading :
  assert property (icm_rd_ready |-> reading)
  else $error("mgn_icm: ready to reader 1 outside a window");

  reader_cancel_only_reading :
  assert property (icm_rd_cancel |-> $past(reading))
  else $error("mgn_icm: cancel without a window");

  // lag store ownership
  store_owner :
  assert property (lag_write |-> !fft_busy)
  else $error("mgn_icm: lag engine wrote the store while the spectrum unit used it");

  store_one_user :
  assert property (!(lag_busy && fft_busy))
  else $error("mgn_icm: lag engine and spectrum unit busy together");

  // a seed goes only to an entry that is valid, unless a clear met the update
  genvar entry;
  generate
    for (entry = 0; entry < 8; entry++) begin : g_seed
      seed_valid_entry :
      assert property (notch_seed[entry] && !$past(table_clear[entry/4]) |-> tone_valid[entry])
      else $error("mgn_icm: seed for notch %0d without a valid entry", entry);
    end
  endgenerate

  // stream gaps: a flush empties the table, a plain gap keeps it, and a
  // restart passes through an idle lag engine before the marked sample is taken
  flush_with_gap_a :
  assert property (tap_flush[0] |-> stream_gap[0])
  else $error("mgn_icm: stream A tap flush without the gap flag");

  flush_with_gap_b :
  assert property (tap_flush[1] |-> stream_gap[1])
  else $error("mgn_icm: stream B tap flush without the gap flag");

  flush_empties_table_a :
  assert property (stream_flush[0] |=> tone_valid[3:0] == 4'd0)
  else $error("mgn_icm: stream A table holds entries after a flush");

  flush_empties_table_b :
  assert property (stream_flush[1] |=> tone_valid[7:4] == 4'd0)
  else $error("mgn_icm: stream B table holds entries after a flush");

  // ageing and a firmware clear may still drop an entry in that cycle
  generate
    for (entry = 0; entry < 8; entry++) begin : g_plain
      plain_gap_keeps_entry :
      assert property (stream_gap[entry/4] && !stream_flush[entry/4] && tone_valid[entry] &&
                       !table_clear[entry/4] && !(table_ageing && ageing_stream == entry / 4)
                       |=> tone_valid[entry])
      else $error("mgn_icm: a plain gap invalidated entry %0d", entry);
    end
  endgenerate

  plain_gap_keeps_tap_sweep :
  assert property (tap_sweep && stream_gap[sweep_stream] && !stream_flush[sweep_stream] |-> !gap_abort)
  else $error("mgn_icm: a plain gap discarded a tap sweep");

  restart_idles_lag :
  assert property (lag_restart |=> !lag_busy)
  else $error("mgn_icm: lag engine still busy after a restart");

  relaunch_starts_lag :
  assert property (lag_relaunch |=> lag_busy)
  else $error("mgn_icm: lag engine not started again after a restart");

  // cover points
  cover_gap_restart :
  cover property (lag_restart);
  cover_plain_gap_with_table :
  cover property (stream_gap[0] && !stream_flush[0] && tone_valid[3:0] != 4'd0);
  cover_overrun :
  cover property (overrun);
  cover_seed :
  cover property (notch_seed != 8'd0);

endmodule

module mgn_fft_excise_chk (
    input logic clk_core,
    input logic core_rst_n,
    input logic ctl_job_start,
    input logic forward_write,
    input logic ranges_ready,
    input logic excise_cell
);

  default clocking @(posedge clk_core);
  endclocking
  default disable iff (!core_rst_n);

  // the ranges are worked out before the first forward frame reaches the store
  ranges_before_forward :
  assert property (forward_write |-> ranges_ready)
  else $error("mgn_fft: forward frame written before the excision ranges were ready");

  ranges_in_time :
  assert property (ctl_job_start ##1 !ctl_job_start [* 79] |=> ranges_ready)
  else $error("mgn_fft: excision ranges not ready 80 cycles after job start");

  cover_excised :
  cover property (excise_cell);

endmodule

bind mgn_icm mgn_icm_chk u_icm_chk (
    .clk_core      (clk_core),
    .core_rst_n    (core_rst_n),
    .ctl_rb_req    (ctl_rb_req),
    .icm_rb_ack    (icm_rb_ack),
    .icm_rb_rdata  (icm_rb_rdata),
    .icm_rb_err    (icm_rb_err),
    .icm_rd_req    (icm_rd_req),
    .icm_rd_ready  (icm_rd_ready),
    .icm_rd_cancel (icm_rd_cancel),
    .reading       (reading_q),
    .fifo_push     (fifo_push),
    .fifo_in_ready (fifo_in_ready),
    .overrun       (overrun),
    .overrun_status(u_regs.status_q[6]),
    .lag_take      (lag_take),
    .lag_write     (store_write),
    .fft_busy      (fft_busy),
    .lag_busy      (lag_busy),
    .tone_valid    (icm_tone_valid),
    .notch_seed    (icm_notch_seed),
    .table_clear   (cfg_clear),
    .stream_gap    (stream_gap),
    .stream_flush  (stream_flush),
    .tap_flush     ({fe_b_tap_valid && fe_b_tap_flush, fe_a_tap_valid && fe_a_tap_flush}),
    .table_ageing  (u_tone.ageing),
    .ageing_stream (u_tone.stream_q),
    .tap_sweep     (!from_snap),
    .sweep_stream  (stream_q),
    .gap_abort     (gap_abort),
    .lag_restart   (lag_restart),
    .lag_relaunch  (lag_relaunch)
);

bind mgn_fft mgn_fft_excise_chk u_fft_excise_chk (
    .clk_core     (clk_core),
    .core_rst_n   (core_rst_n),
    .ctl_job_start(ctl_job_start),
    .forward_write(store_cell && tag_kind == 2'd1),
    .ranges_ready (u_excise.ready_q),
    .excise_cell  (excise_cell)
);
