// Code jumps of one lane's three channels, with their page words and dump flags
module mgn_trk_jump_formal (
    input wire        clk,
    input wire        rst_n,
    // commands and requests
    input wire        req_valid,
    input wire [ 1:0] req_slot,
    input wire        req_dir,
    input wire        start_valid,
    input wire [ 1:0] start_slot,
    input wire        start_ho,
    input wire [31:0] start_carr_freq,
    input wire [31:0] start_code_freq,
    input wire        start_pilot,
    input wire [ 4:0] start_epoch_field,
    input wire        stop_valid,
    input wire [ 1:0] stop_slot,
    input wire        bump_valid,
    input wire [ 1:0] bump_slot,
    // slot cycle
    input wire [ 1:0] pick_state,
    input wire        pick_take,
    input wire [31:0] step_code,
    input wire [ 3:0] step_boc_k,
    input wire [47:0] tick,
    input wire        gap,
    input wire        epoch_begin,
    input wire [ 4:0] dump_ms_field,
    input wire        data_wipe,
    input wire [19:0] data_bits,
    input wire        sync_valid,
    input wire [ 1:0] sync_slot,
    input wire [ 4:0] sync_ms,
    // page traffic
    input wire        wr_en,
    input wire [ 1:0] wr_slot,
    input wire [ 4:0] wr_word,
    input wire [31:0] wr_data,
    input wire        nco_valid,
    input wire [ 1:0] nco_slot,
    input wire [31:0] nco_carr_freq,
    input wire [31:0] nco_code_freq,
    input wire        refused_valid,
    input wire [ 1:0] refused_slot,
    input wire [ 3:0] refused_reason,
    input wire [ 1:0] check_slot,
    input wire        check_ho,
    input wire [31:0] check_code_freq,
    input wire [11:0] check_boc_k,
    input wire [ 2:0] check_mem_range,
    input wire [ 2:0] check_mem_ovl,
    input wire [ 1:0] rd_slot,
    input wire [ 4:0] rd_word
);

  `include "mgn_defs.vh"
  `include "mgn_trk_defs.vh"

  localparam [32:0] SLICE_MAX = 33'h0_0800_0000;

  // reset in the first cycle only
  reg formal_init_q = 1'b1;

  always @(posedge clk) formal_init_q <= 1'b0;

  always @(*) begin
    assume (rst_n == !formal_init_q);
    assume (req_slot != 2'd3 && start_slot != 2'd3 && stop_slot != 2'd3 && bump_slot != 2'd3);
    assume (wr_slot != 2'd3 && nco_slot != 2'd3 && refused_slot != 2'd3 && sync_slot != 2'd3);
  end

  // Lane around the jump unit
  // The slot turn, the channel states and the generations follow the lane's
  // rules: a start only reaches an idle channel, a channel changes state only
  // in its own slot cycle, takes a sample only into RUN, and leaves RUN only
  // after a stop command.
  reg [1:0] s0;
  logic [2:0][1:0] state_q;
  logic [2:0] stop_armed_q;
  logic [2:0][3:0] gen_q;

  wire [1:0] s0_state = state_q[s0];
  reg [1:0] s0_state_next;
  wire stop_taken = stop_valid && state_q[stop_slot] != TRK_IDLE;

  always @(*) begin
    assume (!start_valid || state_q[start_slot] == TRK_IDLE);
    case (s0_state)
      TRK_SEEK: s0_state_next = stop_armed_q[s0] ? TRK_IDLE : pick_state;
      TRK_ARMED: begin
        if (stop_armed_q[s0]) s0_state_next = TRK_IDLE;
        else s0_state_next = (pick_state == TRK_RUN) ? TRK_RUN : TRK_ARMED;
      end
      TRK_RUN: s0_state_next = (stop_armed_q[s0] && pick_state == TRK_IDLE) ? TRK_IDLE : TRK_RUN;
      default: s0_state_next = TRK_IDLE;
    endcase
  end

  wire s0_take = (s0_state_next == TRK_RUN) && (s0_state != TRK_RUN || pick_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0           <= 2'd0;
      state_q      <= '0;
      stop_armed_q <= '0;
      gen_q        <= '0;
    end else begin
      s0 <= (s0 == 2'd2) ? 2'd0 : s0 + 2'd1;
      state_q[s0] <= s0_state_next;
      if (s0_state_next == TRK_IDLE) stop_armed_q[s0] <= 1'b0;
      if (stop_taken) stop_armed_q[stop_slot] <= 1'b1;
      if (start_valid) begin
        state_q[start_slot]      <= TRK_SEEK;
        stop_armed_q[start_slot] <= 1'b0;
      end
      for (int ch = 0; ch < 3; ch++) begin
        if ((start_valid && start_slot == ch) || (stop_taken && stop_slot == ch) ||
            (bump_valid && bump_slot == ch)) begin
          gen_q[ch] <= gen_q[ch] + 4'd1;
        end
      end
    end
  end

  // the lane's wiring of cancel and clear
  wire [2:0] cancel = (start_valid ? (3'b001 << start_slot) : 3'b000) |
      (stop_taken ? (3'b001 << stop_slot) : 3'b000);
  wire [2:0] clear = (s0_state != TRK_IDLE && s0_state_next == TRK_IDLE) ? (3'b001 << s0) : 3'b000;

  wire req_refused;
  wire [31:0] step_code_next;
  wire step_chip;
  wire step_slewed;
  wire step_begin;
  wire [95:0] page_code_freq;
  wire [31:0] step_code_freq = page_code_freq[s0*32+:32];

  mgn_trk_jump u_jump (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (req_valid),
      .req_slot      (req_slot),
      .req_dir       (req_dir),
      .req_running   (state_q[req_slot] == TRK_RUN),
      .req_refused   (req_refused),
      .cancel        (cancel),
      .clear         (clear),
      .step_slot     (s0),
      .step_take     (s0_take),
      .step_code     (step_code),
      .step_code_freq(step_code_freq),
      .step_boc_k    (step_boc_k),
      .step_code_next(step_code_next),
      .step_chip     (step_chip),
      .step_slewed   (step_slewed),
      .step_begin    (step_begin)
  );

  wire [3:0] check_reason;
  wire [95:0] page_ctrl;
  wire [95:0] page_carr_freq;
  wire [59:0] page_epoch_steps;
  wire [95:0] page_spacing;
  wire [59:0] page_data_bits;
  wire [31:0] page_rd_data;

  mgn_trk_page u_page (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_en          (wr_en),
      .wr_slot        (wr_slot),
      .wr_word        (wr_word),
      .wr_data        (wr_data),
      .nco_valid      (nco_valid),
      .nco_slot       (nco_slot),
      .nco_carr_freq  (nco_carr_freq),
      .nco_code_freq  (nco_code_freq),
      .ho_valid       (start_valid && start_ho),
      .ho_slot        (start_slot),
      .ho_carr_freq   (start_carr_freq),
      .ho_code_freq   (start_code_freq),
      .take           (s0_take),
      .take_slot      (s0),
      .take_tick      (tick[31:0]),
      .jump_begin     (step_begin),
      .refused_valid  (refused_valid),
      .refused_slot   (refused_slot),
      .refused_reason (refused_reason),
      .jump_refused   (req_refused),
      .jump_slot      (req_slot),
      .check_slot     (check_slot),
      .check_ho       (check_ho),
      .check_code_freq(check_code_freq),
      .check_boc_k    (check_boc_k),
      .check_mem_range(check_mem_range),
      .check_mem_ovl  (check_mem_ovl),
      .check_reason   (check_reason),
      .ctrl           (page_ctrl),
      .carr_freq      (page_carr_freq),
      .code_freq      (page_code_freq),
      .epoch_steps    (page_epoch_steps),
      .spacing        (page_spacing),
      .data_bits      (page_data_bits),
      .rd_slot        (rd_slot),
      .rd_word        (rd_word),
      .rd_data        (page_rd_data)
  );

  wire s0_window;
  wire s0_new_dump;
  wire s0_close;
  wire s0_negate;
  wire [TRK_META_W-1:0] s0_meta;
  wire rd_bitsync;
  wire [4:0] rd_edge;

  mgn_trk_epoch u_epoch (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot             (s0),
      .take             (s0_take),
      .running          (s0_state == TRK_RUN),
      .epoch_begin      (epoch_begin),
      .dump_ms_field    (dump_ms_field),
      .data_wipe        (data_wipe),
      .data_bits        (data_bits),
      .gen              (gen_q[s0]),
      .tick             (tick),
      .gap              (gap),
      .slewed           (step_slewed),
      .boc              (step_boc_k != 4'd0),
      .start_valid      (start_valid),
      .start_slot       (start_slot),
      .start_pilot      (start_pilot),
      .start_epoch_field(start_epoch_field),
      .sync_valid       (sync_valid),
      .sync_slot        (sync_slot),
      .sync_ms          (sync_ms),
      .window           (s0_window),
      .new_dump         (s0_new_dump),
      .close            (s0_close),
      .negate           (s0_negate),
      .meta             (s0_meta),
      .rd_slot          (rd_slot),
      .rd_bitsync       (rd_bitsync),
      .rd_edge          (rd_edge)
  );

  // Copy of the jump unit that never sees a refused request, so that the
  // refused request is shown to change nothing.
  wire [31:0] quiet_code_next;
  wire quiet_chip;
  wire quiet_slewed;
  wire quiet_begin;

  mgn_trk_jump u_quiet (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (req_valid && !req_refused),
      .req_slot      (req_slot),
      .req_dir       (req_dir),
      .req_running   (state_q[req_slot] == TRK_RUN),
      .req_refused   (),
      .cancel        (cancel),
      .clear         (clear),
      .step_slot     (s0),
      .step_take     (s0_take),
      .step_code     (step_code),
      .step_code_freq(step_code_freq),
      .step_boc_k    (step_boc_k),
      .step_code_next(quiet_code_next),
      .step_chip     (quiet_chip),
      .step_slewed   (quiet_slewed),
      .step_begin    (quiet_begin)
  );

  // Half-period and slice limit, computed here on their own
  function automatic [32:0] half_period(input [3:0] boc_k);
    if (boc_k == 4'd0) return 33'h1_0000_0000;
    return 33'(((34'd1 << 33) + {30'd0, boc_k}) / {29'd0, boc_k, 1'b0});
  endfunction

  function automatic [32:0] lesser(input [32:0] left, input [32:0] right);
    return (left < right) ? left : right;
  endfunction

  // Jump record per channel: the request's age and direction, whether it
  // was cancelled, and the half-period, phase and samples of the jump so far.
  wire [2:0] accept = (req_valid && !req_refused) ? (3'b001 << req_slot) : 3'b000;
  wire [2:0] slot_bit = 3'b001 << s0;
  wire [2:0] slewed_bit = step_slewed ? slot_bit : 3'b000;
  wire [2:0] begin_bit = step_begin ? slot_bit : 3'b000;

  logic [2:0][2:0] age_q;
  logic [2:0] dir_q;
  logic [2:0] asked_q;
  logic [2:0] on_q;
  logic [2:0][32:0] target_q;
  logic [2:0][33:0] moved_q;
  logic [2:0][5:0] samples_q;
  logic [2:0][31:0] begin_tick_q;
  logic [2:0] dump_slewed_q;

  // phase moved by this sample beyond CODE_FREQ, in the request's direction
  wire [33:0] step_plain = {2'b00, step_code} + {2'b00, step_code_freq};
  wire [33:0] step_total = {1'b0, step_chip, step_code_next};
  wire [33:0] step_moved = dir_q[s0] ? step_plain - step_total : step_total - step_plain;
  wire [32:0] step_target = step_begin ? half_period(step_boc_k) : target_q[s0];
  wire [33:0] moved_before = step_begin ? 34'd0 : moved_q[s0];
  wire [33:0] moved_after = moved_before + step_moved;
  wire [5:0] samples_after = (step_begin ? 6'd0 : samples_q[s0]) + 6'd1;
  wire [32:0] step_rest = step_target - moved_before[32:0];
  wire step_ends = step_slewed && (moved_after == {1'b0, step_target});
  wire [5:0] samples_bound = 6'((step_target + 33'h0_07FF_FFFF) >> 27);
  wire [32:0] headroom = dir_q[s0] ? {1'b0, step_code_freq} : 33'h1_0000_0000 - {1'b0, step_code_freq};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q         <= '0;
      dir_q         <= '0;
      asked_q       <= '0;
      on_q          <= '0;
      target_q      <= '0;
      moved_q       <= '0;
      samples_q     <= '0;
      begin_tick_q  <= '0;
      dump_slewed_q <= '0;
    end else begin
      for (int ch = 0; ch < 3; ch++) begin
        if (age_q[ch] != 3'd7) age_q[ch] <= age_q[ch] + 3'd1;
        if (begin_bit[ch] || cancel[ch] || clear[ch]) asked_q[ch] <= 1'b0;
        if (clear[ch]) on_q[ch] <= 1'b0;
        if (accept[ch]) begin
          age_q[ch]   <= 3'd1;
          dir_q[ch]   <= req_dir;
          asked_q[ch] <= !cancel[ch] && !clear[ch];
        end
      end
      if (step_slewed) begin
        on_q[s0]      <= !step_ends && !clear[s0];
        target_q[s0]  <= step_target;
        moved_q[s0]   <= moved_after;
        samples_q[s0] <= samples_after;
      end
      if (step_begin) begin
        begin_tick_q[s0] <= tick[31:0];
      end

      // slewed samples of the dump being summed
      if (s0_take && s0_new_dump) begin
        dump_slewed_q[s0] <= step_slewed;
      end else if (s0_take && s0_window && step_slewed) begin
        dump_slewed_q[s0] <= 1'b1;
      end
      if (start_valid) begin
        dump_slewed_q[start_slot] <= 1'b0;
      end
    end
  end

`ifdef TRK_JUMP_PROGRESS
  // every slice of the jump may take its full 2^27
  always @(*) begin
    assume (!step_slewed || headroom >= {1'b0, SLICE_MAX});
  end
`endif

  wire [2:0] busy = u_jump.pend_q | u_jump.active_q;

  always @(posedge clk) begin
    if (rst_n) begin
      // ordering
      refused_by_rule :
      assert (req_refused == (req_valid && (state_q[req_slot] != TRK_RUN || busy[req_slot])));
      refused_changes_nothing :
      assert (u_quiet.pend_q == u_jump.pend_q && u_quiet.active_q == u_jump.active_q &&
              u_quiet.dir_q == u_jump.dir_q && u_quiet.wait_q == u_jump.wait_q &&
              u_quiet.rest_q == u_jump.rest_q && quiet_code_next == step_code_next &&
              quiet_chip == step_chip && quiet_slewed == step_slewed && quiet_begin == step_begin);
      one_jump_per_channel : assert ((u_jump.pend_q & u_jump.active_q) == 3'b000);
      jump_only_in_run :
      assert ((!busy[0] || state_q[0] == TRK_RUN) && (!busy[1] || state_q[1] == TRK_RUN) &&
              (!busy[2] || state_q[2] == TRK_RUN));
      slews_only_when_asked : assert (!step_begin || asked_q[s0]);
      slews_only_in_jump : assert (!step_slewed || step_begin || on_q[s0]);
      begun_jump_slews : assert (!(step_begin && on_q[s0]));
      pending_matches : assert (u_jump.pend_q == asked_q && u_jump.active_q == on_q);
      plain_step_outside_jump : assert (step_slewed || step_total == step_plain);
      slice_bounded : assert (!step_slewed || step_moved <= {1'b0, lesser(SLICE_MAX, headroom)});
      slice_by_step_rule :
      assert (!step_slewed || step_moved == {1'b0, lesser(step_rest, lesser(SLICE_MAX, headroom))});
      never_past_half_period : assert (!step_slewed || moved_after <= {1'b0, step_target});
      half_period_kept :
      assert ((!on_q[0] || moved_q[0] < {1'b0, target_q[0]}) &&
              (!on_q[1] || moved_q[1] < {1'b0, target_q[1]}) &&
              (!on_q[2] || moved_q[2] < {1'b0, target_q[2]}));
      // progress
      begins_after_delay : assert (!step_begin || age_q[s0] >= 3'd4);
      begins_at_first_sample : assert (!(s0_take && asked_q[s0] && age_q[s0] >= 3'd4) || step_begin);
      jump_tick_of_first_sample :
      assert (u_page.jump_tick_q[0] == begin_tick_q[0] && u_page.jump_tick_q[1] == begin_tick_q[1] &&
              u_page.jump_tick_q[2] == begin_tick_q[2]);
      dump_flag_iff_slewed :
      assert (!(s0_take && s0_close) || s0_meta[TRK_META_FLAGS_LSB+TRK_FLAG_JUMP] == dump_slewed_q[s0]);
`ifdef TRK_JUMP_PROGRESS
      samples_within_bound : assert (!step_slewed || samples_after <= samples_bound);
      ends_at_bound : assert (!step_slewed || (step_ends == (samples_after == samples_bound)));
`endif
    end
  end

  // CODE_FREQ moves only with a write, a loop-assist update or a hand-off
  logic [95:0] code_freq_last_q;
  logic [2:0] freq_write_q;
  wire [2:0] freq_write = (nco_valid ? (3'b001 << nco_slot) : 3'b000) |
      ((start_valid && start_ho) ? (3'b001 << start_slot) : 3'b000) |
      ((wr_en && wr_word == TRK_W_CODE_FREQ) ? (3'b001 << wr_slot) : 3'b000);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_freq_last_q <= '0;
      freq_write_q     <= '0;
    end else begin
      code_freq_last_q <= page_code_freq;
      freq_write_q     <= freq_write;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !formal_init_q) begin
      code_freq_by_write_only :
      assert ((freq_write_q[0] || page_code_freq[31:0] == code_freq_last_q[31:0]) &&
              (freq_write_q[1] || page_code_freq[63:32] == code_freq_last_q[63:32]) &&
              (freq_write_q[2] || page_code_freq[95:64] == code_freq_last_q[95:64]));
    end
  end

  // Induction helpers
  always @(posedge clk) begin
    if (rst_n) begin
      inv_slot_range : assert (s0 != 2'd3);
      inv_rest :
      assert ((!on_q[0] || u_jump.rest_q[0] == target_q[0] - moved_q[0][32:0]) &&
              (!on_q[1] || u_jump.rest_q[1] == target_q[1] - moved_q[1][32:0]) &&
              (!on_q[2] || u_jump.rest_q[2] == target_q[2] - moved_q[2][32:0]));
      inv_dir : assert ((busy & (u_jump.dir_q ^ dir_q)) == 3'b000);
      inv_wait :
      assert ((!asked_q[0] || {1'b0, u_jump.wait_q[0]} == ((age_q[0] >= 3'd4) ? 3'd0 : 3'd4 - age_q[0])) &&
              (!asked_q[1] || {1'b0, u_jump.wait_q[1]} == ((age_q[1] >= 3'd4) ? 3'd0 : 3'd4 - age_q[1])) &&
              (!asked_q[2] || {1'b0, u_jump.wait_q[2]} == ((age_q[2] >= 3'd4) ? 3'd0 : 3'd4 - age_q[2])));
      inv_target :
      assert ((!on_q[0] || target_q[0] <= 33'h1_0000_0000) && (!on_q[1] || target_q[1] <= 33'h1_0000_0000) &&
              (!on_q[2] || target_q[2] <= 33'h1_0000_0000));
      inv_dump_flag :
      assert (u_epoch.jump_q[0] == dump_slewed_q[0] && u_epoch.jump_q[1] == dump_slewed_q[1] &&
              u_epoch.jump_q[2] == dump_slewed_q[2]);
      inv_samples_progress :
      assert ((!on_q[0] || moved_q[0] <= {1'b0, target_q[0]}) &&
              (!on_q[1] || moved_q[1] <= {1'b0, target_q[1]}) &&
              (!on_q[2] || moved_q[2] <= {1'b0, target_q[2]}));
`ifdef TRK_JUMP_PROGRESS
      inv_samples :
      assert ((!on_q[0] || moved_q[0] == {samples_q[0], 27'd0}) &&
              (!on_q[1] || moved_q[1] == {samples_q[1], 27'd0}) &&
              (!on_q[2] || moved_q[2] == {samples_q[2], 27'd0}));
`endif
    end
  end

  // reachability
  always @(posedge clk) begin
    if (rst_n) begin
      cover_jump_ends : cover (step_ends && dir_q[s0] == 1'b0);
      cover_cancelled : cover (asked_q[0] && cancel[0]);
      cover_refused_busy : cover (req_refused && busy[req_slot]);
      cover_flagged_dump : cover (s0_take && s0_close && s0_meta[TRK_META_FLAGS_LSB+TRK_FLAG_JUMP]);
    end
  end

endmodule
