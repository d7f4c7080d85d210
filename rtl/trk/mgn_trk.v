// Tracking channels: 24 channels as eight lanes of three. The unit top holds
// the two stream buffers, routes commands, hand-offs and loop-assist updates
// to the lanes, sends closed dumps to the loop assist one per cycle, and
// decides when a measurement epoch is complete.
module mgn_trk (
    input  wire         clk_core,
    input  wire         core_rst_n,
    input  wire         ctl_rb_req,
    input  wire         ctl_rb_write,
    input  wire [ 11:0] ctl_rb_addr,
    input  wire [ 31:0] ctl_rb_wdata,
    output wire         trk_rb_ack,
    output wire [ 31:0] trk_rb_rdata,
    output wire         trk_rb_err,
    output wire         trk_irq,
    input  wire         fe_a_out_valid,
    input  wire [  7:0] fe_a_out_i,
    input  wire [  7:0] fe_a_out_q,
    input  wire [ 47:0] fe_a_out_tick,
    input  wire         fe_a_out_gap,
    input  wire [  1:0] fe_a_rate,
    input  wire         fe_b_out_valid,
    input  wire [  7:0] fe_b_out_i,
    input  wire [  7:0] fe_b_out_q,
    input  wire [ 47:0] fe_b_out_tick,
    input  wire         fe_b_out_gap,
    input  wire [  1:0] fe_b_rate,
    input  wire [ 47:0] fe_tick,
    output wire         trk_dump_valid,
    output wire [  4:0] trk_dump_ch,
    output wire [  3:0] trk_dump_gen,
    output wire [ 47:0] trk_dump_tick,
    output wire [  4:0] trk_dump_ms,
    output wire [  4:0] trk_dump_flags,
    output wire         trk_dump_boc,
    output wire [  4:0] trk_dump_epoch,
    output wire [ 31:0] trk_dump_e_i,
    output wire [ 31:0] trk_dump_e_q,
    output wire [ 31:0] trk_dump_p_i,
    output wire [ 31:0] trk_dump_p_q,
    output wire [ 31:0] trk_dump_l_i,
    output wire [ 31:0] trk_dump_l_q,
    output wire [ 31:0] trk_dump_ve_i,
    output wire [ 31:0] trk_dump_ve_q,
    output wire [ 31:0] trk_dump_vl_i,
    output wire [ 31:0] trk_dump_vl_q,
    output wire [ 31:0] trk_dump_carr_freq,
    output wire [ 31:0] trk_dump_code_freq,
    input  wire         lpa_nco_valid,
    input  wire [  4:0] lpa_nco_ch,
    input  wire [  3:0] lpa_nco_gen,
    input  wire [ 31:0] lpa_nco_carr_freq,
    input  wire [ 31:0] lpa_nco_code_freq,
    output wire [ 95:0] trk_gen,
    input  wire         lpa_gen_bump,
    input  wire [  4:0] lpa_gen_bump_ch,
    input  wire         lpa_bitsync_valid,
    input  wire [  4:0] lpa_bitsync_ch,
    input  wire [  4:0] lpa_bitsync_ms,
    input  wire         lpa_ho_valid,
    input  wire [  4:0] lpa_ho_ch,
    input  wire [ 47:0] lpa_ho_tick,
    input  wire [ 19:0] lpa_ho_chip,
    input  wire [ 31:0] lpa_ho_code_phase,
    input  wire [ 31:0] lpa_ho_code_freq,
    input  wire [ 31:0] lpa_ho_carr_freq,
    input  wire [ 31:0] lpa_ho_carr_phase,
    output wire         trk_ho_ack,
    output wire [  2:0] trk_ho_err,
    input  wire         lpa_jump_valid,
    input  wire [  4:0] lpa_jump_ch,
    input  wire [  3:0] lpa_jump_gen,
    input  wire         lpa_jump_dir,
    input  wire [ 47:0] lpa_epoch_tick,
    input  wire         lpa_epoch_arm,
    output wire         trk_epoch_done,
    output wire [  7:0] trk_mem_req,
    output wire [103:0] trk_mem_addr,
    output wire [  7:0] trk_mem_seek,
    output wire [ 63:0] trk_mem_age,
    input  wire [  7:0] cgen_mem_gnt,
    input  wire [  7:0] cgen_mem_rvalid,
    input  wire [ 31:0] cgen_mem_rdata
);

  `include "mgn_defs.vh"
  `include "mgn_trk_defs.vh"
  `include "mgn_tick.vh"

  localparam integer BUF_BUS_W = TRK_BUF_DEPTH * TRK_ENTRY_W;
  localparam [4:0] CHANNEL_LAST = 5'd23;

  // channel to lane and slot
  function [2:0] lane_of(input [4:0] channel);
    integer lane_index;
    integer slot_index;
    integer index;
    begin
      lane_of = 3'd0;
      for (lane_index = 0; lane_index < MGN_LANES; lane_index = lane_index + 1) begin
        for (slot_index = 0; slot_index < MGN_LANE_CHANNELS; slot_index = slot_index + 1) begin
          index = lane_index * MGN_LANE_CHANNELS + slot_index;
          if ({27'd0, channel} == index) begin
            lane_of = lane_index[2:0];
          end
        end
      end
    end
  endfunction

  function [1:0] slot_of(input [4:0] channel);
    integer lane_index;
    integer slot_index;
    integer index;
    begin
      slot_of = 2'd0;
      for (lane_index = 0; lane_index < MGN_LANES; lane_index = lane_index + 1) begin
        for (slot_index = 0; slot_index < MGN_LANE_CHANNELS; slot_index = slot_index + 1) begin
          index = lane_index * MGN_LANE_CHANNELS + slot_index;
          if ({27'd0, channel} == index) begin
            slot_of = slot_index[1:0];
          end
        end
      end
    end
  endfunction

  // stream buffers
  reg [TRK_ENTRY_W-1:0] buf_a_q[0:TRK_BUF_DEPTH-1];
  reg [TRK_ENTRY_W-1:0] buf_b_q[0:TRK_BUF_DEPTH-1];
  reg [TRK_PTR_W-1:0] buf_a_wr_q;
  reg [TRK_PTR_W-1:0] buf_b_wr_q;
  reg [BUF_BUS_W-1:0] buf_a_bus;
  reg [BUF_BUS_W-1:0] buf_b_bus;
  integer entry;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (entry = 0; entry < TRK_BUF_DEPTH; entry = entry + 1) begin
        buf_a_q[entry] <= {TRK_ENTRY_W{1'b0}};
        buf_b_q[entry] <= {TRK_ENTRY_W{1'b0}};
      end
      buf_a_wr_q <= {TRK_PTR_W{1'b0}};
      buf_b_wr_q <= {TRK_PTR_W{1'b0}};
    end else begin
      if (fe_a_out_valid) begin
        buf_a_q[buf_a_wr_q[TRK_BUF_AW-1:0]] <= {
          fe_a_out_gap, fe_a_out_tick, fe_a_out_q, fe_a_out_i
        };
        buf_a_wr_q <= buf_a_wr_q + 1'b1;
      end
      if (fe_b_out_valid) begin
        buf_b_q[buf_b_wr_q[TRK_BUF_AW-1:0]] <= {
          fe_b_out_gap, fe_b_out_tick, fe_b_out_q, fe_b_out_i
        };
        buf_b_wr_q <= buf_b_wr_q + 1'b1;
      end
    end
  end

  always @(*) begin
    for (entry = 0; entry < TRK_BUF_DEPTH; entry = entry + 1) begin
      buf_a_bus[entry*TRK_ENTRY_W+:TRK_ENTRY_W] = buf_a_q[entry];
      buf_b_bus[entry*TRK_ENTRY_W+:TRK_ENTRY_W] = buf_b_q[entry];
    end
  end

  // register window
  wire         lane_wr_en;
  wire [  2:0] lane_wr_lane;
  wire [  1:0] lane_wr_slot;
  wire [  4:0] lane_wr_word;
  wire [ 31:0] lane_wr_data;
  wire [  2:0] lane_rd_lane;
  wire [  1:0] lane_rd_slot;
  wire [  5:0] lane_rd_sel;
  wire         lane_rd_mark;
  wire [255:0] lane_rd_data;
  wire [ 47:0] chan_state;
  wire [ 23:0] chan_running;
  wire [ 23:0] chan_unread;
  wire [ 23:0] chan_latched;
  wire [ 23:0] chan_latch_set;
  wire [ 23:0] chan_both;
  wire [ 23:0] chan_passed;
  wire [ 23:0] chan_pend;
  wire [  5:0] irq_events;
  wire         cmd_valid;
  wire [  4:0] cmd_ch;
  wire [  1:0] cmd_op;
  wire [ 47:0] cmd_tick;
  wire [ 19:0] cmd_chip;
  wire [ 31:0] cmd_code_phase;
  wire [ 31:0] cmd_carr_phase;
  wire         cmd_dir;
  reg  [ 47:0] epoch_done_tick_q;

  mgn_trk_regs u_regs (
      .clk            (clk_core),
      .rst_n          (core_rst_n),
      .ctl_rb_req     (ctl_rb_req),
      .ctl_rb_write   (ctl_rb_write),
      .ctl_rb_addr    (ctl_rb_addr),
      .ctl_rb_wdata   (ctl_rb_wdata),
      .trk_rb_ack     (trk_rb_ack),
      .trk_rb_rdata   (trk_rb_rdata),
      .trk_rb_err     (trk_rb_err),
      .lane_wr_en     (lane_wr_en),
      .lane_wr_lane   (lane_wr_lane),
      .lane_wr_slot   (lane_wr_slot),
      .lane_wr_word   (lane_wr_word),
      .lane_wr_data   (lane_wr_data),
      .lane_rd_lane   (lane_rd_lane),
      .lane_rd_slot   (lane_rd_slot),
      .lane_rd_sel    (lane_rd_sel),
      .lane_rd_mark   (lane_rd_mark),
      .lane_rd_data   (lane_rd_data),
      .chan_state     (chan_state),
      .chan_running   (chan_running),
      .chan_unread    (chan_unread),
      .latch_set      (chan_latch_set),
      .latch_hit      (chan_latched),
      .epoch_done     (trk_epoch_done),
      .chan_both      (chan_both),
      .epoch_done_tick(epoch_done_tick_q),
      .irq_events     (irq_events),
      .cmd_valid      (cmd_valid),
      .cmd_ch         (cmd_ch),
      .cmd_op         (cmd_op),
      .cmd_tick       (cmd_tick),
      .cmd_chip       (cmd_chip),
      .cmd_code_phase (cmd_code_phase),
      .cmd_carr_phase (cmd_carr_phase),
      .cmd_dir        (cmd_dir),
      .trk_irq        (trk_irq)
  );

  wire [63:0] chan_state_wide = {16'd0, chan_state};

  // start checks of the channel that starts in this cycle
  // A hand-off and a firmware start never meet in one cycle, because firmware
  // commands wait while a hand-off arrives, so one check serves both.
  wire [31:0] lane_check_reason;
  reg         fw_valid_q;
  reg  [ 4:0] fw_ch_q;
  wire [ 4:0] check_ch = lpa_ho_valid ? lpa_ho_ch : fw_ch_q;
  wire [ 2:0] check_lane = lane_of(check_ch);
  wire [ 1:0] check_slot = slot_of(check_ch);
  wire [ 3:0] check_reason = lane_check_reason[check_lane*4+:4];
  wire        check_ok = (check_reason == TRK_REFUSE_NONE);

  // firmware commands wait one cycle, and longer while a hand-off or a jump arrives
  reg  [ 1:0] fw_op_q;
  reg         fw_dir_q;
  reg  [47:0] fw_tick_q;
  reg  [19:0] fw_chip_q;
  reg  [31:0] fw_code_q;
  reg  [31:0] fw_carr_q;

  wire        fw_apply = fw_valid_q && !lpa_ho_valid && !lpa_jump_valid;
  wire        fw_idle = (chan_state_wide[fw_ch_q*2+:2] == TRK_IDLE);
  wire        fw_start = fw_apply && fw_op_q == TRK_OP_START && fw_idle && check_ok;
  wire        fw_refuse = fw_apply && fw_op_q == TRK_OP_START && !(fw_idle && check_ok);
  wire [ 3:0] fw_refuse_reason = fw_idle ? check_reason : TRK_REFUSE_BUSY;
  wire        fw_stop = fw_apply && fw_op_q == TRK_OP_STOP;
  wire        fw_jump = fw_apply && fw_op_q == TRK_OP_JUMP;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fw_valid_q <= 1'b0;
      fw_ch_q    <= 5'd0;
      fw_op_q    <= 2'd0;
      fw_dir_q   <= 1'b0;
      fw_tick_q  <= 48'd0;
      fw_chip_q  <= 20'd0;
      fw_code_q  <= 32'd0;
      fw_carr_q  <= 32'd0;
    end else begin
      if (fw_apply) begin
        fw_valid_q <= 1'b0;
      end
      if (cmd_valid) begin
        fw_valid_q <= 1'b1;
        fw_ch_q    <= cmd_ch;
        fw_op_q    <= cmd_op;
        fw_dir_q   <= cmd_dir;
        fw_tick_q  <= cmd_tick;
        fw_chip_q  <= cmd_chip;
        fw_code_q  <= cmd_code_phase;
        fw_carr_q  <= cmd_carr_phase;
      end
    end
  end

  // hand-off
  reg ho_pend_q;
  reg [4:0] ho_ch_q;
  reg ho_refuse_late_q;
  reg [2:0] ho_late_err_q;
  reg ho_ack_q;
  reg [2:0] ho_err_q;

  wire [31:0] chan_both_wide = {8'd0, chan_both};
  wire ho_in_range = (lpa_ho_ch <= CHANNEL_LAST);
  wire ho_free = lpa_ho_valid && ho_in_range && !ho_pend_q &&
      (chan_state_wide[lpa_ho_ch*2+:2] == TRK_IDLE);
  wire ho_both = chan_both_wide[lpa_ho_ch];
  wire ho_accept = ho_free && !ho_both && check_ok;
  wire ho_refuse = lpa_ho_valid && !ho_accept;
  wire [2:0] ho_refuse_err = !ho_free ? TRK_HO_BUSY : (ho_both ? TRK_HO_MODE : TRK_HO_CONFIG);
  wire [3:0] ho_refuse_reason = !ho_free ? TRK_REFUSE_BUSY :
      (ho_both ? TRK_REFUSE_BOTH : check_reason);

  wire [7:0] lane_ev_start;
  wire [7:0] lane_ev_abandon;
  wire [15:0] lane_ev_slot;
  wire [2:0] ho_lane = lane_of(ho_ch_q);
  wire [1:0] ho_slot = slot_of(ho_ch_q);
  wire ho_hit = (lane_ev_slot[ho_lane*2+:2] == ho_slot);
  wire ho_started = ho_pend_q && ho_hit && lane_ev_start[ho_lane];
  wire ho_abandoned = ho_pend_q && ho_hit && lane_ev_abandon[ho_lane];
  wire ho_resolve = ho_started || ho_abandoned;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ho_pend_q        <= 1'b0;
      ho_ch_q          <= 5'd0;
      ho_refuse_late_q <= 1'b0;
      ho_late_err_q    <= TRK_HO_BUSY;
      ho_ack_q         <= 1'b0;
      ho_err_q         <= TRK_HO_OK;
    end else begin
      ho_ack_q <= 1'b0;
      ho_err_q <= TRK_HO_OK;
      ho_refuse_late_q <= 1'b0;
      if (ho_resolve) begin
        ho_pend_q <= 1'b0;
        ho_ack_q <= 1'b1;
        ho_err_q <= ho_started ? TRK_HO_OK : TRK_HO_MISSED;
        ho_refuse_late_q <= ho_refuse;
        ho_late_err_q <= ho_refuse_err;
      end else if (ho_refuse || ho_refuse_late_q) begin
        ho_ack_q <= 1'b1;
        ho_err_q <= ho_refuse_late_q ? ho_late_err_q : ho_refuse_err;
        ho_refuse_late_q <= ho_refuse && ho_refuse_late_q;
        ho_late_err_q <= ho_refuse_err;
      end
      if (ho_accept) begin
        ho_pend_q <= 1'b1;
        ho_ch_q   <= lpa_ho_ch;
      end
    end
  end

  assign trk_ho_ack = ho_ack_q;
  assign trk_ho_err = ho_err_q;

  // start, stop and refusal buses
  wire start_go = ho_accept || fw_start;
  wire [4:0] start_ch = ho_accept ? lpa_ho_ch : fw_ch_q;
  wire [47:0] start_tick = ho_accept ? lpa_ho_tick : fw_tick_q;
  wire [19:0] start_chip = ho_accept ? lpa_ho_chip : fw_chip_q;
  wire [31:0] start_code = ho_accept ? lpa_ho_code_phase : fw_code_q;
  wire [31:0] start_carr = ho_accept ? lpa_ho_carr_phase : fw_carr_q;
  wire [2:0] start_lane = lane_of(start_ch);
  wire [1:0] start_slot = slot_of(start_ch);
  wire [2:0] stop_lane = lane_of(fw_ch_q);
  wire [1:0] stop_slot = slot_of(fw_ch_q);
  wire refuse_go = fw_refuse || (lpa_ho_valid && ho_in_range && !ho_accept);
  wire [4:0] refuse_ch = fw_refuse ? fw_ch_q : lpa_ho_ch;
  wire [3:0] refuse_reason = fw_refuse ? fw_refuse_reason : ho_refuse_reason;
  wire [2:0] refuse_lane = lane_of(refuse_ch);
  wire [1:0] refuse_slot = slot_of(refuse_ch);
  wire [2:0] bump_lane = lane_of(lpa_gen_bump_ch);
  wire [1:0] bump_slot = slot_of(lpa_gen_bump_ch);
  wire [2:0] nco_lane = lane_of(lpa_nco_ch);
  wire [1:0] nco_slot = slot_of(lpa_nco_ch);
  wire [2:0] sync_lane = lane_of(lpa_bitsync_ch);
  wire [1:0] sync_slot = slot_of(lpa_bitsync_ch);
  wire bump_ok = lpa_gen_bump && (lpa_gen_bump_ch <= CHANNEL_LAST);
  wire nco_ok = lpa_nco_valid && (lpa_nco_ch <= CHANNEL_LAST);
  wire sync_ok = lpa_bitsync_valid && (lpa_bitsync_ch <= CHANNEL_LAST);

  // code jumps: the loop assist's for the channel's current generation, else firmware's
  wire lpa_jump_in_range = (lpa_jump_ch <= CHANNEL_LAST);
  wire [4:0] lpa_jump_index = lpa_jump_in_range ? lpa_jump_ch : 5'd0;
  wire lpa_jump_ok = lpa_jump_valid && lpa_jump_in_range &&
      (trk_gen[lpa_jump_index*4+:4] == lpa_jump_gen);
  wire jump_go = lpa_jump_ok || fw_jump;
  wire [4:0] jump_ch = lpa_jump_valid ? lpa_jump_ch : fw_ch_q;
  wire jump_dir = lpa_jump_valid ? lpa_jump_dir : fw_dir_q;
  wire [2:0] jump_lane = lane_of(jump_ch);
  wire [1:0] jump_slot = slot_of(jump_ch);

  // dump scanner: lowest pending channel first
  reg scan_valid;
  reg [2:0] scan_lane;
  reg [4:0] scan_ch;
  integer scan_lane_index;
  integer scan_slot_index;
  reg [4:0] scan_index;

  always @(*) begin
    scan_valid = 1'b0;
    scan_lane  = 3'd0;
    scan_ch    = 5'd0;
    for (
        scan_lane_index = MGN_LANES - 1; scan_lane_index >= 0; scan_lane_index = scan_lane_index - 1
    ) begin
      for (
          scan_slot_index = MGN_LANE_CHANNELS - 1;
          scan_slot_index >= 0;
          scan_slot_index = scan_slot_index - 1
      ) begin
        scan_index = scan_lane_index[4:0] * 5'd3 + scan_slot_index[4:0];
        if (chan_pend[scan_index]) begin
          scan_valid = 1'b1;
          scan_lane  = scan_lane_index[2:0];
          scan_ch    = scan_index;
        end
      end
    end
  end

  // epochs
  // A stream with no sample at or after the epoch tick by the time the entry
  // tick is TRK_EPOCH_SILENT_TICKS past it is silent for that epoch, so that a
  // disabled or idle stream cannot hold the time base. The slowest stream
  // output (2.046 Msps) is 40 cycles behind its entry, far inside the bound.
  localparam [MGN_TICK_W-1:0] TRK_EPOCH_SILENT_TICKS = 48'd64;

  reg epoch_seen_q;
  reg [MGN_TICK_W-1:0] epoch_prev_q;
  reg [MGN_TICK_W-1:0] epoch_silent_tick_q;
  reg epoch_pend_q;
  reg epoch_pass_a_q;
  reg epoch_pass_b_q;
  reg epoch_silent_a_q;
  reg epoch_silent_b_q;
  reg epoch_done_q;

  wire epoch_new = lpa_epoch_arm && (!epoch_seen_q || lpa_epoch_tick != epoch_prev_q);

  // stream samples at or after the armed tick
  wire epoch_sample_a = lpa_epoch_arm && fe_a_out_valid && mgn_tick_at_or_after(
      fe_a_out_tick, lpa_epoch_tick
  );
  wire epoch_sample_b = lpa_epoch_arm && fe_b_out_valid && mgn_tick_at_or_after(
      fe_b_out_tick, lpa_epoch_tick
  );

  // flags of the armed tick, none in the cycle it changes
  wire epoch_pass_a = epoch_pass_a_q && !epoch_new;
  wire epoch_pass_b = epoch_pass_b_q && !epoch_new;
  wire epoch_silent_a = epoch_silent_a_q && !epoch_new;
  wire epoch_silent_b = epoch_silent_b_q && !epoch_new;
  wire epoch_overdue = lpa_epoch_arm && epoch_seen_q && !epoch_new && mgn_tick_at_or_after(
      fe_tick, epoch_silent_tick_q
  );

  // lanes count the channels of a silent stream as passed
  wire epoch_chan_ok = ((chan_running & ~chan_passed) == 24'd0);
  wire epoch_complete = epoch_pend_q && !epoch_new &&
      (epoch_pass_a_q || epoch_silent_a_q) && (epoch_pass_b_q || epoch_silent_b_q) &&
      epoch_chan_ok;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      epoch_seen_q        <= 1'b0;
      epoch_prev_q        <= {MGN_TICK_W{1'b0}};
      epoch_silent_tick_q <= {MGN_TICK_W{1'b0}};
      epoch_pend_q        <= 1'b0;
      epoch_pass_a_q      <= 1'b0;
      epoch_pass_b_q      <= 1'b0;
      epoch_silent_a_q    <= 1'b0;
      epoch_silent_b_q    <= 1'b0;
      epoch_done_q        <= 1'b0;
      epoch_done_tick_q   <= {MGN_TICK_W{1'b0}};
    end else begin
      epoch_done_q <= epoch_complete;
      if (epoch_complete) begin
        epoch_pend_q      <= 1'b0;
        epoch_done_tick_q <= epoch_prev_q;
      end
      if (epoch_new) begin
        epoch_seen_q        <= 1'b1;
        epoch_prev_q        <= lpa_epoch_tick;
        epoch_silent_tick_q <= lpa_epoch_tick + TRK_EPOCH_SILENT_TICKS;
        epoch_pend_q        <= 1'b1;
      end

      // a stream either passes the tick or falls silent, never both
      epoch_pass_a_q   <= epoch_pass_a || (epoch_sample_a && !epoch_silent_a);
      epoch_pass_b_q   <= epoch_pass_b || (epoch_sample_b && !epoch_silent_b);
      epoch_silent_a_q <= epoch_silent_a || (epoch_overdue && !epoch_pass_a && !epoch_sample_a);
      epoch_silent_b_q <= epoch_silent_b || (epoch_overdue && !epoch_pass_b && !epoch_sample_b);
    end
  end

  assign trk_epoch_done = epoch_done_q;

  wire unused_rates = ^{fe_a_rate, fe_b_rate};

  // lanes
  wire [7:0] lane_ev_dump;
  wire [7:0] lane_ev_overrun;
  wire [7:0] lane_ev_missed;
  wire [7:0] lane_ev_gap;
  wire [319:0] lane_view_sums[0:MGN_LANES-1];
  wire [TRK_META_W-1:0] lane_view_meta[0:MGN_LANES-1];
  wire [63:0] lane_view_freq[0:MGN_LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < MGN_LANES; lane = lane + 1) begin : g_lane
      localparam [2:0] LANE_INDEX = lane;

      mgn_trk_lane u_lane (
          .clk             (clk_core),
          .rst_n           (core_rst_n),
          .buf_a           (buf_a_bus),
          .buf_b           (buf_b_bus),
          .buf_a_wr        (buf_a_wr_q),
          .buf_b_wr        (buf_b_wr_q),
          .epoch_arm       (lpa_epoch_arm),
          .epoch_silent    ({epoch_silent_b, epoch_silent_a}),
          .epoch_tick      (lpa_epoch_tick),
          .epoch_clear     (epoch_new),
          .start_valid     (start_go && start_lane == LANE_INDEX),
          .start_slot      (start_slot),
          .start_tick      (start_tick),
          .start_chip      (start_chip),
          .start_code_phase(start_code),
          .start_carr_phase(start_carr),
          .start_ho        (ho_accept),
          .start_carr_freq (lpa_ho_carr_freq),
          .start_code_freq (lpa_ho_code_freq),
          .stop_valid      (fw_stop && stop_lane == LANE_INDEX),
          .stop_slot       (stop_slot),
          .stop_tick       (fw_tick_q),
          .refused_valid   (refuse_go && refuse_lane == LANE_INDEX),
          .refused_slot    (refuse_slot),
          .refused_reason  (refuse_reason),
          .check_slot      (check_slot),
          .check_ho        (lpa_ho_valid),
          .check_code_freq (lpa_ho_code_freq),
          .check_reason    (lane_check_reason[lane*4+:4]),
          .jump_valid      (jump_go && jump_lane == LANE_INDEX),
          .jump_slot       (jump_slot),
          .jump_dir        (jump_dir),
          .bump_valid      (bump_ok && bump_lane == LANE_INDEX),
          .bump_slot       (bump_slot),
          .nco_valid       (nco_ok && nco_lane == LANE_INDEX),
          .nco_slot        (nco_slot),
          .nco_gen         (lpa_nco_gen),
          .nco_carr_freq   (lpa_nco_carr_freq),
          .nco_code_freq   (lpa_nco_code_freq),
          .sync_valid      (sync_ok && sync_lane == LANE_INDEX),
          .sync_slot       (sync_slot),
          .sync_ms         (lpa_bitsync_ms),
          .wr_en           (lane_wr_en && lane_wr_lane == LANE_INDEX),
          .wr_slot         (lane_wr_slot),
          .wr_word         (lane_wr_word),
          .wr_data         (lane_wr_data),
          .rd_slot         (lane_rd_slot),
          .rd_sel          (lane_rd_sel),
          .rd_data         (lane_rd_data[lane*32+:32]),
          .rd_mark         (lane_rd_mark && lane_rd_lane == LANE_INDEX),
          .view_sums       (lane_view_sums[lane]),
          .view_meta       (lane_view_meta[lane]),
          .view_freq       (lane_view_freq[lane]),
          .sent            (scan_valid && scan_lane == LANE_INDEX),
          .pend            (chan_pend[lane*3+:3]),
          .unread          (chan_unread[lane*3+:3]),
          .state           (chan_state[lane*6+:6]),
          .gen             (trk_gen[lane*12+:12]),
          .latched         (chan_latched[lane*3+:3]),
          .latch_set       (chan_latch_set[lane*3+:3]),
          .passed          (chan_passed[lane*3+:3]),
          .ev_dump         (lane_ev_dump[lane]),
          .ev_overrun      (lane_ev_overrun[lane]),
          .ev_missed       (lane_ev_missed[lane]),
          .ev_gap          (lane_ev_gap[lane]),
          .ev_start        (lane_ev_start[lane]),
          .ev_abandon      (lane_ev_abandon[lane]),
          .ev_slot         (lane_ev_slot[lane*2+:2]),
          .mem_req         (trk_mem_req[lane]),
          .mem_addr        (trk_mem_addr[lane*13+:13]),
          .mem_seek        (trk_mem_seek[lane]),
          .mem_age         (trk_mem_age[lane*8+:8]),
          .mem_gnt         (cgen_mem_gnt[lane]),
          .mem_rvalid      (cgen_mem_rvalid[lane]),
          .mem_rdata       (cgen_mem_rdata)
      );

      assign chan_running[lane*3+0] = (chan_state[lane*6+0+:2] == TRK_RUN);
      assign chan_running[lane*3+1] = (chan_state[lane*6+2+:2] == TRK_RUN);
      assign chan_running[lane*3+2] = (chan_state[lane*6+4+:2] == TRK_RUN);
    end
  endgenerate

  assign irq_events = {
    epoch_complete,
    |lane_ev_gap,
    refuse_go || (lpa_ho_valid && !ho_in_range),
    |lane_ev_missed,
    |lane_ev_overrun,
    |lane_ev_dump
  };

  // dump port
  // number of a dump's first epoch
  function [4:0] first_epoch(input [4:0] closing, input [4:0] epochs);
    reg [5:0] difference;
    begin
      difference = {1'b0, closing} - {1'b0, epochs};
      if (difference[5]) begin
        difference = difference + TRK_MS_MAX[5:0];
      end
      first_epoch = difference[4:0];
    end
  endfunction

  reg                          dump_valid_q;
  reg [                   4:0] dump_ch_q;
  reg [                   4:0] dump_epoch_q;
  reg [                 319:0] dump_sums_q;
  reg [TRK_META_EPOCH_LSB-1:0] dump_meta_q;
  reg [                  63:0] dump_freq_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      dump_valid_q <= 1'b0;
      dump_ch_q    <= 5'd0;
      dump_epoch_q <= 5'd0;
      dump_sums_q  <= 320'd0;
      dump_meta_q  <= {TRK_META_EPOCH_LSB{1'b0}};
      dump_freq_q  <= 64'd0;
    end else begin
      dump_valid_q <= scan_valid;
      if (scan_valid) begin
        dump_ch_q <= scan_ch;
        dump_epoch_q <= first_epoch(
            lane_view_meta[scan_lane][TRK_META_EPOCH_LSB+:5],
            lane_view_meta[scan_lane][TRK_META_MS_LSB+:5]
        );
        dump_sums_q <= lane_view_sums[scan_lane];
        dump_meta_q <= lane_view_meta[scan_lane][TRK_META_EPOCH_LSB-1:0];
        dump_freq_q <= lane_view_freq[scan_lane];
      end
    end
  end

  assign trk_dump_valid     = dump_valid_q;
  assign trk_dump_ch        = dump_ch_q;
  assign trk_dump_gen       = dump_meta_q[TRK_META_GEN_LSB+:4];
  assign trk_dump_flags     = dump_meta_q[TRK_META_FLAGS_LSB+:TRK_FLAGS_W];
  assign trk_dump_boc       = dump_meta_q[TRK_META_BOC];
  assign trk_dump_ms        = dump_meta_q[TRK_META_DUMP_MS_LSB+:5];
  assign trk_dump_epoch     = dump_epoch_q;
  assign trk_dump_tick      = dump_meta_q[TRK_META_TICK_LSB+:MGN_TICK_W];
  assign trk_dump_ve_i      = dump_sums_q[(2*TRK_TAP_VE)*32+:32];
  assign trk_dump_ve_q      = dump_sums_q[(2*TRK_TAP_VE+1)*32+:32];
  assign trk_dump_e_i       = dump_sums_q[(2*TRK_TAP_E)*32+:32];
  assign trk_dump_e_q       = dump_sums_q[(2*TRK_TAP_E+1)*32+:32];
  assign trk_dump_p_i       = dump_sums_q[(2*TRK_TAP_P)*32+:32];
  assign trk_dump_p_q       = dump_sums_q[(2*TRK_TAP_P+1)*32+:32];
  assign trk_dump_l_i       = dump_sums_q[(2*TRK_TAP_L)*32+:32];
  assign trk_dump_l_q       = dump_sums_q[(2*TRK_TAP_L+1)*32+:32];
  assign trk_dump_vl_i      = dump_sums_q[(2*TRK_TAP_VL)*32+:32];
  assign trk_dump_vl_q      = dump_sums_q[(2*TRK_TAP_VL+1)*32+:32];
  assign trk_dump_carr_freq = dump_freq_q[31:0];
  assign trk_dump_code_freq = dump_freq_q[63:32];

endmodule
