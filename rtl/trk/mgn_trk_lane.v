// One tracking lane: three channels that take turns on one datapath.
// In its slot cycle a channel reads its next stream sample, runs its state
// machine, steps both NCOs and its generator, and writes everything back
// before its next turn three cycles later. The sample then flows through
// the carrier wipe and the correlators, four stages behind.

module mgn_trk_lane (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [519:0] buf_a,
    input  wire [519:0] buf_b,
    input  wire [  4:0] buf_a_wr,
    input  wire [  4:0] buf_b_wr,
    input  wire         epoch_arm,
    input  wire [  1:0] epoch_silent,
    input  wire [ 47:0] epoch_tick,
    input  wire         epoch_clear,
    input  wire         start_valid,
    input  wire [  1:0] start_slot,
    input  wire [ 47:0] start_tick,
    input  wire [ 19:0] start_chip,
    input  wire [ 31:0] start_code_phase,
    input  wire [ 31:0] start_carr_phase,
    input  wire         start_ho,
    input  wire [ 31:0] start_carr_freq,
    input  wire [ 31:0] start_code_freq,
    input  wire         stop_valid,
    input  wire [  1:0] stop_slot,
    input  wire [ 47:0] stop_tick,
    input  wire         refused_valid,
    input  wire [  1:0] refused_slot,
    input  wire [  3:0] refused_reason,
    input  wire [  1:0] check_slot,
    input  wire         check_ho,
    input  wire [ 31:0] check_code_freq,
    output wire [  3:0] check_reason,
    input  wire         jump_valid,
    input  wire [  1:0] jump_slot,
    input  wire         jump_dir,
    input  wire         bump_valid,
    input  wire [  1:0] bump_slot,
    input  wire         nco_valid,
    input  wire [  1:0] nco_slot,
    input  wire [  3:0] nco_gen,
    input  wire [ 31:0] nco_carr_freq,
    input  wire [ 31:0] nco_code_freq,
    input  wire         sync_valid,
    input  wire [  1:0] sync_slot,
    input  wire [  4:0] sync_ms,
    input  wire         wr_en,
    input  wire [  1:0] wr_slot,
    input  wire [  4:0] wr_word,
    input  wire [ 31:0] wr_data,
    input  wire [  1:0] rd_slot,
    input  wire [  5:0] rd_sel,
    output reg  [ 31:0] rd_data,
    input  wire         rd_mark,
    output wire [319:0] view_sums,
    output wire [ 72:0] view_meta,
    output wire [ 63:0] view_freq,
    input  wire         sent,
    output wire [  2:0] pend,
    output wire [  2:0] unread,
    output wire [  5:0] state,
    output wire [ 11:0] gen,
    output wire [  2:0] latched,
    output wire [  2:0] latch_set,
    output wire [  2:0] passed,
    output wire         ev_dump,
    output wire         ev_overrun,
    output wire         ev_missed,
    output wire         ev_gap,
    output wire         ev_start,
    output wire         ev_abandon,
    output wire [  1:0] ev_slot,
    output wire         mem_req,
    output wire [ 12:0] mem_addr,
    output wire         mem_seek,
    output wire [  7:0] mem_age,
    input  wire         mem_gnt,
    input  wire         mem_rvalid,
    input  wire [ 31:0] mem_rdata
);

  `include "mgn_defs.vh"
  `include "mgn_trk_defs.vh"
  `include "mgn_tick.vh"

  localparam integer LANE_CH = 3;

  // registers and state of three channels
  reg [ 1:0] state_q     [0:LANE_CH-1];
  reg [ 3:0] gen_q       [0:LANE_CH-1];
  reg        stream_q    [0:LANE_CH-1];
  reg [ 4:0] rd_q        [0:LANE_CH-1];
  reg [47:0] start_tick_q[0:LANE_CH-1];
  reg [47:0] stop_tick_q [0:LANE_CH-1];
  reg        stop_armed_q[0:LANE_CH-1];
  reg        seek_done_q [0:LANE_CH-1];
  reg [63:0] carr_q      [0:LANE_CH-1];
  reg [31:0] code_q      [0:LANE_CH-1];
  reg [ 3:0] sticky_q    [0:LANE_CH-1];
  reg [31:0] latch_chip_q[0:LANE_CH-1];
  reg [31:0] latch_code_q[0:LANE_CH-1];
  reg [63:0] latch_carr_q[0:LANE_CH-1];
  reg [ 2:0] latch_hit_q;
  reg [ 2:0] passed_q;


  // slot counter
  // Each lane keeps its own copy to hold the slot select's fanout inside the
  // lane. All copies leave reset at slot 0, so they stay in step.
  reg [ 1:0] lane_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_slot_q <= 2'd0;
    end else begin
      lane_slot_q <= (lane_slot_q == 2'd2) ? 2'd0 : lane_slot_q + 2'd1;
    end
  end

  wire [ 1:0] s0 = lane_slot_q;

  // channel page words
  wire [95:0] page_ctrl;
  wire [95:0] page_carr_freq;
  wire [95:0] page_code_freq;
  wire [59:0] page_epoch_steps;
  wire [95:0] page_spacing;
  wire [59:0] page_data_bits;
  wire [31:0] page_rd_data;
  wire [31:0] ctrl_word        [0:LANE_CH-1];
  wire [31:0] carr_freq_word   [0:LANE_CH-1];
  wire [31:0] code_freq_word   [0:LANE_CH-1];
  wire [31:0] spacing_word     [0:LANE_CH-1];
  wire [19:0] data_bits_word   [0:LANE_CH-1];

  genvar word_slot;
  generate
    for (word_slot = 0; word_slot < LANE_CH; word_slot = word_slot + 1) begin : g_word
      assign ctrl_word[word_slot]      = page_ctrl[word_slot*32+:32];
      assign carr_freq_word[word_slot] = page_carr_freq[word_slot*32+:32];
      assign code_freq_word[word_slot] = page_code_freq[word_slot*32+:32];
      assign spacing_word[word_slot]   = page_spacing[word_slot*32+:32];
      assign data_bits_word[word_slot] = page_data_bits[word_slot*20+:20];
    end
  endgenerate

  // code generator slice
  wire [31:0] cgen_rd_data;
  wire        cgen_done;
  wire [ 1:0] cgen_done_slot;
  wire [ 9:0] run_hist;
  wire [19:0] run_index;
  wire        run_prompt_slot;
  wire [10:0] run_period;
  wire        run_epoch_begin;
  reg         run_take;
  reg         run_step;
  reg         seek_cancel;
  wire [31:0] start_ctrl = `TRK_PICK3(ctrl_word, start_slot);
  wire [11:0] slot_boc_k;
  wire [ 2:0] slot_boc_cos;
  wire [ 2:0] slot_mem_range;
  wire [ 2:0] slot_mem_ovl;


  mgn_cgen_lane u_cgen (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_wr_en(wr_en && wr_word >= TRK_W_GEN_CTRL && wr_word <= TRK_W_OVERLAY),
      .cfg_wr_slot(wr_slot),
      .cfg_wr_word(wr_word[2:0] - TRK_W_GEN_CTRL[2:0]),
      .cfg_wr_data(wr_data),
      .cfg_rd_slot(rd_slot),
      .cfg_rd_word(rd_sel[2:0] - TRK_W_GEN_CTRL[2:0]),
      .cfg_rd_data(cgen_rd_data),
      .cfg_epoch_steps(page_epoch_steps),
      .seek_req(start_valid),
      .seek_req_slot(start_slot),
      .seek_req_chip(start_chip),
      .seek_req_period(start_ctrl[TRK_CTRL_PERIOD_LSB+:MGN_OVL_PERIOD_W]),
      .seek_req_pilot(start_ctrl[TRK_CTRL_PILOT]),
      .seek_req_slot_sel(start_ctrl[TRK_CTRL_SLOT_LSB+:2] == 2'd3 ?
                         2'd0 : start_ctrl[TRK_CTRL_SLOT_LSB+:2]),
      .seek_cancel(seek_cancel),
      .seek_cancel_slot(s0),
      .seek_done(cgen_done),
      .seek_done_slot(cgen_done_slot),
      .run_slot(s0),
      .run_take(run_take),
      .run_step(run_step),
      .run_hist(run_hist),
      .run_index(run_index),
      .run_prompt_slot(run_prompt_slot),
      .run_period(run_period),
      .run_epoch_begin(run_epoch_begin),
      .slot_boc_k(slot_boc_k),
      .slot_boc_cos(slot_boc_cos),
      .slot_mem_range(slot_mem_range),
      .slot_mem_ovl(slot_mem_ovl),
      .mem_req(mem_req),
      .mem_addr(mem_addr),
      .mem_seek(mem_seek),
      .mem_age(mem_age),
      .mem_gnt(mem_gnt),
      .mem_rvalid(mem_rvalid),
      .mem_rdata(mem_rdata)
  );

  // stream sample of the slot
  wire                   s0_stream = `TRK_PICK3(stream_q, s0);
  wire [            4:0] s0_wr = s0_stream ? buf_b_wr : buf_a_wr;
  wire [            4:0] s0_waiting = s0_wr - `TRK_PICK3(rd_q, s0);
  wire                   s0_skip = (s0_waiting > TRK_BUF_DEPTH[4:0]);
  wire [            4:0] s0_rd = s0_skip ? s0_wr - TRK_BUF_DEPTH[4:0] : `TRK_PICK3(rd_q, s0);
  wire                   s0_avail = (s0_waiting != 5'd0);
  wire [          519:0] s0_buf = s0_stream ? buf_b : buf_a;
  wire [TRK_ENTRY_W-1:0] s0_entry = s0_buf[s0_rd[2:0]*TRK_ENTRY_W+:TRK_ENTRY_W];
  wire [            7:0] s0_i = s0_entry[7:0];
  wire [            7:0] s0_q = s0_entry[15:8];
  wire [           47:0] s0_tick = s0_entry[63:16];
  wire                   s0_gap_flag = s0_entry[64];

  // tick comparisons, in tick order
  wire                   s0_at_start = mgn_tick_at_or_after(s0_tick, `TRK_PICK3(start_tick_q, s0));
  wire                   s0_at_stop = mgn_tick_at_or_after(s0_tick, `TRK_PICK3(stop_tick_q, s0));
  wire                   s0_epoch_live = epoch_arm && !epoch_silent[s0_stream];
  wire                   s0_at_epoch = s0_epoch_live && (s0_tick == epoch_tick);
  wire                   s0_past_epoch = epoch_arm && mgn_tick_at_or_after(s0_tick, epoch_tick);

  // state machine of the slot
  wire [            1:0] s0_state = `TRK_PICK3(state_q, s0);
  reg  [            1:0] s0_state_next;
  reg                    s0_take;
  reg                    s0_missed;
  reg                    s0_abandon;
  reg                    s0_started;

  always @(*) begin
    s0_state_next = s0_state;
    s0_take       = 1'b0;
    s0_missed     = 1'b0;
    s0_abandon    = 1'b0;
    s0_started    = 1'b0;
    seek_cancel   = 1'b0;
    case (s0_state)
      TRK_SEEK: begin
        if (`TRK_PICK3(stop_armed_q, s0)) begin
          s0_state_next = TRK_IDLE;
          s0_abandon    = 1'b1;
          seek_cancel   = 1'b1;
        end else if (s0_avail && s0_at_start && !`TRK_PICK3(seek_done_q, s0)) begin
          s0_state_next = TRK_IDLE;
          s0_abandon    = 1'b1;
          s0_missed     = 1'b1;
          seek_cancel   = 1'b1;
        end else if (s0_avail && s0_at_start) begin
          s0_state_next = TRK_RUN;
          s0_take       = 1'b1;
          s0_started    = 1'b1;
        end else if (`TRK_PICK3(seek_done_q, s0)) begin
          s0_state_next = TRK_ARMED;
        end
      end
      TRK_ARMED: begin
        if (`TRK_PICK3(stop_armed_q, s0)) begin
          s0_state_next = TRK_IDLE;
          s0_abandon    = 1'b1;
        end else if (s0_avail && s0_at_start) begin
          s0_state_next = TRK_RUN;
          s0_take       = 1'b1;
          s0_started    = 1'b1;
        end
      end
      TRK_RUN: begin
        if (s0_avail && `TRK_PICK3(stop_armed_q, s0) && s0_at_stop) begin
          s0_state_next = TRK_IDLE;
        end else if (s0_avail) begin
          s0_take = 1'b1;
        end
      end
      default: s0_state_next = TRK_IDLE;
    endcase
  end

  // NCO steps
  wire [31:0] s0_code = `TRK_PICK3(code_q, s0);
  wire [63:0] s0_carr = `TRK_PICK3(carr_q, s0);
  wire [31:0] s0_carr_freq = `TRK_PICK3(carr_freq_word, s0);
  wire [31:0] s0_code_freq = `TRK_PICK3(code_freq_word, s0);
  wire [63:0] s0_carr_next = s0_carr + {{32{s0_carr_freq[31]}}, s0_carr_freq};
  wire [15:0] boc_k_wide = {4'd0, slot_boc_k};
  wire [3:0] boc_cos_wide = {1'b0, slot_boc_cos};
  wire [3:0] s0_boc_k = boc_k_wide[s0*4+:4];
  wire [31:0] s0_code_next;
  wire s0_chip;
  wire s0_slewed;
  wire s0_jump_begin;
  wire jump_refused;
  wire [1:0] stop_state = `TRK_PICK3(state_q, stop_slot);
  wire stop_taken = stop_valid && (stop_state != TRK_IDLE);
  wire [2:0] jump_cancel = (start_valid ? (3'b001 << start_slot) : 3'b000) |
      (stop_taken ? (3'b001 << stop_slot) : 3'b000);
  wire [2:0] jump_clear = (s0_state != TRK_IDLE && s0_state_next == TRK_IDLE) ? (3'b001 << s0) : 3'b000;

  mgn_trk_jump u_jump (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (jump_valid),
      .req_slot      (jump_slot),
      .req_dir       (jump_dir),
      .req_running   (`TRK_PICK3(state_q, jump_slot) == TRK_RUN),
      .req_refused   (jump_refused),
      .cancel        (jump_cancel),
      .clear         (jump_clear),
      .step_slot     (s0),
      .step_take     (s0_take),
      .step_code     (s0_code),
      .step_code_freq(s0_code_freq),
      .step_boc_k    (s0_boc_k),
      .step_code_next(s0_code_next),
      .step_chip     (s0_chip),
      .step_slewed   (s0_slewed),
      .step_begin    (s0_jump_begin)
  );

  always @(*) begin
    run_take = s0_take;
    run_step = s0_take && s0_chip;
  end

  mgn_trk_page u_page (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_en          (wr_en),
      .wr_slot        (wr_slot),
      .wr_word        (wr_word),
      .wr_data        (wr_data),
      .nco_valid      (nco_valid && nco_gen == `TRK_PICK3(gen_q, nco_slot)),
      .nco_slot       (nco_slot),
      .nco_carr_freq  (nco_carr_freq),
      .nco_code_freq  (nco_code_freq),
      .ho_valid       (start_valid && start_ho),
      .ho_slot        (start_slot),
      .ho_carr_freq   (start_carr_freq),
      .ho_code_freq   (start_code_freq),
      .take           (s0_take),
      .take_slot      (s0),
      .take_tick      (s0_tick[31:0]),
      .jump_begin     (s0_jump_begin),
      .refused_valid  (refused_valid),
      .refused_slot   (refused_slot),
      .refused_reason (refused_reason),
      .jump_refused   (jump_refused),
      .jump_slot      (jump_slot),
      .check_slot     (check_slot),
      .check_ho       (check_ho),
      .check_code_freq(check_code_freq),
      .check_boc_k    (slot_boc_k),
      .check_mem_range(slot_mem_range),
      .check_mem_ovl  (slot_mem_ovl),
      .check_reason   (check_reason),
      .ctrl           (page_ctrl),
      .carr_freq      (page_carr_freq),
      .code_freq      (page_code_freq),
      .epoch_steps    (page_epoch_steps),
      .spacing        (page_spacing),
      .data_bits      (page_data_bits),
      .rd_slot        (rd_slot),
      .rd_word        (rd_sel[4:0]),
      .rd_data        (page_rd_data)
  );

  // epochs and dump boundaries
  wire [31:0] s0_ctrl = `TRK_PICK3(ctrl_word, s0);
  wire s0_gap = s0_gap_flag || s0_skip;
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
      .epoch_begin      (run_epoch_begin),
      .dump_ms_field    (s0_ctrl[TRK_CTRL_MS_LSB+:5]),
      .data_wipe        (s0_ctrl[TRK_CTRL_DATA]),
      .data_bits        (`TRK_PICK3(data_bits_word, s0)),
      .gen              (`TRK_PICK3(gen_q, s0)),
      .tick             (s0_tick),
      .gap              (s0_gap),
      .slewed           (s0_slewed),
      .boc              (s0_boc_k != 4'd0),
      .start_valid      (start_valid),
      .start_slot       (start_slot),
      .start_pilot      (start_ctrl[TRK_CTRL_PILOT]),
      .start_epoch_field(start_ctrl[TRK_CTRL_EPOCH_MS_LSB+:5]),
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

  // pipeline into the wipe and the correlators
  reg corr_valid_s1;
  reg [1:0] corr_slot_s1;
  reg [7:0] corr_f8_s1;
  reg [9:0] corr_hist_s1;
  reg [8:0] corr_el_s1;
  reg [8:0] corr_v_s1;
  reg corr_negate_s1;
  reg corr_fresh_s1;
  reg corr_close_s1;
  reg [TRK_META_W-1:0] corr_meta_s1;
  reg [3:0] corr_boc_k_s1;
  reg corr_boc_cos_s1;
  reg [63:0] corr_freq_s1;
  reg [7:0] wipe_i_s1;
  reg [7:0] wipe_q_s1;
  reg [5:0] wipe_index_s1;

  wire [31:0] s0_spacing = `TRK_PICK3(spacing_word, s0);
  wire unused_spacing = ^{s0_spacing[31:25], s0_spacing[15:9]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_s1   <= 1'b0;
      corr_slot_s1    <= 2'd0;
      corr_f8_s1      <= 8'd0;
      corr_hist_s1    <= 10'd0;
      corr_el_s1      <= 9'd0;
      corr_v_s1       <= 9'd0;
      corr_negate_s1  <= 1'b0;
      corr_fresh_s1   <= 1'b0;
      corr_close_s1   <= 1'b0;
      corr_meta_s1    <= {TRK_META_W{1'b0}};
      corr_boc_k_s1   <= 4'd0;
      corr_boc_cos_s1 <= 1'b0;
      corr_freq_s1    <= 64'd0;
      wipe_i_s1       <= 8'd0;
      wipe_q_s1       <= 8'd0;
      wipe_index_s1   <= 6'd0;
    end else begin
      corr_valid_s1   <= s0_take && s0_window;
      corr_slot_s1    <= s0;
      corr_f8_s1      <= s0_code[31:24];
      corr_hist_s1    <= run_hist;
      corr_el_s1      <= s0_spacing[TRK_SPACING_EL_LSB+:TRK_SPACING_W];
      corr_v_s1       <= s0_spacing[TRK_SPACING_V_LSB+:TRK_SPACING_W];
      corr_negate_s1  <= s0_negate;
      corr_fresh_s1   <= s0_take && s0_new_dump;
      corr_close_s1   <= s0_take && s0_close;
      corr_meta_s1    <= s0_meta;
      corr_boc_k_s1   <= s0_boc_k;
      corr_boc_cos_s1 <= boc_cos_wide[s0];
      corr_freq_s1    <= {s0_code_freq, s0_carr_freq};
      wipe_i_s1       <= s0_i;
      wipe_q_s1       <= s0_q;
      wipe_index_s1   <= s0_carr[31:26];
    end
  end

  wire [9:0] wipe_i_s4;
  wire [9:0] wipe_q_s4;

  mgn_trk_wipe u_wipe (
      .clk          (clk),
      .rst_n        (rst_n),
      .wipe_i_s1    (wipe_i_s1),
      .wipe_q_s1    (wipe_q_s1),
      .wipe_index_s1(wipe_index_s1),
      .wipe_i_s4    (wipe_i_s4),
      .wipe_q_s4    (wipe_q_s4)
  );

  // dump view of the lowest pending channel
  // The unit top sends the lowest pending channel of the unit, which in the
  // lane it picks is that lane's lowest pending slot. Each lane finds it from
  // its own bits, so no slot select crosses the unit.
  wire [ 1:0] view_slot = pend[0] ? 2'd0 : (pend[1] ? 2'd1 : 2'd2);

  wire [31:0] corr_rd_data;
  wire [15:0] corr_ovr_count;
  wire        corr_ev_close;
  wire        corr_ev_overrun;
  wire [ 1:0] corr_ev_slot;

  mgn_trk_corr u_corr (
      .clk            (clk),
      .rst_n          (rst_n),
      .corr_valid_s1  (corr_valid_s1),
      .corr_slot_s1   (corr_slot_s1),
      .corr_f8_s1     (corr_f8_s1),
      .corr_boc_k_s1  (corr_boc_k_s1),
      .corr_boc_cos_s1(corr_boc_cos_s1),
      .corr_hist_s1   (corr_hist_s1),
      .corr_el_s1     (corr_el_s1),
      .corr_v_s1      (corr_v_s1),
      .corr_negate_s1 (corr_negate_s1),
      .corr_fresh_s1  (corr_fresh_s1),
      .corr_close_s1  (corr_close_s1),
      .corr_meta_s1   (corr_meta_s1),
      .corr_freq_s1   (corr_freq_s1),
      .corr_w_i_s4    (wipe_i_s4),
      .corr_w_q_s4    (wipe_q_s4),
      .view_slot      (view_slot),
      .view_sums      (view_sums),
      .view_meta      (view_meta),
      .view_freq      (view_freq),
      .rd_slot        (rd_slot),
      .rd_word        (rd_sel[4:0]),
      .rd_data        (corr_rd_data),
      .rd_ovr_count   (corr_ovr_count),
      .mark_read      (rd_mark),
      .mark_slot      (rd_slot),
      .sent           (sent),
      .sent_slot      (view_slot),
      .pend           (pend),
      .unread         (unread),
      .ev_close       (corr_ev_close),
      .ev_overrun     (corr_ev_overrun),
      .ev_slot        (corr_ev_slot)
  );

  // register read
  wire [31:0] rd_latch_chip = `TRK_PICK3(latch_chip_q, rd_slot);
  wire [63:0] rd_latch_carr = `TRK_PICK3(latch_carr_q, rd_slot);
  wire [31:0] rd_status = {
    corr_ovr_count,
    `TRK_PICK3(gen_q, rd_slot),
    `TRK_PICK3(sticky_q, rd_slot),
    rd_edge,
    rd_bitsync,
    `TRK_PICK3(state_q, rd_slot)
  };

  always @(*) begin
    rd_data = 32'd0;
    case (rd_sel)
      {1'b0, TRK_W_STATUS} : rd_data = rd_status;
      TRK_SEL_LATCH_CHIP: rd_data = {3'd0, rd_latch_chip[25:21], 3'd0, rd_latch_chip[20:0]};
      TRK_SEL_LATCH_PERIOD: rd_data = {21'd0, rd_latch_chip[31:21]};
      TRK_SEL_LATCH_CODE: rd_data = `TRK_PICK3(latch_code_q, rd_slot);
      TRK_SEL_LATCH_CYCLES: rd_data = rd_latch_carr[63:32];
      TRK_SEL_LATCH_CARR: rd_data = rd_latch_carr[31:0];
      default: begin
        if (rd_sel >= {1'b0, TRK_W_GEN_CTRL} && rd_sel <= {1'b0, TRK_W_OVERLAY}) begin
          rd_data = cgen_rd_data;
        end else if (rd_sel >= {1'b0, TRK_W_DUMP_SEQ} && rd_sel <= {1'b0, TRK_W_SUM_LAST}) begin
          rd_data = corr_rd_data;
        end else if (!rd_sel[5]) begin
          rd_data = page_rd_data;
        end
      end
    endcase
  end

  // channel state update
  integer ch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ch = 0; ch < LANE_CH; ch = ch + 1) begin
        state_q[ch]      <= TRK_IDLE;
        gen_q[ch]        <= 4'd0;
        stream_q[ch]     <= 1'b0;
        rd_q[ch]         <= 5'd0;
        start_tick_q[ch] <= 48'd0;
        stop_tick_q[ch]  <= 48'd0;
        stop_armed_q[ch] <= 1'b0;
        seek_done_q[ch]  <= 1'b0;
        carr_q[ch]       <= 64'd0;
        code_q[ch]       <= 32'd0;
        sticky_q[ch]     <= 4'd0;
        latch_chip_q[ch] <= 32'd0;
        latch_code_q[ch] <= 32'd0;
        latch_carr_q[ch] <= 64'd0;
      end
      latch_hit_q <= 3'd0;
      passed_q    <= 3'd0;
    end else begin
      // slot cycle: sample, state machine and NCO steps
      state_q[s0] <= s0_state_next;
      if (s0_state == TRK_IDLE) begin
        rd_q[s0] <= s0_wr;
      end else if (s0_avail) begin
        rd_q[s0] <= s0_rd + 5'd1;
      end
      if (s0_state_next == TRK_IDLE) begin
        stop_armed_q[s0] <= 1'b0;
      end
      if (s0_missed) begin
        sticky_q[s0][TRK_ST_MISSED-TRK_ST_OVERRUN] <= 1'b1;
      end

      if (epoch_clear) begin
        latch_hit_q <= 3'd0;
        passed_q    <= 3'd0;
      end

      if (s0_take) begin
        carr_q[s0] <= s0_carr_next;
        code_q[s0] <= s0_code_next;
        if (s0_gap) begin
          sticky_q[s0][TRK_ST_GAP-TRK_ST_OVERRUN] <= 1'b1;
        end
        if (s0_at_epoch) begin
          latch_chip_q[s0] <= {run_period, run_prompt_slot, run_index};
          latch_code_q[s0] <= s0_code;
          latch_carr_q[s0] <= s0_carr;
          latch_hit_q[s0]  <= 1'b1;
        end
        if (s0_past_epoch) begin
          passed_q[s0] <= 1'b1;
        end
      end

      if (cgen_done) begin
        seek_done_q[cgen_done_slot] <= 1'b1;
      end
      if (corr_ev_overrun) begin
        sticky_q[corr_ev_slot][0] <= 1'b1;
      end
      if (refused_valid) begin
        sticky_q[refused_slot][TRK_ST_REFUSED-TRK_ST_OVERRUN] <= 1'b1;
      end

      if (wr_en && wr_word == TRK_W_STATUS) begin
        sticky_q[wr_slot] <= `TRK_PICK3(sticky_q, wr_slot) & ~wr_data[TRK_ST_GAP:TRK_ST_OVERRUN];
      end

      // commands
      if (stop_valid && `TRK_PICK3(state_q, stop_slot) != TRK_IDLE) begin
        stop_tick_q[stop_slot]  <= stop_tick;
        stop_armed_q[stop_slot] <= 1'b1;
      end
      if (start_valid) begin
        state_q[start_slot]      <= TRK_SEEK;
        stream_q[start_slot]     <= start_ctrl[TRK_CTRL_STREAM];
        rd_q[start_slot]         <= start_ctrl[TRK_CTRL_STREAM] ? buf_b_wr : buf_a_wr;
        start_tick_q[start_slot] <= start_tick;
        stop_armed_q[start_slot] <= 1'b0;
        seek_done_q[start_slot]  <= 1'b0;
        carr_q[start_slot]       <= {32'd0, start_carr_phase};
        code_q[start_slot]       <= start_code_phase;
      end

      // generations
      for (ch = 0; ch < LANE_CH; ch = ch + 1) begin
        if ((start_valid && start_slot == ch[1:0]) ||
            (stop_valid && stop_slot == ch[1:0] && state_q[ch] != TRK_IDLE) ||
            (bump_valid && bump_slot == ch[1:0])) begin
          gen_q[ch] <= gen_q[ch] + 4'd1;
        end
      end
    end
  end

  // channels of a silent stream count as passed
  wire [2:0] silent_slots = {
    epoch_silent[stream_q[2]], epoch_silent[stream_q[1]], epoch_silent[stream_q[0]]
  };

  assign state      = {state_q[2], state_q[1], state_q[0]};
  assign gen        = {gen_q[2], gen_q[1], gen_q[0]};
  assign latched    = latch_hit_q;
  assign latch_set  = (s0_take && s0_at_epoch) ? (3'b001 << s0) : 3'b000;
  assign passed     = passed_q | silent_slots;
  assign ev_dump    = corr_ev_close;
  assign ev_overrun = corr_ev_overrun;
  assign ev_missed  = s0_missed;
  assign ev_gap     = s0_take && s0_gap;
  assign ev_start   = s0_started;
  assign ev_abandon = s0_abandon;
  assign ev_slot    = s0;

endmodule
