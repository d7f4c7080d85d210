// Tracking invariants: register bus timing, dump hand-over, hand-off answers,
// and per-lane rules on channel state, NCO steps and the dump banks

module mgn_trk_chk (
    input logic        clk_core,
    input logic        core_rst_n,
    input logic        ctl_rb_req,
    input logic        trk_rb_ack,
    input logic [31:0] trk_rb_rdata,
    input logic        trk_rb_err,
    input logic        trk_dump_valid,
    input logic [ 4:0] trk_dump_ch,
    input logic [ 4:0] trk_dump_ms,
    input logic [ 4:0] trk_dump_epoch,
    input logic        lpa_ho_valid,
    input logic [ 4:0] lpa_ho_ch,
    input logic [ 2:0] trk_ho_err,
    input logic [23:0] chan_both,
    input logic [23:0] latch_valid,
    input logic [23:0] latch_set,
    input logic [23:0] latch_hit,
    input logic [23:0] latch_read,
    input logic [23:0] latch_carr_read,
    input logic [23:0] latch_fresh,
    input logic        trk_ho_ack,
    input logic        ho_pend_q,
    input logic        ho_accept,
    input logic        trk_epoch_done,
    input logic [23:0] chan_pend,
    input logic        scan_valid,
    input logic [ 4:0] scan_ch,
    input logic        cmd_valid,
    input logic        fw_valid_q,
    input logic        fw_apply,
    input logic [15:0] lane_slots,
    input logic        refuse_go,
    input logic [ 4:0] refuse_ch,
    input logic [ 3:0] refuse_reason,
    input logic        start_go,
    input logic [ 4:0] start_ch,
    input logic [47:0] chan_state,
    input logic        lpa_epoch_arm,
    input logic [47:0] lpa_epoch_tick,
    input logic        fe_a_out_valid,
    input logic [47:0] fe_a_out_tick,
    input logic        fe_b_out_valid,
    input logic [47:0] fe_b_out_tick,
    input logic [47:0] fe_tick
);

  default clocking @(posedge clk_core);
  endclocking
  default disable iff (!core_rst_n);

  // register bus
  ack_two_after_req :
  assert property (ctl_rb_req |-> ##2 trk_rb_ack)
  else $error("mgn_trk: register request not answered in the second cycle");

  ack_only_after_req :
  assert property (trk_rb_ack |-> $past(ctl_rb_req, 2))
  else $error("mgn_trk: ack without a request");

  quiet_without_ack :
  assert property (!trk_rb_ack |-> trk_rb_rdata == 32'd0 && !trk_rb_err)
  else $error("mgn_trk: read data or error outside an ack");

  // dumps to the loop assist
  dump_channel_range :
  assert property (trk_dump_valid |-> trk_dump_ch <= 5'd23 && trk_dump_ms >= 5'd1 && trk_dump_ms <= 5'd20)
  else $error("mgn_trk: dump of channel %0d with %0d epochs", trk_dump_ch, trk_dump_ms);

  dump_epoch_range :
  assert property (trk_dump_valid |-> trk_dump_epoch < 5'd20)
  else $error("mgn_trk: dump with first epoch %0d", trk_dump_epoch);

  dump_sent_once :
  assert property (scan_valid |=> !chan_pend[$past(scan_ch)])
  else $error("mgn_trk: channel %0d still pending after its dump was sent", $past(scan_ch));

  dump_follows_scan :
  assert property (scan_valid |=> trk_dump_valid && trk_dump_ch == $past(scan_ch))
  else $error("mgn_trk: scanned dump did not leave on the port");

  // hand-off answers
  one_handoff_outstanding :
  assert property (ho_pend_q |-> !ho_accept)
  else $error("mgn_trk: a second hand-off accepted while one is outstanding");

  refusal_answered :
  assert property (lpa_ho_valid && !ho_accept |-> ##[1:2] trk_ho_ack)
  else $error("mgn_trk: refused hand-off not answered");

  ack_has_cause :
  assert property (trk_ho_ack |-> $past(lpa_ho_valid) || $past(ho_pend_q) || $past(lpa_ho_valid, 2))
  else $error("mgn_trk: hand-off answer without a hand-off");

  both_mode_not_started :
  assert property (ho_accept |-> !chan_both[lpa_ho_ch])
  else $error("mgn_trk: hand-off accepted for channel %0d in mode 2 with both codes", lpa_ho_ch);

  mode_refusal_answered :
  assert property (lpa_ho_valid && lpa_ho_ch <= 5'd23 && !ho_pend_q && chan_both[lpa_ho_ch]
                   |-> ##[1:2] trk_ho_ack && trk_ho_err != 3'd0)
  else $error("mgn_trk: hand-off to a both-codes channel not refused");

  // latch valid bits: set by a latch, cleared by a LATCH_CARR read or by an
  // epoch end without a latch, where a latch in the same cycle wins
  latch_sets_valid :
  assert property (latch_set != 24'd0 |=> (latch_valid & $past(latch_set)) == $past(latch_set))
  else $error("mgn_trk: latch valid not set by a latch (%h)", $past(latch_set));

  valid_set_only_by_latch :
  assert property ((latch_valid & ~$past(latch_valid) & ~$past(latch_set)) == 24'd0)
  else $error("mgn_trk: latch valid set without a latch");

  carr_read_clears_valid :
  assert property (latch_read != 24'd0 |=> (latch_valid & $past(latch_read & ~latch_set)) == 24'd0)
  else $error("mgn_trk: latch valid kept after a LATCH_CARR read");

  carr_read_after_new_latch_keeps_valid :
  assert property ((latch_carr_read & latch_fresh) != 24'd0
                   |=> (latch_valid & $past(latch_carr_read & latch_fresh))
                       == $past(latch_carr_read & latch_fresh))
  else $error("mgn_trk: LATCH_CARR read cleared a latch that came after the LATCH_CHIP read");

  epoch_end_clears_stale :
  assert property (trk_epoch_done |=> (latch_valid & ~$past(latch_hit | latch_set)) == 24'd0)
  else $error("mgn_trk: latch valid kept at the end of an epoch without a latch");

  valid_cleared_with_cause :
  assert property ((~latch_valid & $past(latch_valid) & ~$past(latch_read) &
                    ~($past(trk_epoch_done) ? ~$past(latch_hit) : 24'd0)) == 24'd0)
  else $error("mgn_trk: latch valid cleared without a read or an epoch end");

  // a held firmware command is applied before the next one arrives
  command_not_lost :
  assert property (cmd_valid |-> !fw_valid_q || fw_apply)
  else $error("mgn_trk: firmware command overwritten before it was applied");

  // the lanes' own slot counters stay in step
  lanes_in_step :
  assert property (lane_slots == {8{lane_slots[1:0]}})
  else $error("mgn_trk: lane slot counters disagree (%h)", lane_slots);

  // a refused start or hand-off starts nothing, and an idle channel stays idle
  refused_not_started :
  assert property (refuse_go |-> !(start_go && start_ch == refuse_ch))
  else $error("mgn_trk: channel %0d started in the cycle it was refused", refuse_ch);

  refused_idle_kept :
  assert property (refuse_go && refuse_reason != 4'd1 |-> chan_state[refuse_ch*2+:2] == 2'd0 ##1
                   chan_state[$past(
      refuse_ch
  )*2+:2] == 2'd0)
  else $error("mgn_trk: refused channel %0d left IDLE", refuse_ch);

  refusal_has_reason :
  assert property (refuse_go |-> refuse_reason != 4'd0 && refuse_reason <= 4'd5)
  else $error("mgn_trk: start refusal with reason %0d", refuse_reason);

  epoch_done_pulse :
  assert property (trk_epoch_done |=> !trk_epoch_done)
  else $error("mgn_trk: epoch completion longer than one cycle");

  // epoch end: each stream has delivered a sample at or after the armed tick,
  // or the entry tick is 64 ticks past it and the stream counts as silent
  localparam logic [47:0] EPOCH_SILENT_TICKS = 48'd64;

  function automatic logic at_or_after(input logic [47:0] tick_a, input logic [47:0] tick_b);
    logic [47:0] difference;
    difference = tick_a - tick_b;
    return !difference[47];
  endfunction

  logic        epoch_known_q;
  logic [47:0] epoch_tick_q;
  logic        epoch_seen_a_q;
  logic        epoch_seen_b_q;

  wire         epoch_fresh = lpa_epoch_arm && (!epoch_known_q || lpa_epoch_tick != epoch_tick_q);
  wire         epoch_late = at_or_after(fe_tick, epoch_tick_q + EPOCH_SILENT_TICKS);

  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      epoch_known_q  <= 1'b0;
      epoch_tick_q   <= '0;
      epoch_seen_a_q <= 1'b0;
      epoch_seen_b_q <= 1'b0;
    end else begin
      if (epoch_fresh) begin
        epoch_known_q  <= 1'b1;
        epoch_tick_q   <= lpa_epoch_tick;
        epoch_seen_a_q <= 1'b0;
        epoch_seen_b_q <= 1'b0;
      end
      if (lpa_epoch_arm && fe_a_out_valid && at_or_after(fe_a_out_tick, lpa_epoch_tick)) begin
        epoch_seen_a_q <= 1'b1;
      end
      if (lpa_epoch_arm && fe_b_out_valid && at_or_after(fe_b_out_tick, lpa_epoch_tick)) begin
        epoch_seen_b_q <= 1'b1;
      end
    end
  end

  epoch_end_waits_for_streams :
  assert property (trk_epoch_done |-> (epoch_seen_a_q || epoch_late) && (epoch_seen_b_q || epoch_late))
  else $error("mgn_trk: epoch %0d ended before a stream passed it or fell silent", epoch_tick_q);

endmodule

module mgn_trk_lane_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] lane_slot,
    input logic [ 5:0] state,
    input logic        s0_take,
    input logic        start_valid,
    input logic [ 1:0] start_slot,
    input logic [63:0] carr_0,
    input logic [63:0] carr_1,
    input logic [63:0] carr_2,
    input logic [31:0] code_0,
    input logic [31:0] code_1,
    input logic [31:0] code_2,
    input logic        corr_valid_s1,
    input logic        corr_close_s1,
    input logic        ev_dump,
    input logic [ 2:0] pend,
    input logic [ 1:0] ev_slot_corr,
    input logic        seek_busy,
    input logic [ 1:0] seek_slot,
    input logic [ 2:0] seek_mem_state,
    input logic        seek_done,
    input logic [ 1:0] seek_done_slot,
    input logic [31:0] code_freq_0,
    input logic [31:0] code_freq_1,
    input logic [31:0] code_freq_2,
    input logic [ 2:0] freq_write,
    input logic [ 7:0] refuse_count_0,
    input logic [ 7:0] refuse_count_1,
    input logic [ 7:0] refuse_count_2,
    input logic [ 3:0] refuse_0,
    input logic [ 3:0] refuse_1,
    input logic [ 3:0] refuse_2,
    input logic        refused_valid,
    input logic [ 1:0] refused_slot,
    input logic        jump_refused,
    input logic [ 1:0] jump_slot,
    input logic [ 2:0] jump_busy,
    input logic        s0_slewed,
    input logic        s0_new_dump,
    input logic        s0_window,
    input logic        s0_close,
    input logic        s0_jump_flag
);

  localparam logic [1:0] RUN = 2'd3;
  localparam logic [1:0] SEEK = 2'd1;
  localparam logic [1:0] IDLE = 2'd0;
  // MEM_DRAIN of mgn_cgen_seek
  localparam logic [2:0] MEM_DRAIN = 3'd4;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // slot rotation
  slot_rotates :
  assert property (lane_slot != 2'd3 && lane_slot == $past(
      lane_slot
  ) + 2'd1 || lane_slot == 2'd0 && $past(
      lane_slot
  ) == 2'd2 || $past(
      !rst_n
  ))
  else $error("mgn_trk_lane: slot %0d out of turn", lane_slot);

  // only a running or starting channel takes samples
  take_needs_channel :
  assert property (s0_take |-> state[lane_slot*2+:2] != IDLE)
  else $error("mgn_trk_lane: an idle channel took a sample");

  close_in_window :
  assert property (corr_close_s1 |-> corr_valid_s1)
  else $error("mgn_trk_lane: dump closed outside the dump window");

  // no dump lost: a channel's previous dump has left before the next closes
  close_after_send :
  assert property (ev_dump |-> !pend[ev_slot_corr])
  else $error("mgn_trk_lane: dump closed while the previous one was still pending");

  // The seek engine works only for a channel that waits for it. A seek cancelled while memory
  // fetches are out keeps the engine busy until they are back, and its channel may be idle by then.
  seek_for_seeking_channel :
  assert property (seek_busy && seek_mem_state != MEM_DRAIN |-> state[seek_slot*2+:2] == SEEK)
  else $error("mgn_trk_lane: seek engine busy for slot %0d, which is not seeking", seek_slot);

  seek_loads_seeking_channel :
  assert property (seek_done |-> state[seek_done_slot*2+:2] == SEEK)
  else $error("mgn_trk_lane: seek engine loaded slot %0d, which is not seeking", seek_done_slot);

  drain_loads_nothing :
  assert property (seek_mem_state == MEM_DRAIN |-> !seek_done)
  else $error("mgn_trk_lane: seek engine loaded slot %0d while draining", seek_done_slot);

  // a jump is pending or under way only while its channel runs
  jump_only_in_run :
  assert property ((jump_busy[0] -> state[1:0] == RUN) && (jump_busy[1] -> state[3:2] == RUN) &&
                   (jump_busy[2] -> state[5:4] == RUN))
  else $error("mgn_trk_lane: code jump on a channel that does not run");

  // slewed samples summed into the open dump of each slot
  logic [2:0] dump_slewed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_slewed <= '0;
    end else begin
      if (s0_take && s0_new_dump) dump_slewed[lane_slot] <= s0_slewed;
      else if (s0_take && s0_window && s0_slewed) dump_slewed[lane_slot] <= 1'b1;
      if (start_valid) dump_slewed[start_slot] <= 1'b0;
    end
  end

  dump_flag_iff_slewed :
  assert property (s0_take && s0_close |-> s0_jump_flag == dump_slewed[lane_slot])
  else $error("mgn_trk_lane: slot %0d dump JUMP flag %0d, slewed samples %0d", $sampled(lane_slot),
              $sampled(s0_jump_flag), $sampled(dump_slewed[lane_slot]));

  // NCO phases move only with a sample of their own channel or a start
  // The phases are indexed out of module-level arrays because Verilator takes
  // $stable of a net declared inside a generate block from the block's first
  // copy, which made slots 1 and 2 fail as soon as slot 0 started.
  logic [2:0][63:0] carr;
  logic [2:0][31:0] code;
  logic [2:0][31:0] code_freq;
  logic [2:0][ 7:0] refuse_count;
  logic [2:0][ 3:0] refuse;
  assign carr = {carr_2, carr_1, carr_0};
  assign code = {code_2, code_1, code_0};
  assign code_freq = {code_freq_2, code_freq_1, code_freq_0};
  assign refuse_count = {refuse_count_2, refuse_count_1, refuse_count_0};
  assign refuse = {refuse_2, refuse_1, refuse_0};

  genvar ch;
  generate
    for (ch = 0; ch < 3; ch = ch + 1) begin : g_ch
      phase_held :
      assert property (!(s0_take && lane_slot == ch) && !(start_valid && start_slot == ch)
                       |=> $stable(
          carr[ch]
      ) && $stable(
          code[ch]
      ))
      else $error("mgn_trk_lane: channel slot %0d phase moved without a sample", ch);

      // a code jump never writes CODE_FREQ
      code_freq_by_write_only :
      assert property (!freq_write[ch] |=> $stable(code_freq[ch]))
      else $error("mgn_trk_lane: channel slot %0d CODE_FREQ changed without a write", ch);

      // REFUSE moves only with a refusal of its own channel, and every refusal counts
      refuse_only_on_refusal :
      assert property (!(refused_valid && refused_slot == ch) && !(jump_refused && jump_slot == ch)
                       |=> $stable(refuse_count[ch]) && $stable(refuse[ch]))
      else $error("mgn_trk_lane: channel slot %0d REFUSE changed without a refusal", ch);

      refusal_counted :
      assert property ((refused_valid && refused_slot == ch || jump_refused && jump_slot == ch) &&
                       refuse_count[ch] != 8'hFF |=> refuse_count[ch] != $past(refuse_count[ch]) &&
                       refuse[ch] != 4'd0)
      else $error("mgn_trk_lane: refusal of channel slot %0d not counted", ch);

      run_left_in_turn :
      assert property (state[ch*2+:2] == RUN && lane_slot != ch |=> state[ch*2+:2] == RUN)
      else $error("mgn_trk_lane: channel slot %0d left RUN outside its turn", ch);
    end
  endgenerate

endmodule

bind mgn_trk mgn_trk_chk u_mgn_trk_chk (
    .clk_core(clk_core),
    .core_rst_n(core_rst_n),
    .ctl_rb_req(ctl_rb_req),
    .trk_rb_ack(trk_rb_ack),
    .trk_rb_rdata(trk_rb_rdata),
    .trk_rb_err(trk_rb_err),
    .trk_dump_valid(trk_dump_valid),
    .trk_dump_ch(trk_dump_ch),
    .trk_dump_ms(trk_dump_ms),
    .trk_dump_epoch(trk_dump_epoch),
    .lpa_ho_valid(lpa_ho_valid),
    .lpa_ho_ch(lpa_ho_ch),
    .trk_ho_err(trk_ho_err),
    .chan_both(chan_both),
    .latch_valid(u_regs.latch_valid_q),
    .latch_set(chan_latch_set),
    .latch_hit(chan_latched),
    .latch_read(u_regs.latch_read),
    .latch_carr_read(u_regs.latch_carr_read),
    .latch_fresh(u_regs.latch_fresh_q),
    .trk_ho_ack(trk_ho_ack),
    .ho_pend_q(ho_pend_q),
    .ho_accept(ho_accept),
    .trk_epoch_done(trk_epoch_done),
    .chan_pend(chan_pend),
    .scan_valid(scan_valid),
    .scan_ch(scan_ch),
    .cmd_valid(cmd_valid),
    .fw_valid_q(fw_valid_q),
    .fw_apply(fw_apply),
    .refuse_go(refuse_go),
    .refuse_ch(refuse_ch),
    .refuse_reason(refuse_reason),
    .start_go(start_go),
    .start_ch(start_ch),
    .chan_state(chan_state),
    .lpa_epoch_arm(lpa_epoch_arm),
    .lpa_epoch_tick(lpa_epoch_tick),
    .fe_a_out_valid(fe_a_out_valid),
    .fe_a_out_tick(fe_a_out_tick),
    .fe_b_out_valid(fe_b_out_valid),
    .fe_b_out_tick(fe_b_out_tick),
    .fe_tick(fe_tick),
    .lane_slots({
      g_lane[7].u_lane.lane_slot_q,
      g_lane[6].u_lane.lane_slot_q,
      g_lane[5].u_lane.lane_slot_q,
      g_lane[4].u_lane.lane_slot_q,
      g_lane[3].u_lane.lane_slot_q,
      g_lane[2].u_lane.lane_slot_q,
      g_lane[1].u_lane.lane_slot_q,
      g_lane[0].u_lane.lane_slot_q
    })
);

bind mgn_trk_lane mgn_trk_lane_chk u_mgn_trk_lane_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lane_slot    (lane_slot_q),
    .state        (state),
    .s0_take      (s0_take),
    .start_valid  (start_valid),
    .start_slot   (start_slot),
    .carr_0       (carr_q[0]),
    .carr_1       (carr_q[1]),
    .carr_2       (carr_q[2]),
    .code_0       (code_q[0]),
    .code_1       (code_q[1]),
    .code_2       (code_q[2]),
    .corr_valid_s1(corr_valid_s1),
    .corr_close_s1(corr_close_s1),
    .ev_dump      (ev_dump),
    .pend         (pend),
    .ev_slot_corr (u_corr.corr_slot_s4),
    .seek_busy    (u_cgen.seek_busy),
    .seek_slot    (u_cgen.seek_slot_q),
    .seek_mem_state(u_cgen.u_seek.mem_state_q),
    .seek_done    (cgen_done),
    .seek_done_slot(cgen_done_slot),
    .code_freq_0  (u_page.code_freq_q[0]),
    .code_freq_1  (u_page.code_freq_q[1]),
    .code_freq_2  (u_page.code_freq_q[2]),
    .freq_write   (((nco_valid && nco_gen == gen_q[nco_slot]) ? 3'b001 << nco_slot : 3'b000) |
                   ((start_valid && start_ho) ? 3'b001 << start_slot : 3'b000) |
                   ((wr_en && wr_word == 5'd3) ? 3'b001 << wr_slot : 3'b000)),
    .refuse_count_0(u_page.refuse_count_q[0]),
    .refuse_count_1(u_page.refuse_count_q[1]),
    .refuse_count_2(u_page.refuse_count_q[2]),
    .refuse_0     (u_page.refuse_q[0]),
    .refuse_1     (u_page.refuse_q[1]),
    .refuse_2     (u_page.refuse_q[2]),
    .refused_valid(refused_valid),
    .refused_slot (refused_slot),
    .jump_refused (jump_refused),
    .jump_slot    (jump_slot),
    .jump_busy    (u_jump.pend_q | u_jump.active_q),
    .s0_slewed    (s0_slewed),
    .s0_new_dump  (s0_new_dump),
    .s0_window    (s0_window),
    .s0_close     (s0_close),
    .s0_jump_flag (s0_meta[TRK_META_FLAGS_LSB+TRK_FLAG_JUMP])
);

module mgn_trk_jump_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] step_slot,
    input logic        step_take,
    input logic        step_on,
    input logic        step_start,
    input logic        step_late,
    input logic [ 3:0] step_boc_k,
    input logic [31:0] step_code,
    input logic [31:0] step_code_freq,
    input logic [32:0] step_slice,
    input logic [32:0] step_rest_next,
    input logic [33:0] step_sum,
    input logic [32:0] step_headroom,
    input logic        req_ok,
    input logic        req_refused,
    input logic [ 1:0] req_slot,
    input logic [ 2:0] cancel,
    input logic [ 2:0] pend,
    input logic [ 2:0] active,
    input logic [ 2:0] dir
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [32:0] SLEW_MAX = 33'd1 << 27;

  // slices of the jump under way per slot, summed here on their own
  logic [2:0][33:0] slewed;

  function automatic logic [33:0] half_period(input logic [3:0] boc_k);
    if (boc_k == 4'd0) return 34'd1 << 32;
    return ((34'd1 << 33) + {30'd0, boc_k}) / (34'd2 * {30'd0, boc_k});
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slewed <= '0;
    end else if (step_on) begin
      slewed[step_slot] <= (step_start ? 34'd0 : slewed[step_slot]) + {1'b0, step_slice};
    end
  end

  jump_ends_after_half_period :
  assert property (step_on && step_rest_next == 33'd0 |->
                   (step_start ? 34'd0 : slewed[step_slot]) + {1'b0, step_slice} == half_period(step_boc_k))
  else $error("mgn_trk_jump: slot %0d jump slewed %0d, half-period %0d", step_slot,
              (step_start ? 34'd0 : slewed[step_slot]) + {1'b0, step_slice}, half_period(step_boc_k));

  jump_never_beyond_half_period :
  assert property (step_on |-> (step_start ? 34'd0 : slewed[step_slot]) + {1'b0, step_slice} <=
                   half_period(step_boc_k))
  else $error("mgn_trk_jump: slot %0d slewed past its half-period", step_slot);

  slice_bounded :
  assert property (step_on |-> step_slice <= SLEW_MAX &&
                   (!step_late || step_slice <= {1'b0, step_code_freq}))
  else $error("mgn_trk_jump: slice %0d above its limit", step_slice);

  slice_only_in_jump :
  assert property (!step_on |-> step_slice == 33'd0)
  else $error("mgn_trk_jump: slice outside a jump");

  // the prompt moves at most one chip step per sample, never back
  one_chip_step_at_most :
  assert property (step_take |-> step_sum < (34'd1 << 33))
  else $error("mgn_trk_jump: code step of %0d", step_sum);

  // Per slot: cycles since the request was taken, samples of the jump so
  // far, its half-period, and whether a slice was cut below 2^27 by CODE_FREQ.
  logic [2:0][2:0] age;
  logic [2:0][5:0] samples;
  logic [2:0][33:0] target;
  logic [2:0] cut;

  wire [33:0] step_target = step_start ? half_period(step_boc_k) : target[step_slot];
  wire [5:0] step_samples = (step_start ? 6'd0 : samples[step_slot]) + 6'd1;
  wire step_cut = (step_start ? 1'b0 : cut[step_slot]) || step_headroom < SLEW_MAX;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age     <= '0;
      samples <= '0;
      target  <= '0;
      cut     <= '0;
    end else begin
      for (int slot = 0; slot < 3; slot++) begin
        if (age[slot] != 3'd7) age[slot] <= age[slot] + 3'd1;
      end
      if (req_ok) age[req_slot] <= 3'd1;
      if (step_on) begin
        samples[step_slot] <= step_samples;
        target[step_slot]  <= step_target;
        cut[step_slot]     <= step_cut;
      end
    end
  end

  one_jump_per_channel :
  assert property ((pend & active) == 3'b000)
  else $error("mgn_trk_jump: a jump pending and one under way on one channel");

  jump_begins_after_delay :
  assert property (step_start |-> age[step_slot] >= 3'd4)
  else $error("mgn_trk_jump: slot %0d jump began %0d cycles after its request", $sampled(step_slot),
              $sampled(age[step_slot]));

  jump_begins_at_first_sample :
  assert property (step_take && pend[step_slot] && age[step_slot] >= 3'd4 |-> step_start)
  else $error("mgn_trk_jump: slot %0d took a sample without beginning its jump", $sampled(step_slot));

  // A jump of full slices takes ceil(J / 2^27) samples, 16 for BOC(1,1).
  jump_samples_bounded :
  assert property (step_on && !step_cut |->
                   step_samples <= 6'((step_target + 34'h0_07FF_FFFF) >> 27) &&
                   (step_rest_next == 33'd0) == (step_samples == 6'((step_target + 34'h0_07FF_FFFF) >> 27)))
  else $error("mgn_trk_jump: slot %0d jump at sample %0d of a half-period %0d", $sampled(step_slot),
              $sampled(step_samples), $sampled(step_target));

  genvar ch;
  generate
    for (ch = 0; ch < 3; ch = ch + 1) begin : g_ch
      cancel_before_begin :
      assert property (cancel[ch] && pend[ch] && !(step_start && step_slot == ch) |=>
                       !pend[ch] && !active[ch])
      else $error("mgn_trk_jump: slot %0d jump survived its cancel", ch);

      refused_changes_nothing :
      assert property (req_refused && req_slot == ch |=> dir[ch] == $past(dir[ch]) &&
                       (!pend[ch] || $past(pend[ch])))
      else $error("mgn_trk_jump: slot %0d refused request changed the jump", ch);
    end
  endgenerate

  step_matches_words :
  assert property (step_take |-> step_sum == (step_late ?
      {2'd0, step_code} + {2'd0, step_code_freq} - {1'd0, step_slice} :
      {2'd0, step_code} + {2'd0, step_code_freq} + {1'd0, step_slice}))
  else $error("mgn_trk_jump: code step differs from CODE_FREQ and the slice");

endmodule

bind mgn_trk_jump mgn_trk_jump_chk u_mgn_trk_jump_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .step_slot     (step_slot),
    .step_take     (step_take),
    .step_on       (step_on),
    .step_start    (step_start),
    .step_late     (step_late),
    .step_boc_k    (step_boc_k),
    .step_code     (step_code),
    .step_code_freq(step_code_freq),
    .step_slice    (step_slice),
    .step_rest_next(step_rest_next),
    .step_sum      (step_sum),
    .step_headroom (step_headroom),
    .req_ok        (req_ok),
    .req_refused   (req_refused),
    .req_slot      (req_slot),
    .cancel        (cancel),
    .pend          (pend_q),
    .active        (active_q),
    .dir           (dir_q)
);
