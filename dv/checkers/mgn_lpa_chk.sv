// Loop-assist invariants: register bus, dump queue, engine sequence, NCO
// writes, hand-off handshake, generation bumps, time base and interrupt

module mgn_lpa_chk (
    input logic        clk_core,
    input logic        core_rst_n,
    input logic        ctl_rb_req,
    input logic        lpa_rb_ack,
    input logic        lpa_irq,
    input logic [ 9:0] irq_status,
    input logic [ 9:0] irq_enable,
    input logic        trk_dump_valid,
    input logic [ 4:0] trk_dump_ch,
    input logic [ 4:0] trk_dump_epoch,
    input logic        queue_drop,
    input logic [23:0] queue_lost,
    input logic        queue_wr_lost,
    input logic [23:0] queue_lost_jump,
    input logic        queue_in_jump,
    input logic        queue_wr_jump,
    input logic        cfg_hold,
    input logic        eng_lost,
    input logic        eng_fll,
    input logic        eng_bs_update,
    input logic [ 5:0] queue_level,
    input logic        head_valid,
    input logic        head_pop,
    input logic        engine_idle,
    input logic [23:0] cfg_override,
    input logic        lpa_nco_valid,
    input logic [ 4:0] lpa_nco_ch,
    input logic        lpa_gen_bump,
    input logic [ 4:0] lpa_gen_bump_ch,
    input logic        lpa_bitsync_valid,
    input logic [ 4:0] lpa_bitsync_ch,
    input logic [ 4:0] lpa_bitsync_ms,
    input logic        lpa_ho_valid,
    input logic [ 4:0] lpa_ho_ch,
    input logic        ho_busy,
    input logic        trk_ho_ack,
    input logic [47:0] lpa_epoch_tick,
    input logic        lpa_epoch_arm
);

  default clocking @(posedge clk_core);
  endclocking
  default disable iff (!core_rst_n);

  // register bus and interrupt
  ack_follows_req :
  assert property (ctl_rb_req |=> lpa_rb_ack)
  else $error("mgn_lpa: register request not answered in the next cycle");

  irq_is_enabled_status :
  assert property (lpa_irq == |(irq_status & irq_enable))
  else $error("mgn_lpa: interrupt level differs from enabled status");

  // queue: drops only when full, and every accepted dump leaves exactly once
  drop_only_when_full :
  assert property (queue_drop |-> trk_dump_valid && queue_level == 6'd32)
  else $error("mgn_lpa: dump dropped with room in the queue");

  full_dump_is_dropped :
  assert property (trk_dump_valid && queue_level == 6'd32 |-> queue_drop)
  else $error("mgn_lpa: dump accepted into a full queue");

  level_bounded :
  assert property (queue_level <= 6'd32)
  else $error("mgn_lpa: queue level above 32");

  logic [31:0] pushed;
  logic [31:0] popped;
  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pushed <= '0;
      popped <= '0;
    end else begin
      if (trk_dump_valid && !queue_drop) pushed <= pushed + 1;
      if (head_pop) popped <= popped + 1;
    end
  end

  dumps_conserved :
  assert property (pushed - popped == {26'd0, queue_level})
  else $error("mgn_lpa: queue lost or duplicated a dump");

  // lost dumps: a drop marks the channel, and its next queued dump carries the mark
  dump_epoch_range :
  assert property (trk_dump_valid |-> trk_dump_epoch < 5'd20)
  else $error("mgn_lpa: dump with epoch number %0d", trk_dump_epoch);

  drop_marks_channel :
  assert property (queue_drop |=> queue_lost[$past(trk_dump_ch)])
  else $error("mgn_lpa: dropped dump of channel %0d left no lost flag", $past(trk_dump_ch));

  push_carries_mark :
  assert property (trk_dump_valid && !queue_drop |-> queue_wr_lost == queue_lost[trk_dump_ch])
  else $error("mgn_lpa: queued dump of channel %0d without its lost mark", trk_dump_ch);

  push_clears_mark :
  assert property (trk_dump_valid && !queue_drop |=> !queue_lost[$past(trk_dump_ch)])
  else $error("mgn_lpa: lost flag of channel %0d kept after its next dump", $past(trk_dump_ch));

  // a dropped dump's JUMP flag moves on to the channel's next queued dump
  drop_keeps_jump :
  assert property (queue_drop && queue_in_jump |=> queue_lost_jump[$past(trk_dump_ch)])
  else $error("mgn_lpa: dropped jump dump of channel %0d left no jump mark", $past(trk_dump_ch));

  push_carries_jump :
  assert property (trk_dump_valid && !queue_drop |->
                   queue_wr_jump == (queue_in_jump | queue_lost_jump[trk_dump_ch]))
  else $error("mgn_lpa: queued dump of channel %0d without its carried JUMP flag", trk_dump_ch);

  push_clears_jump :
  assert property (trk_dump_valid && !queue_drop |=> !queue_lost_jump[$past(trk_dump_ch)])
  else $error("mgn_lpa: jump mark of channel %0d kept after its next dump", $past(trk_dump_ch));

  mark_set_only_by_drop :
  assert property ((queue_lost & ~$past(queue_lost)) == ($past(queue_drop) ?
                   (queue_lost & ~$past(queue_lost) & (24'd1 << $past(trk_dump_ch))) : 24'd0))
  else $error("mgn_lpa: lost flag set without a dropped dump");

  lost_dump_has_no_fll :
  assert property (eng_fll |-> !eng_lost)
  else $error("mgn_lpa: FLL products for a dump that follows a lost one");

  lost_dump_not_in_bitsync :
  assert property (eng_bs_update |-> !eng_lost)
  else $error("mgn_lpa: bit sync counted a dump that follows a lost one");

  // engine: nothing leaves the queue while HOLD is set
  hold_keeps_queue :
  assert property (cfg_hold |-> !head_pop)
  else $error("mgn_lpa: dump taken while HOLD is set");

  // engine: one dump at a time, each done within 400 cycles
  pop_only_when_idle :
  assert property (head_pop |-> engine_idle && head_valid)
  else $error("mgn_lpa: dump taken while the engine is busy");

  dump_done_in_time :
  assert property (head_pop |=> ##[0:400] engine_idle)
  else $error("mgn_lpa: dump not finished within 400 cycles");

  nco_latency :
  assert property (head_pop |-> ##[1:300] (lpa_nco_valid || engine_idle))
  else $error("mgn_lpa: NCO update later than 300 cycles after the dump");

  nco_is_pulse :
  assert property (lpa_nco_valid |=> !lpa_nco_valid)
  else $error("mgn_lpa: NCO update longer than one cycle");

  nco_not_under_override :
  assert property (lpa_nco_valid |-> !(($past(cfg_override) >> lpa_nco_ch) & 24'd1))
  else $error("mgn_lpa: NCO update for a channel under firmware override");

  nco_channel_range :
  assert property (lpa_nco_valid |-> lpa_nco_ch < 5'd24)
  else $error("mgn_lpa: NCO update for channel %0d", lpa_nco_ch);

  // bumps and bit sync
  bump_channel_range :
  assert property (lpa_gen_bump |-> lpa_gen_bump_ch < 5'd24)
  else $error("mgn_lpa: generation bump for channel %0d", lpa_gen_bump_ch);

  bitsync_range :
  assert property (lpa_bitsync_valid |-> lpa_bitsync_ch < 5'd24 && lpa_bitsync_ms < 5'd20)
  else $error("mgn_lpa: bit-sync decision out of range");

  // hand-off: one load outstanding until tracking answers
  logic ho_outstanding;
  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) ho_outstanding <= 1'b0;
    else if (lpa_ho_valid) ho_outstanding <= 1'b1;
    else if (trk_ho_ack) ho_outstanding <= 1'b0;
  end

  one_load_outstanding :
  assert property (lpa_ho_valid |-> !ho_outstanding && ho_busy)
  else $error("mgn_lpa: second hand-off load before the answer");

  load_channel_range :
  assert property (lpa_ho_valid |-> lpa_ho_ch < 5'd24)
  else $error("mgn_lpa: hand-off load for channel %0d", lpa_ho_ch);

  // time base: epochs on ticks that are 9 modulo 10
  epoch_tick_aligned :
  assert property (lpa_epoch_arm |-> lpa_epoch_tick % 48'd10 == 48'd9)
  else $error("mgn_lpa: epoch tick %0d is not 9 modulo 10", lpa_epoch_tick);

  cover_queue_full :
  cover property (queue_drop);

  cover_lost_mark_taken :
  cover property ($rose(eng_lost));

  cover_hold_released :
  cover property (cfg_hold && head_valid ##1 !cfg_hold);

  cover_handoff :
  cover property (lpa_ho_valid ##[1:$] trk_ho_ack);

  cover_bitsync :
  cover property (lpa_bitsync_valid);

endmodule

bind mgn_lpa mgn_lpa_chk u_mgn_lpa_chk (
    .clk_core         (clk_core),
    .core_rst_n       (core_rst_n),
    .ctl_rb_req       (ctl_rb_req),
    .lpa_rb_ack       (lpa_rb_ack),
    .lpa_irq          (lpa_irq),
    .irq_status       (u_regs.reg_irq_status_q),
    .irq_enable       (u_regs.reg_irq_enable_q),
    .trk_dump_valid   (trk_dump_valid),
    .trk_dump_ch      (trk_dump_ch),
    .trk_dump_epoch   (trk_dump_epoch),
    .queue_drop       (queue_drop),
    .queue_lost       (u_queue.queue_lost_q),
    .queue_wr_lost    (u_queue.queue_wr_data[409]),
    .queue_lost_jump  (u_queue.queue_lost_jump_q),
    .queue_in_jump    (u_queue.queue_in_jump),
    .queue_wr_jump    (u_queue.queue_wr_data[18]),
    .cfg_hold         (cfg_hold),
    .eng_lost         (u_engine.eng_lost_q),
    .eng_fll          (u_engine.eng_state_q == 5'd6),
    .eng_bs_update    (u_engine.eng_bs_update_q),
    .queue_level      (queue_level),
    .head_valid       (head_valid),
    .head_pop         (head_pop),
    .engine_idle      (u_engine.eng_state_q == 5'd0),
    .cfg_override     (cfg_override),
    .lpa_nco_valid    (lpa_nco_valid),
    .lpa_nco_ch       (lpa_nco_ch),
    .lpa_gen_bump     (lpa_gen_bump),
    .lpa_gen_bump_ch  (lpa_gen_bump_ch),
    .lpa_bitsync_valid(lpa_bitsync_valid),
    .lpa_bitsync_ch   (lpa_bitsync_ch),
    .lpa_bitsync_ms   (lpa_bitsync_ms),
    .lpa_ho_valid     (lpa_ho_valid),
    .lpa_ho_ch        (lpa_ho_ch),
    .ho_busy          (ho_busy),
    .trk_ho_ack       (trk_ho_ack),
    .lpa_epoch_tick   (lpa_epoch_tick),
    .lpa_epoch_arm    (lpa_epoch_arm)
);

module mgn_lpa_disc_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] seq_state,
    input logic       cordic_done,
    input logic       div_done
);

  localparam logic [4:0] P_WAIT = 5'd5;
  localparam logic [4:0] F_WAIT = 5'd9;
  localparam logic [4:0] E_WAIT = 5'd11;
  localparam logic [4:0] L_WAIT = 5'd13;
  localparam logic [4:0] D_WAIT = 5'd15;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // results arrive only while the sequence waits for them
  cordic_done_while_waiting :
  assert property (cordic_done |-> seq_state inside {P_WAIT, F_WAIT, E_WAIT, L_WAIT})
  else $error("mgn_lpa_disc: CORDIC result in sequence state %0d", seq_state);

  div_done_while_waiting :
  assert property (div_done |-> seq_state == D_WAIT)
  else $error("mgn_lpa_disc: DLL quotient in sequence state %0d", seq_state);

endmodule

bind mgn_lpa_disc mgn_lpa_disc_chk u_mgn_lpa_disc_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .seq_state  (seq_state),
    .cordic_done(cordic_done),
    .div_done   (div_done)
);

module mgn_lpa_lock_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         clear,
    input logic         mul_start,
    input logic [  3:0] lock_state,
    input logic [ 45:0] lock_num,
    input logic [ 47:0] lock_den,
    input logic [  5:0] lead_num,
    input logic [  5:0] lead_den,
    input logic         num_zero,
    input logic         den_nonpositive,
    input logic [ 15:0] cn0_next,
    input logic [  4:0] dump_ms,
    input logic [383:0] status_cn0
);

  localparam logic [3:0] MUL = 4'd3;
  localparam logic [3:0] LEAD = 4'd4;
  localparam logic [3:0] LOG = 4'd5;
  localparam logic [3:0] SUM = 4'd8;
  localparam logic [3:0] FLAGS = 4'd9;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // window close: multipliers, then one cycle per step
  close_reaches_flags :
  assert property (mul_start |-> ##[1:40] lock_state == FLAGS)
  else $error("mgn_lpa_lock: C/N0 window not closed within 40 cycles");

  log_steps_in_order :
  assert property (lock_state inside {[LEAD : SUM]} |=> lock_state == $past(lock_state) + 4'd1)
  else $error("mgn_lpa_lock: C/N0 step %0d not followed by the next", $past(lock_state));

  // den must stay below 2^46, or the leading-one search misses its top bits
  den_in_search_range :
  assert property (lock_state == LEAD && !lock_den[47] |-> lock_den[46] == 1'b0)
  else $error("mgn_lpa_lock: positive den 0x%0h beyond 46 bits", lock_den);

  num_leading_one :
  assert property (lock_state == LOG && !num_zero |-> (lock_num >> lead_num) == 46'd1)
  else $error("mgn_lpa_lock: leading one of num 0x%0h at %0d", lock_num, lead_num);

  den_leading_one :
  assert property (lock_state == LOG && !den_nonpositive |-> (lock_den >> lead_den) == 48'd1)
  else $error("mgn_lpa_lock: leading one of den 0x%0h at %0d", lock_den, lead_den);

  // special cases of the estimate
  den_nonpositive_reads_full :
  assert property (lock_state == FLAGS && den_nonpositive |-> cn0_next == 16'hFFFF)
  else $error("mgn_lpa_lock: CN0 %0d for den <= 0", cn0_next);

  num_zero_reads_zero :
  assert property (lock_state == FLAGS && num_zero && !den_nonpositive |-> cn0_next == 16'd0)
  else $error("mgn_lpa_lock: CN0 %0d for num = 0", cn0_next);

  // num is below 2^45, so with den > 0 the estimate stays near 165 dB-Hz at most
  full_scale_only_from_den :
  assert property (lock_state == FLAGS && !den_nonpositive |-> cn0_next < 16'd65535)
  else $error("mgn_lpa_lock: CN0 at full scale with den > 0");

  cn0_written_on_close_or_clear :
  assert property ($changed(status_cn0) |-> $past(lock_state == FLAGS || clear))
  else $error("mgn_lpa_lock: CN0 of a channel changed outside a window close or reseed");

  cover_den_nonpositive :
  cover property (lock_state == FLAGS && den_nonpositive);

  cover_num_zero :
  cover property (lock_state == FLAGS && num_zero && !den_nonpositive);

  cover_clamped_at_zero :
  cover property (lock_state == FLAGS && !num_zero && !den_nonpositive && cn0_next == 16'd0);

  cover_long_dump_closes :
  cover property (lock_state == FLAGS && dump_ms == 5'd20);

endmodule

bind mgn_lpa_lock mgn_lpa_lock_chk u_mgn_lpa_lock_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (clear),
    .mul_start      (mul_start),
    .lock_state     (lock_state_q),
    .lock_num       (lock_num_q),
    .lock_den       (lock_den_q),
    .lead_num       (lock_lead_num_q),
    .lead_den       (lock_lead_den_q),
    .num_zero       (lock_num_zero_q),
    .den_nonpositive(lock_den_nonpositive_q),
    .cn0_next       (lock_cn0_next_q),
    .dump_ms        (lock_ms_q),
    .status_cn0     (status_cn0)
);
