// Snapshot invariants: no read ahead of capture or of a lapped word, no lost capture write,
// reader stream rules, the end-of-read and cancel bounds

module mgn_snap_rd_chk (
    input logic       clk_core,
    input logic       core_rst_n,
    input logic       busy,
    input logic       valid,
    input logic       ready,
    input logic       cancel,
    input logic [1:0] sample_i,
    input logic [1:0] sample_q,
    input logic       last,
    input logic [1:0] err
);

  default clocking @(posedge clk_core);
  endclocking
  default disable iff (!core_rst_n); hold_until_taken :
  assert property (valid && !ready && !cancel |=> valid && $stable({sample_i, sample_q, last}))
  else $error("mgn_snap: reader sample dropped or changed before it was taken");

  error_alone :
  assert property (err != 2'd0 |-> !valid)
  else $error("mgn_snap: reader error together with a sample");

  error_is_pulse :
  assert property (err != 2'd0 |=> err == 2'd0 && !valid)
  else $error("mgn_snap: reader error longer than one cycle or followed by a sample");

  nothing_after_last :
  assert property (valid && ready && last |=> !valid && err == 2'd0)
  else $error("mgn_snap: reader went on after the last sample");

  cancel_ends_read :
  assert property (cancel |=> !busy && !valid && err == 2'd0)
  else $error("mgn_snap: reader still busy the cycle after a cancel");

endmodule

// End-of-read bound and status rules of one reader, bound into
// mgn_snap_reader. A read that is never held up from outside (capture
// behind, bank lost, consumer not ready) is idle again within L + 32 cycles
// of its request, or L + 9 at a step of one tick.
module mgn_snap_rd_bound_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        req,
    input logic [23:0] req_len,
    input logic        cancel,
    input logic        busy,
    input logic        waiting,
    input logic [23:0] remain,
    input logic        rd_want,
    input logic        rd_grant,
    input logic        out_valid,
    input logic        out_ready,
    input logic        cap_running,
    input logic        cap_session,
    input logic        cap_rearm_wait,
    input logic [ 2:0] rd_state,
    input logic [ 3:0] rd_step,
    input logic [23:0] rd_len
);

  localparam logic [2:0] StSetup = 3'd1;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic        accept;
  logic        stall;
  logic        tracking_q;
  logic        clean_q;
  logic [25:0] elapsed_q;
  logic [25:0] end_bound;

  assign accept = !busy && req && req_len != 24'd0 && !cancel;
  assign stall = waiting || (rd_want && !rd_grant) || (out_valid && !out_ready) ||
      (rd_state == StSetup && cap_running && !(cap_session && !cap_rearm_wait));
  assign end_bound = 26'(rd_len) + ((rd_step == 4'd1) ? 26'd9 : 26'd32);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      clean_q    <= 1'b0;
      elapsed_q  <= '0;
    end else if (accept) begin
      tracking_q <= 1'b1;
      clean_q    <= 1'b1;
      elapsed_q  <= 26'd1;
    end else begin
      if (!busy) tracking_q <= 1'b0;
      if (busy && stall) clean_q <= 1'b0;
      if (elapsed_q != '1) elapsed_q <= elapsed_q + 26'd1;
    end
  end

  read_ends_in_time :
  assert property (tracking_q && clean_q && busy |-> elapsed_q < end_bound)
  else
    $error(
        "mgn_snap: reader busy %0d cycles after a request of %0d samples it was never held up in",
        elapsed_q,
        rd_len
    );

  // RDn_STATUS: WAIT while setup waits for a session, REMAIN from the request on
  wait_for_session :
  assert property (rd_state == StSetup && cap_running && !(cap_session && !cap_rearm_wait) |-> waiting)
  else $error("mgn_snap: reader waits for the first sample of a session with WAIT clear");

  wait_only_while_busy :
  assert property (waiting |-> busy && cap_running)
  else $error("mgn_snap: WAIT set while the reader is idle or capture is stopped");

  logic taken;
  logic delivered;

  assign taken = !busy && req;
  assign delivered = out_valid && out_ready;

  remain_from_request :
  assert property (taken && !cancel |=> remain == $past(req_len))
  else $error("mgn_snap: REMAIN %0d after a request of %0d samples", remain, $past(req_len));

  remain_counts_samples :
  assert property (!taken && !cancel && delivered |=> remain == $past(remain) - 24'd1)
  else $error("mgn_snap: REMAIN not decremented by a delivered sample");

  remain_held :
  assert property (!taken && !cancel && !delivered |=> $stable(remain))
  else $error("mgn_snap: REMAIN changed without a request or a delivered sample");

endmodule

module mgn_snap_chk (
    input logic        clk_core,
    input logic        core_rst_n,
    input logic [ 3:0] bank_en,
    input logic [ 3:0] bank_we,
    input logic        cap_wr_en,
    input logic [14:0] cap_wr_addr,
    input logic [47:0] cap_wr_first_tick,
    input logic        cap_complete,
    input logic [15:0] cap_tag,
    input logic [ 3:0] cap_tick_step,
    input logic        rd0_want,
    input logic        rd0_grant,
    input logic [14:0] rd0_addr,
    input logic [47:0] rd0_tick,
    input logic        rd1_want,
    input logic        rd1_grant,
    input logic [14:0] rd1_addr,
    input logic [47:0] rd1_tick
);

  localparam int Words = 32768;

  default clocking @(posedge clk_core);
  endclocking
  default disable iff (!core_rst_n);

  // shadow of what every word holds: tick of lane 0 and session tag
  logic [47:0] shadow_tick [Words];
  logic [15:0] shadow_tag  [Words];
  logic        shadow_valid[Words];

  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int word = 0; word < Words; word++) shadow_valid[word] <= 1'b0;
    end else if (cap_wr_en) begin
      shadow_tick[cap_wr_addr]  <= cap_wr_first_tick;
      shadow_tag[cap_wr_addr]   <= cap_tag;
      shadow_valid[cap_wr_addr] <= 1'b1;
    end
  end

  function automatic bit holds(input logic [14:0] addr, input logic [47:0] tick);
    logic [47:0] first;
    logic [47:0] offset;
    first  = shadow_tick[addr];
    offset = tick - first;
    // the offset is taken modulo 2^48, so a word may straddle the tick wrap
    return shadow_valid[addr] && shadow_tag[addr] == cap_tag &&
        offset <= 48'(7 * cap_tick_step) && (offset % cap_tick_step) == 0;
  endfunction

  logic rd0_fire;
  logic rd1_fire;

  assign rd0_fire = rd0_want && rd0_grant;
  assign rd1_fire = rd1_want && rd1_grant;

  // no overtake and no lapped read
  rd0_reads_written_sample :
  assert property (rd0_fire |-> holds(rd0_addr, rd0_tick))
  else
    $error(
        "mgn_snap: reader 0 read word %0d for tick %0d, which does not hold it", rd0_addr, rd0_tick
    );

  rd1_reads_written_sample :
  assert property (rd1_fire |-> holds(rd1_addr, rd1_tick))
  else
    $error(
        "mgn_snap: reader 1 read word %0d for tick %0d, which does not hold it", rd1_addr, rd1_tick
    );

  // capture writes
  word_written_next_cycle :
  assert property (cap_complete |=> cap_wr_en)
  else $error("mgn_snap: a complete word was not written in the next cycle");

  write_reaches_bank :
  assert property (cap_wr_en |-> bank_en[cap_wr_addr[1:0]] && bank_we[cap_wr_addr[1:0]])
  else $error("mgn_snap: capture write to word %0d did not reach its bank", cap_wr_addr);

  readers_yield_to_capture :
  assert property (cap_wr_en |-> !(rd0_fire && rd0_addr[1:0] == cap_wr_addr[1:0]) &&
                   !(rd1_fire && rd1_addr[1:0] == cap_wr_addr[1:0]))
  else $error("mgn_snap: a reader was granted the bank of a capture write");

  readers_apart :
  assert property (!(rd0_fire && rd1_fire && rd0_addr[1:0] == rd1_addr[1:0]))
  else $error("mgn_snap: both readers granted one bank");

  only_capture_writes :
  assert property ((bank_we & ~bank_en) == 4'd0 && $onehot0(bank_we) && (|bank_we == cap_wr_en))
  else $error("mgn_snap: bank write without a capture write");

endmodule

bind mgn_snap mgn_snap_chk u_mgn_snap_chk (
    .clk_core         (clk_core),
    .core_rst_n       (core_rst_n),
    .bank_en          (bank_en),
    .bank_we          (bank_we),
    .cap_wr_en        (cap_wr_en),
    .cap_wr_addr      (cap_wr_addr),
    .cap_wr_first_tick(u_capture.wr_first_tick_q),
    .cap_complete     (u_capture.cap_complete),
    .cap_tag          (cap_tag),
    .cap_tick_step    (cap_tick_step),
    .rd0_want         (rd0_want),
    .rd0_grant        (rd0_grant),
    .rd0_addr         (rd0_addr),
    .rd0_tick         (u_reader0.issue_tick_q),
    .rd1_want         (rd1_want),
    .rd1_grant        (rd1_grant),
    .rd1_addr         (rd1_addr),
    .rd1_tick         (u_reader1.issue_tick_q)
);

bind mgn_snap mgn_snap_rd_chk u_mgn_snap_rd0_chk (
    .clk_core  (clk_core),
    .core_rst_n(core_rst_n),
    .busy      (rd0_busy),
    .valid     (snap_rd0_valid),
    .ready     (wipe_rd_ready),
    .cancel    (wipe_rd_cancel || ctl_job_abort),
    .sample_i  (snap_rd0_i),
    .sample_q  (snap_rd0_q),
    .last      (snap_rd0_last),
    .err       (snap_rd0_err)
);

bind mgn_snap mgn_snap_rd_chk u_mgn_snap_rd1_chk (
    .clk_core  (clk_core),
    .core_rst_n(core_rst_n),
    .busy      (rd1_busy),
    .valid     (snap_rd1_valid),
    .ready     (rd1_ready),
    .cancel    (icm_rd_cancel || reg_rd1_cancel),
    .sample_i  (snap_rd1_i),
    .sample_q  (snap_rd1_q),
    .last      (snap_rd1_last),
    .err       (snap_rd1_err)
);

bind mgn_snap_reader mgn_snap_rd_bound_chk u_mgn_snap_rd_bound_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .req           (req),
    .req_len       (req_len),
    .cancel        (cancel),
    .busy          (busy),
    .waiting       (waiting),
    .remain        (remain),
    .rd_want       (rd_want),
    .rd_grant      (rd_grant),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .cap_running   (cap_running),
    .cap_session   (cap_session),
    .cap_rearm_wait(cap_rearm_wait),
    .rd_state      (rd_state_q),
    .rd_step       (rd_step_q),
    .rd_len        (rd_len_q)
);
