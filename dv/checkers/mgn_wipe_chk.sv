// Handshake and store invariants of the carrier wipe, bound to mgn_wipe

module mgn_wipe_chk #(
    parameter int AbortBound = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        ctl_job_start,
    input logic        ctl_job_abort,
    input logic        wipe_idle,
    input logic [ 1:0] wipe_job_err,
    input logic        wipe_rd_req,
    input logic [23:0] wipe_rd_len,
    input logic        wipe_rd_cancel,
    input logic        wipe_rd_ready,
    input logic        snap_rd0_valid,
    input logic        snap_rd0_last,
    input logic [ 1:0] snap_rd0_err,
    input logic        wipe_gen_step,
    input logic        wipe_gen_load,
    input logic        wipe_gen_mark,
    input logic        wipe_gen_restore,
    input logic        cgen_acq_ready,
    input logic        code_planes,
    input logic [10:0] setup_pass,
    input logic [ 6:0] setup_plane,
    input logic [ 7:0] setup_segment,
    input logic [ 7:0] setup_segments,
    input logic        wipe_blk_ready,
    input logic [ 1:0] wipe_blk_kind,
    input logic [10:0] wipe_blk_pass,
    input logic [ 6:0] wipe_blk_plane,
    input logic [ 2:0] wipe_blk_sub,
    input logic [ 5:0] wipe_blk_exp,
    input logic        fft_blk_take,
    input logic        wipe_out_valid,
    input logic [ 3:0] cfg_log2n,
    input logic        read_short,
    input logic        window_open,
    input logic        merge_push,
    input logic        queue_in_ready,
    input logic [ 1:0] fill_ram_en,
    input logic        fill_half,
    input logic        read_busy,
    input logic        read_owner,
    input logic        head_read,
    input logic        head_bank,
    input logic        write_valid,
    input logic        write_bank,
    input logic [ 1:0] job_gen_mode,
    input logic        code_go,
    input logic [ 7:0] code_phi,
    input logic        cgen_acq_chip,
    input logic        slot_valid_s2,
    input logic [ 1:0] slot_kind_s2,
    input logic        slot_drop_s2,
    input logic [15:0] slot_re,
    input logic [ 3:0] boc_k,
    input logic        boc_cos
);

  localparam logic [1:0] SlotCode = 2'd1;
  localparam logic signed [15:0] CodeAmplitude = 16'sd16384;

  logic        window_model;
  logic [13:0] out_left;
  logic [ 2:0] out_delay;
  logic        memory_job;
  logic        step_owed;
  logic [ 7:0] phi_s1;
  logic [ 7:0] phi_s2;
  logic        chip_s1;
  logic        chip_s2;
  logic [11:0] subcarrier_product;
  logic        subcarrier_negative;
  logic        plain_negative;
  logic [15:0] replica_expected;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // reader window as seen on the ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_model <= 1'b0;
    end else if (wipe_rd_req) begin
      window_model <= 1'b1;
    end else if ((snap_rd0_valid && wipe_rd_ready && snap_rd0_last) || snap_rd0_err != 2'd0 ||
                 wipe_rd_cancel) begin
      window_model <= 1'b0;
    end
  end

  // samples owed after a take
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_left  <= '0;
      out_delay <= '0;
    end else if (ctl_job_abort) begin
      out_left  <= '0;
      out_delay <= '0;
    end else if (fft_blk_take && wipe_blk_ready) begin
      // a segmented code block sends its N/2 code points only
      out_left  <= 14'd1 << (cfg_log2n - {3'd0, read_short});
      out_delay <= 3'd2;
    end else if (out_delay != 0) begin
      out_delay <= out_delay - 3'd1;
    end else if (out_left != 0) begin
      out_left <= out_left - 14'd1;
    end
  end

  // Steps given since the last code point; a step in the cycle of a point belongs to the next one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memory_job <= 1'b0;
      step_owed  <= 1'b0;
    end else if (ctl_job_start) begin
      memory_job <= (job_gen_mode == 2'd3);
      step_owed  <= 1'b0;
    end else if (wipe_gen_step) begin
      step_owed <= 1'b1;
    end else if (code_go) begin
      step_owed <= 1'b0;
    end
  end

  // Replica of a code slot two cycles after its point, from the chip and the chip-rate fraction
  // of that cycle, with phi x K taken as a product here.
  always_ff @(posedge clk) begin
    phi_s1  <= code_phi;
    phi_s2  <= phi_s1;
    chip_s1 <= cgen_acq_chip;
    chip_s2 <= chip_s1;
  end

  assign subcarrier_product = phi_s2 * boc_k + (boc_cos ? 12'd128 : 12'd0);
  assign subcarrier_negative = subcarrier_product[8];
  assign plain_negative = chip_s2;
  assign replica_expected = slot_drop_s2 ? 16'd0 :
      ((plain_negative ^ subcarrier_negative) ? -CodeAmplitude : CodeAmplitude);

  // reader handshake
  one_window :
  assert property (wipe_rd_req |-> !window_model)
  else $error("mgn_wipe: window requested while the previous one is open");

  window_not_empty :
  assert property (wipe_rd_req |-> wipe_rd_len != 24'd0)
  else $error("mgn_wipe: window of zero samples requested");

  cancel_only_open :
  assert property (wipe_rd_cancel |-> window_model)
  else $error("mgn_wipe: cancel without an open window");

  ready_only_open :
  assert property (wipe_rd_ready |-> window_model || wipe_rd_req)
  else $error("mgn_wipe: ready without an open window");

  window_tracks :
  assert property (window_open == (window_model || wipe_rd_req) || wipe_rd_cancel)
  else $error("mgn_wipe: internal window flag disagrees with the ports");

  // generator
  step_when_ready :
  assert property (wipe_gen_step |-> cgen_acq_ready)
  else $error("mgn_wipe: generator stepped before its seek was done");

  // Bookmark pulses; the setup still stands at the pass, plane and segment of the code block.
  restore_at_pass_start :
  assert property (wipe_gen_restore |-> code_planes && setup_plane == 7'd0 &&
                   setup_segment == 8'd0 && setup_pass != 11'd0)
  else $error("mgn_wipe: bookmark restored outside plane 0, segment 0 of a later pass");

  mark_at_plane_end :
  assert property (wipe_gen_mark |-> code_planes && setup_plane == 7'd0 &&
                   setup_segment + 8'd1 == setup_segments)
  else $error("mgn_wipe: bookmark marked outside the last segment of plane 0");

  one_generator_command :
  assert property ($onehot0({wipe_gen_load, wipe_gen_restore, wipe_gen_mark, wipe_gen_step}))
  else $error("mgn_wipe: load, restore, mark and step overlap");

  // A memory code is stepped at most once per point, which MEM_RATE guarantees.
  memory_step_per_point :
  assert property (memory_job && wipe_gen_step && !code_go |-> !step_owed)
  else $error("mgn_wipe: memory code stepped twice for one point");

  // replica values
  code_replica :
  assert property (slot_valid_s2 && slot_kind_s2 == SlotCode |-> slot_re == replica_expected)
  else
    $error(
        "mgn_wipe: code point %0d, expected %0d",
        $signed(
            $sampled(slot_re)
        ),
        $signed(
            $sampled(replica_expected)
        )
    );

  replica_without_subcarrier :
  assert property (slot_valid_s2 && slot_kind_s2 == SlotCode && boc_k == 4'd0 |->
                   slot_re == (slot_drop_s2 ? 16'd0 : plain_negative ? -CodeAmplitude : CodeAmplitude))
  else $error("mgn_wipe: replica without a subcarrier is not the chip value");

  // engine handshake and read-out
  take_when_ready :
  assert property (fft_blk_take |-> wipe_blk_ready)
  else $error("mgn_wipe: block taken while none was ready");

  tags_stable :
  assert property (wipe_blk_ready && !fft_blk_take && !ctl_job_abort |=> !wipe_blk_ready || $stable(
      {wipe_blk_kind, wipe_blk_pass, wipe_blk_plane, wipe_blk_sub, wipe_blk_exp}
  ))
  else $error("mgn_wipe: tags changed while a block was waiting");

  exp_range :
  assert property (wipe_blk_ready |-> (wipe_blk_kind == 2'd0) ? $signed(
      wipe_blk_exp
  ) == -14 : $signed(
      wipe_blk_exp
  ) <= 1 && $signed(
      wipe_blk_exp
  ) >= -13)
  else $error("mgn_wipe: block exponent %0d out of range", $signed(wipe_blk_exp));

  out_burst :
  assert property (wipe_out_valid == (out_delay == 0 && out_left != 0))
  else $error("mgn_wipe: output sample outside its burst of N (or N/2) cycles");

  no_ready_while_reading :
  assert property (out_left != 0 |-> !wipe_blk_ready)
  else $error("mgn_wipe: block offered during a read-out");

  // store and queue
  queue_has_room :
  assert property (merge_push |-> queue_in_ready)
  else $error("mgn_wipe: word pushed into a full queue");

  read_meets_no_write :
  assert property (!(head_read && write_valid && head_bank == write_bank))
  else $error("mgn_wipe: read and write on one store RAM in the same cycle");

  fill_off_read_half :
  assert property (read_busy && fill_ram_en != 2'b00 |-> fill_half != read_owner)
  else $error("mgn_wipe: fill side touched the half being read");

  // job control
  start_when_idle :
  assert property (ctl_job_start |-> wipe_idle)
  else $error("mgn_wipe: job started while busy");

  error_pulse :
  assert property (wipe_job_err != 2'd0 |=> wipe_job_err == 2'd0)
  else $error("mgn_wipe: error code held for more than one cycle");

  abort_to_idle :
  assert property (ctl_job_abort |-> ##[1:16] wipe_idle)
  else $error("mgn_wipe: not idle within 16 cycles of an abort");

  idle_is_quiet :
  assert property (wipe_idle |-> !wipe_rd_req && !wipe_rd_ready && !wipe_blk_ready)
  else $error("mgn_wipe: activity while idle");

  // Abort bound, the concurrent twin of wipe_prog:abort. After ctl_job_abort the
  // unit must show idle within AbortBound + 1 cycles, unless a new job starts.
  mgn_cycle_bound_chk #(
      .Bound  (AbortBound),
      .Waiting("mgn_wipe: still busy"),
      .Since  ("an abort")
  ) abort_bounded (
      .clk_core  (clk),
      .core_rst_n(rst_n),
      .start     (ctl_job_abort),
      .stop      (ctl_job_start || wipe_idle),
      .check     (1'b1),
      .counting  ()
  );

endmodule

bind mgn_wipe mgn_wipe_chk u_wipe_chk (
    .clk             (clk_core),
    .rst_n           (core_rst_n),
    .ctl_job_start   (ctl_job_start),
    .ctl_job_abort   (ctl_job_abort),
    .wipe_idle       (wipe_idle),
    .wipe_job_err    (wipe_job_err),
    .wipe_rd_req     (wipe_rd_req),
    .wipe_rd_len     (wipe_rd_len),
    .wipe_rd_cancel  (wipe_rd_cancel),
    .wipe_rd_ready   (wipe_rd_ready),
    .snap_rd0_valid  (snap_rd0_valid),
    .snap_rd0_last   (snap_rd0_last),
    .snap_rd0_err    (snap_rd0_err),
    .wipe_gen_step   (wipe_gen_step),
    .wipe_gen_load   (wipe_gen_load),
    .wipe_gen_mark   (wipe_gen_mark),
    .wipe_gen_restore(wipe_gen_restore),
    .cgen_acq_ready  (cgen_acq_ready),
    .code_planes     (u_setup.job_code_planes_q),
    .setup_pass      (u_setup.blk_pass_q),
    .setup_plane     (u_setup.blk_plane_q),
    .setup_segment   (u_setup.seg_j_q),
    .setup_segments  (u_setup.job_segments_q),
    .wipe_blk_ready  (wipe_blk_ready),
    .wipe_blk_kind   (wipe_blk_kind),
    .wipe_blk_pass   (wipe_blk_pass),
    .wipe_blk_plane  (wipe_blk_plane),
    .wipe_blk_sub    (wipe_blk_sub),
    .wipe_blk_exp    (wipe_blk_exp),
    .fft_blk_take    (fft_blk_take),
    .wipe_out_valid  (wipe_out_valid),
    .cfg_log2n       (cfg_log2n),
    .read_short      (read_short),
    .window_open     (fill_window_open),
    .merge_push      (u_fill.u_update.merge_push),
    .queue_in_ready  (u_fill.queue_in_ready),
    .fill_ram_en     (fill_ram_en),
    .fill_half       (fill_half_q),
    .read_busy       (u_store.read_busy),
    .read_owner      (u_store.read_owner),
    .head_read       (u_fill.u_update.head_read),
    .head_bank       (u_fill.u_update.head_bank),
    .write_valid     (u_fill.u_update.upd_valid_s3),
    .write_bank      (u_fill.u_update.upd_word_s3[0]),
    .job_gen_mode    (ctl_job_desc[32*MGN_DW_GEN_CTRL+MGN_GEN_MODE_LSB+:2]),
    .code_go         (u_fill.code_go),
    .code_phi        (u_fill.chip_frac_q[27:20]),
    .cgen_acq_chip   (cgen_acq_chip),
    .slot_valid_s2   (u_fill.slot_valid_s2),
    .slot_kind_s2    (u_fill.slot_kind_s2),
    .slot_drop_s2    (u_fill.slot_drop_s2),
    .slot_re         (u_fill.slot_re),
    .boc_k           (cfg_boc_k),
    .boc_cos         (cfg_boc_cos)
);
