// Assertions for mgn_ctl, bound into every instance
module mgn_ctl_chk (
    input logic        clk_core,
    input logic        core_rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic        pslverr,
    input logic [31:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic [ 2:0] m_axi_awsize,
    input logic [ 1:0] m_axi_awburst,
    input logic [ 3:0] m_axi_awid,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [63:0] m_axi_wdata,
    input logic [ 7:0] m_axi_wstrb,
    input logic        m_axi_wlast,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic [ 6:0] rb_req,
    input logic        ctl_job_start,
    input logic        ctl_job_abort,
    input logic        chain_idle,
    input logic        job_running,
    input logic        aw_report,
    input logic        push_done,
    input logic        push_accepted,
    input logic [31:0] next_seq,
    input logic [ 4:0] queue_count,
    input logic        rpt_ok,
    input logic        rpt_fail,
    input logic [31:0] job_seq,
    input logic        flushing,
    input logic        queue_pop,
    input logic        job_in_hand,
    input logic [ 3:0] sq_state,
    input logic        ring_room,
    input logic        held_free
);

  localparam int APB_LIMIT = 48;
  localparam int FLIGHT_MAX = 4;
  localparam int PAGE_BYTES = 4096;
  localparam logic [3:0] SqIdle = 4'd0;
  localparam logic [3:0] SqLoad = 4'd1;
  localparam logic [3:0] SqRoom = 4'd6;
  localparam logic [3:0] SqFeed = 4'd7;

  logic        out_of_reset_q;
  int          apb_wait_q;
  int          flight_q;
  int          dump_flight_q;
  logic [31:0] pushed_q;
  logic [31:0] reported_q;
  logic [31:0] started_q;
  logic [31:0] popped_q;
  logic [ 7:0] burst_len_q                                               [8];
  logic        burst_report_q                                            [8];
  logic [ 2:0] aw_ptr_q;
  logic [ 2:0] w_ptr_q;
  logic [ 2:0] b_ptr_q;
  logic [ 7:0] beat_q;
  logic [ 3:0] sq_state_q;

  wire         aw_done = m_axi_awvalid & m_axi_awready;
  wire         w_done = m_axi_wvalid & m_axi_wready;
  wire         b_done = m_axi_bvalid & m_axi_bready;
  wire         rpt_end = rpt_ok | rpt_fail;
  wire         job_taken = sq_state_q == SqIdle && sq_state == SqLoad;
  wire         report_taken = sq_state_q == SqRoom && sq_state == SqFeed;
  // push_done and the queue count move in the same cycle
  wire  [31:0] pushed_now = pushed_q + 32'(push_done && push_accepted);

  // bookkeeping
  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_of_reset_q <= 1'b0;
      apb_wait_q     <= 0;
      flight_q       <= 0;
      dump_flight_q  <= 0;
      pushed_q       <= '0;
      reported_q     <= '0;
      started_q      <= '0;
      popped_q       <= '0;
      aw_ptr_q       <= '0;
      w_ptr_q        <= '0;
      b_ptr_q        <= '0;
      beat_q         <= '0;
      sq_state_q     <= SqIdle;
    end else begin
      out_of_reset_q <= 1'b1;
      sq_state_q <= sq_state;
      apb_wait_q <= (psel && penable && !pready) ? apb_wait_q + 1 : 0;
      flight_q <= flight_q + int'(aw_done) - int'(b_done);
      dump_flight_q  <= dump_flight_q + int'(aw_done && !aw_report) -
          int'(b_done && !burst_report_q[b_ptr_q]);
      if (aw_done) begin
        burst_len_q[aw_ptr_q]    <= m_axi_awlen;
        burst_report_q[aw_ptr_q] <= aw_report;
        aw_ptr_q                 <= aw_ptr_q + 1'b1;
      end
      if (w_done) begin
        beat_q <= m_axi_wlast ? 8'd0 : beat_q + 1'b1;
        if (m_axi_wlast) w_ptr_q <= w_ptr_q + 1'b1;
      end
      if (b_done) b_ptr_q <= b_ptr_q + 1'b1;
      if (push_done && push_accepted) pushed_q <= pushed_q + 1'b1;
      if (rpt_end) reported_q <= reported_q + 1'b1;
      if (ctl_job_start) started_q <= started_q + 1'b1;
      if (queue_pop) popped_q <= popped_q + 1'b1;
    end
  end

  // APB
  a_apb_ready_in_access :
  assert property (@(posedge clk_core) disable iff (!core_rst_n) pready |-> psel && penable);
  a_apb_err_with_ready :
  assert property (@(posedge clk_core) disable iff (!core_rst_n) pslverr |-> pready);
  a_apb_ready_pulse :
  assert property (@(posedge clk_core) disable iff (!core_rst_n) pready |=> !pready);
  a_apb_limit :
  assert property (@(posedge clk_core) disable iff (!core_rst_n) apb_wait_q < APB_LIMIT);
  a_apb_master_stable :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));
  a_rb_one_request :
  assert property (@(posedge clk_core) disable iff (!core_rst_n) $onehot0(rb_req));

  // AXI handshakes
  a_aw_stable :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));
  a_w_stable :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));
  a_aw_fields :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      m_axi_awvalid |-> m_axi_awlen <= 8'd15 && m_axi_awsize == 3'd3 && m_axi_awburst == 2'b01 &&
      m_axi_awid == 4'd0 && m_axi_awaddr[2:0] == 3'd0);
  a_w_strobes :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      m_axi_wvalid |-> m_axi_wstrb == 8'hFF);
  a_no_page_cross :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      m_axi_awvalid |-> 32'(m_axi_awaddr[11:0]) + (32'(m_axi_awlen) + 1) * 8 <= PAGE_BYTES);
  a_bready :
  assert property (@(posedge clk_core) disable iff (!core_rst_n) out_of_reset_q |-> m_axi_bready);
  a_flight_max :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      flight_q <= FLIGHT_MAX && flight_q >= 0);
  a_w_after_aw :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      m_axi_wvalid |-> w_ptr_q != aw_ptr_q);
  a_wlast_position :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      w_done |-> m_axi_wlast == (beat_q == burst_len_q[w_ptr_q]));
  a_b_after_w :
  assert property (@(posedge clk_core) disable iff (!core_rst_n) b_done |-> b_ptr_q != w_ptr_q);

  // ordering
  a_report_after_dump :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      m_axi_awvalid && aw_report |-> dump_flight_q == 0);
  a_report_in_order :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      rpt_end |-> job_seq == reported_q && reported_q < pushed_now);
  a_seq_matches_pushes :
  assert property (@(posedge clk_core) disable iff (!core_rst_n) next_seq == pushed_now);
  // every accepted push is queued, in the chain or reported, exactly once
  a_jobs_conserved :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      pushed_now == reported_q + 32'(queue_count) + 32'(job_in_hand || rpt_end));
  a_queue_count :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      queue_count <= 5'd16 && 32'(queue_count) == pushed_now - popped_q &&
      popped_q - reported_q <= 32'd1 && started_q <= popped_q);
  a_start_when_idle :
  assert property (@(posedge clk_core) disable iff (!core_rst_n) ctl_job_start |-> $past(
      chain_idle
  ) && !flushing);
  a_abort_in_job :
  assert property (@(posedge clk_core) disable iff (!core_rst_n) ctl_job_abort |-> $past(
      job_running
  ));

  // A job is taken from the queue, and a report is started, only with ring
  // room and free holding registers. We look in the cycle after the decision,
  // so the registers already hold every report outcome of the decision cycle.
  a_take_with_room :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      job_taken || report_taken |-> ring_room && held_free);

endmodule

bind mgn_ctl mgn_ctl_chk u_mgn_ctl_chk (
    .clk_core(clk_core),
    .core_rst_n(core_rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awid(m_axi_awid),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .rb_req({
      ctl_rb_req_fe,
      ctl_rb_req_snap,
      ctl_rb_req_cgen,
      ctl_rb_req_wipe,
      ctl_rb_req_fft,
      ctl_rb_req_det,
      ctl_rb_req_pk
    }),
    .ctl_job_start(ctl_job_start),
    .ctl_job_abort(ctl_job_abort),
    .chain_idle(snap_idle & cgen_idle & wipe_idle & fft_idle & det_idle & pk_idle),
    .job_running(ctl_job_running),
    .aw_report(u_axi.aw_report_q),
    .push_done(ctl_push_done),
    .push_accepted(ctl_push_accepted),
    .next_seq(ctl_next_seq),
    .queue_count(ctl_queue_count),
    .rpt_ok(ctl_rpt_ok),
    .rpt_fail(ctl_rpt_fail),
    .job_seq(ctl_job_seq),
    .flushing(u_queue.flush_left_q != 5'd0),
    .queue_pop(u_queue.pop),
    .job_in_hand(u_queue.sq_state_q != 4'd0 && u_queue.sq_state_q != 4'd1),
    .sq_state(u_queue.sq_state_q),
    .ring_room(ctl_ring_room),
    .held_free(ctl_held_free)
);

// Abort wait, the concurrent twin of the ctl_order abort_wait proof
module mgn_ctl_abort_chk #(
    parameter int AbortWait = 65536
) (
    input logic       clk_core,
    input logic       core_rst_n,
    input logic [3:0] sq_state
);

  localparam logic [3:0] SqAbort = 4'd4;

  int abort_cycles_q;

  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) abort_cycles_q <= 0;
    else abort_cycles_q <= (sq_state == SqAbort) ? abort_cycles_q + 1 : 0;
  end

  abort_wait_bounded :
  assert property (@(posedge clk_core) disable iff (!core_rst_n) abort_cycles_q <= AbortWait)
  else $error("mgn_ctl: abort wait of %0d cycles", abort_cycles_q);

endmodule

bind mgn_ctl mgn_ctl_abort_chk #(
    .AbortWait(65536)
) u_mgn_ctl_abort_chk (
    .clk_core  (clk_core),
    .core_rst_n(core_rst_n),
    .sq_state  (u_queue.sq_state_q)
);

// Report, dispatch and queue-wait bounds, the concurrent twins of ctl_progress:prove.
// A phase is only checked while the slave and the firmware keep to the
// proof's limits, because a slower slave or a full ring stretches it legally.
module mgn_ctl_progress_chk #(
    parameter int AwStall = 3,
    parameter int WStall = 3,
    parameter int BWait = 7,
    parameter int DrainBound = 203,
    parameter int ReportBound = 442,
    parameter int DispatchBound = 36,
    parameter int QueueBound = 479
) (
    input logic       clk_core,
    input logic       core_rst_n,
    input logic [3:0] sq_state,
    input logic [4:0] queue_count,
    input logic       all_idle,
    input logic       queue_pop,
    input logic       ring_room,
    input logic       held_free,
    input logic       wr_start,
    input logic       wr_end,
    input logic       wr_last_in,
    input logic       wr_in,
    input logic       wr_drained,
    input logic       m_axi_awvalid,
    input logic       m_axi_awready,
    input logic       m_axi_wvalid,
    input logic       m_axi_wready,
    input logic       m_axi_wlast,
    input logic       m_axi_bvalid,
    input logic       m_axi_bready
);

  localparam logic [3:0] SqIdle = 4'd0;
  localparam logic [3:0] SqLoad = 4'd1;
  localparam logic [3:0] SqCheck = 4'd2;
  localparam logic [3:0] SqRun = 4'd3;
  localparam logic [3:0] SqDrain = 4'd5;
  localparam logic [3:0] SqRoom = 4'd6;
  localparam logic [3:0] SqFeed = 4'd7;
  localparam logic [3:0] SqWait = 4'd8;

  int aw_stall_q;
  int w_stall_q;
  int b_wait_q;
  int written_q;
  int drain_cycles_q;
  int report_cycles_q;
  int dispatch_cycles_q;
  int queue_cycles_q;
  logic closed_q;
  logic drain_excused_q;
  logic report_excused_q;
  logic dispatch_excused_q;
  logic queue_excused_q;

  wire b_done = m_axi_bvalid && m_axi_bready;
  wire slave_ok = aw_stall_q <= AwStall && w_stall_q <= WStall && b_wait_q <= BWait;
  wire env_ok = slave_ok && ring_room && held_free;
  wire report_phase = sq_state inside {SqDrain, SqRoom, SqFeed, SqWait};
  wire dispatch_phase = all_idle && ((sq_state == SqIdle && queue_count != 5'd0) ||
      sq_state == SqLoad || sq_state == SqCheck);
  wire queue_phase = all_idle && queue_count != 5'd0 && sq_state != SqRun && !queue_pop;

  // slave timing
  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      aw_stall_q <= 0;
      w_stall_q  <= 0;
      b_wait_q   <= 0;
      written_q  <= 0;
    end else begin
      aw_stall_q <= (m_axi_awvalid && !m_axi_awready) ? aw_stall_q + 1 : 0;
      w_stall_q  <= (m_axi_wvalid && !m_axi_wready) ? w_stall_q + 1 : 0;
      b_wait_q   <= (written_q != 0 && !b_done) ? b_wait_q + 1 : 0;
      written_q  <= written_q + int'(m_axi_wvalid && m_axi_wready && m_axi_wlast) - int'(b_done);
    end
  end

  // drain of a closed writer stream
  wire drain_phase = closed_q && !wr_drained;

  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      closed_q        <= 1'b0;
      drain_cycles_q  <= 0;
      drain_excused_q <= 1'b0;
    end else begin
      if (wr_start) closed_q <= 1'b0;
      else if (wr_end || wr_last_in) closed_q <= 1'b1;
      drain_cycles_q  <= drain_phase ? drain_cycles_q + 1 : 0;
      drain_excused_q <= drain_phase && (drain_excused_q || !slave_ok || wr_in || wr_start);
    end
  end

  // phase counters
  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      report_cycles_q    <= 0;
      dispatch_cycles_q  <= 0;
      queue_cycles_q     <= 0;
      report_excused_q   <= 1'b0;
      dispatch_excused_q <= 1'b0;
      queue_excused_q    <= 1'b0;
    end else begin
      report_cycles_q    <= report_phase ? report_cycles_q + 1 : 0;
      dispatch_cycles_q  <= dispatch_phase ? dispatch_cycles_q + 1 : 0;
      queue_cycles_q     <= queue_phase ? queue_cycles_q + 1 : 0;
      report_excused_q   <= report_phase && (report_excused_q || !env_ok);
      dispatch_excused_q <= dispatch_phase && (dispatch_excused_q || !env_ok);
      queue_excused_q    <= queue_phase && (queue_excused_q || !env_ok);
    end
  end

  drain_bounded :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      drain_excused_q || !slave_ok || drain_cycles_q <= DrainBound)
  else $error("mgn_ctl: writer still busy %0d cycles after its stream closed", drain_cycles_q);
  report_bounded :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      report_excused_q || !env_ok || report_cycles_q <= ReportBound)
  else $error("mgn_ctl: report %0d cycles after the end of the run", report_cycles_q);
  dispatch_bounded :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      dispatch_excused_q || !env_ok || dispatch_cycles_q <= DispatchBound)
  else $error("mgn_ctl: queued job waited %0d cycles to start", dispatch_cycles_q);
  queue_wait_bounded :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      queue_excused_q || !env_ok || queue_cycles_q <= QueueBound)
  else $error("mgn_ctl: head job held %0d cycles by an idle engine", queue_cycles_q);

endmodule

bind mgn_ctl mgn_ctl_progress_chk u_mgn_ctl_progress_chk (
    .clk_core     (clk_core),
    .core_rst_n   (core_rst_n),
    .sq_state     (u_queue.sq_state_q),
    .queue_count  (ctl_queue_count),
    .all_idle     (snap_idle & cgen_idle & wipe_idle & fft_idle & det_idle & pk_idle & gpc_idle),
    .queue_pop    (u_queue.pop),
    .ring_room    (ctl_ring_room),
    .held_free    (ctl_held_free),
    .wr_start     (ctl_wr_start),
    .wr_end       (ctl_wr_end),
    .wr_last_in   (ctl_wr_valid && ctl_wr_ready && ctl_wr_last),
    .wr_in        (ctl_wr_valid && ctl_wr_ready),
    .wr_drained   (ctl_wr_drained),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);

// The grid's dump FIFO drains on an abort, so the word that the writer could not take yet is
// withdrawn in the cycle after ctl_job_abort. We allow that on the writer's word FIFO in the
// abort cycle and in no other.
module mgn_ctl_writer_chk (
    input logic ctl_job_abort
);

  assign u_axi.u_word_fifo.u_fifo_sync_chk.in_withdraw = ctl_job_abort;

endmodule

bind mgn_ctl mgn_ctl_writer_chk u_mgn_ctl_writer_chk (.ctl_job_abort(ctl_job_abort));
