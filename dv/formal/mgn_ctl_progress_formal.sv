// Report and dispatch bounds of the control unit under a slave that answers in time
`ifndef CTL_DRAIN_BOUND
`define CTL_DRAIN_BOUND 203
`endif
`define CTL_SLAVE_IN_TIME

module mgn_ctl_progress_formal (
    `include "mgn_ctl_formal_ports.svh"
);

  `include "mgn_defs.vh"
  `include "mgn_ctl_formal_env.svh"

  localparam integer DRAIN_BOUND = `CTL_DRAIN_BOUND;
  localparam integer COUNT_W = 10;

  // The drain and the wait each take at most DRAIN_BOUND + 2 and + 1 cycles
  // (ctl_drain proves the writer's part), the feed 32 cycles and the ring
  // room state one.
  localparam integer DRAIN_MAX = DRAIN_BOUND + 1;
  localparam integer WAIT_MAX = DRAIN_BOUND;
  localparam integer FEED_FIRST = DRAIN_MAX + 2;
  localparam integer REPORT_BOUND = FEED_FIRST + 33 + WAIT_MAX;
  localparam integer LOAD_CYCLES = 34;
  localparam integer DISPATCH_BOUND = LOAD_CYCLES + 2;
  localparam integer QUEUE_BOUND = REPORT_BOUND + LOAD_CYCLES + 3;

  wire all_idle = snap_idle && cgen_idle && wipe_idle && fft_idle && det_idle && pk_idle &&
      gpc_idle;

  // firmware keeps up with the ring and the held report
  always @(*) begin
    assume (ctl_ring_room && ctl_held_free);
  end

  // Invariants proved by ctl_order:prove, whose environment contains this
  // one. The writer is empty while the queue is idle, loading, checking or
  // waiting for ring room, and the load pipeline runs in order.
  always @(*) begin
    if (core_rst_n) begin
      assume (!writer_quiet || writer_empty);
      assume (!load_busy || sq_state == SQ_LOAD);
      assume (sq_state != SQ_LOAD || ctl_queue_count != 5'd0);
      assume (ctl_queue_count <= 5'd16);
      assume (pipe_ok);
      assume (sq_state == SQ_RUN || sq_state == SQ_ABORT || !u_queue.dump_open_q);
    end
  end

  // Cycles spent in the drain and wait states, and how many of them in a
  // row the writer has not drained. Both states feed the writer nothing,
  // and ctl_drain:prove shows that a closed stream is undrained for at most
  // DRAIN_BOUND cycles after the one that closed it. The drain state closes
  // the stream in its first cycle at the latest (ctl_wr_end), the wait state
  // finds it closed by the last report word.
  reg [COUNT_W-1:0] drain_state_q;
  reg [COUNT_W-1:0] wait_state_q;
  reg [COUNT_W-1:0] undrained_q;
  wire writer_closing = sq_state == SQ_DRAIN || sq_state == SQ_WAIT;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      drain_state_q <= {COUNT_W{1'b0}};
      wait_state_q  <= {COUNT_W{1'b0}};
      undrained_q   <= {COUNT_W{1'b0}};
    end else begin
      drain_state_q <= (sq_state == SQ_DRAIN) ? drain_state_q + 1'b1 : {COUNT_W{1'b0}};
      wait_state_q  <= (sq_state == SQ_WAIT) ? wait_state_q + 1'b1 : {COUNT_W{1'b0}};
      undrained_q   <= (writer_closing && !ctl_wr_drained) ? undrained_q + 1'b1 : {COUNT_W{1'b0}};
    end
  end

  // writer invariants proved by ctl_drain:prove
  always @(*) begin
    if (core_rst_n) begin
      assume (u_axi.flight_q <= 3'd4 && (!m_axi_awvalid || u_axi.flight_q != 3'd0));
    end
  end

  always @(*) begin
    if (core_rst_n && !ctl_wr_drained) begin
      if (sq_state == SQ_DRAIN) assume (undrained_q <= DRAIN_BOUND[COUNT_W-1:0]);
      if (sq_state == SQ_WAIT) assume (undrained_q <= DRAIN_BOUND[COUNT_W-1:0] - 1'b1);
    end
  end

  // cycles from the end of a run to the report
  reg [COUNT_W-1:0] report_cycles_q;
  wire report_phase = sq_state == SQ_DRAIN || sq_state == SQ_ROOM || sq_state == SQ_FEED ||
      sq_state == SQ_WAIT;

  // cycles a queued job waits on an idle controller and idle units to start
  reg [COUNT_W-1:0] dispatch_cycles_q;
  wire dispatch_phase = all_idle && ((sq_state == SQ_IDLE && ctl_queue_count != 5'd0) ||
      sq_state == SQ_LOAD || sq_state == SQ_CHECK);

  // cycles the head of the queue waits while no job runs and the units are idle
  reg [COUNT_W-1:0] queue_cycles_q;
  wire queue_phase = all_idle && ctl_queue_count != 5'd0 && sq_state != SQ_RUN && !u_queue.pop;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      report_cycles_q   <= {COUNT_W{1'b0}};
      dispatch_cycles_q <= {COUNT_W{1'b0}};
      queue_cycles_q    <= {COUNT_W{1'b0}};
    end else begin
      report_cycles_q   <= report_phase ? report_cycles_q + 1'b1 : {COUNT_W{1'b0}};
      dispatch_cycles_q <= dispatch_phase ? dispatch_cycles_q + 1'b1 : {COUNT_W{1'b0}};
      queue_cycles_q    <= queue_phase ? queue_cycles_q + 1'b1 : {COUNT_W{1'b0}};
    end
  end

  // load position, 1 in the first load cycle and 34 in the cycle of the pop
  wire [COUNT_W-1:0] load_pos = load_issue ? {5'd0, load_idx} + 1'b1 : load_s1 ? 10'd33 : 10'd34;
  wire [COUNT_W-1:0] feed_idx = {5'd0, u_queue.feed_idx_q};

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      report_bounded : assert (report_cycles_q <= REPORT_BOUND[COUNT_W-1:0]);
      dispatch_bounded : assert (dispatch_cycles_q <= DISPATCH_BOUND[COUNT_W-1:0]);
      queue_wait_bounded : assert (queue_cycles_q <= QUEUE_BOUND[COUNT_W-1:0]);

      inv_state_valid : assert (sq_state <= SQ_WAIT);
      inv_load_busy : assert (sq_state != SQ_LOAD || load_busy);
      inv_feed_room :
      assert (sq_state != SQ_FEED || u_axi.fifo_count <= {1'b0, u_queue.feed_idx_q});
      inv_drain_undrained :
      assert (sq_state != SQ_DRAIN || ctl_wr_drained || drain_state_q == undrained_q);
      inv_closing_quiet : assert (!writer_closing || (!ctl_wr_start && !ctl_wr_valid));
      inv_drain_end : assert (sq_state != SQ_DRAIN || drain_state_q == 10'd0 || !ctl_wr_end);
      inv_drain_max : assert (sq_state != SQ_DRAIN || drain_state_q <= DRAIN_MAX);
      inv_wait_undrained :
      assert (sq_state != SQ_WAIT || ctl_wr_drained || wait_state_q == undrained_q);
      inv_wait_max : assert (sq_state != SQ_WAIT || wait_state_q <= WAIT_MAX);
      inv_report_drain : assert (sq_state != SQ_DRAIN || report_cycles_q == drain_state_q);
      inv_report_room : assert (sq_state != SQ_ROOM || report_cycles_q <= DRAIN_MAX + 1);
      inv_report_feed : assert (sq_state != SQ_FEED || report_cycles_q <= FEED_FIRST + feed_idx);
      inv_report_wait :
      assert (sq_state != SQ_WAIT || report_cycles_q <= FEED_FIRST + 32 + wait_state_q);
      inv_report_other : assert (report_phase || report_cycles_q <= REPORT_BOUND);
      inv_report_reset :
      assert (!(sq_state == SQ_DRAIN || sq_state == SQ_ROOM) || report_cycles_q <= DRAIN_MAX + 1);

      inv_dispatch_idle : assert (sq_state != SQ_IDLE || dispatch_cycles_q == 10'd0);
      inv_dispatch_load : assert (sq_state != SQ_LOAD || dispatch_cycles_q <= load_pos);
      inv_dispatch_check : assert (sq_state != SQ_CHECK || dispatch_cycles_q <= LOAD_CYCLES + 1);
      inv_dispatch_other :
      assert (sq_state == SQ_IDLE || sq_state == SQ_LOAD || sq_state == SQ_CHECK ||
              sq_state == SQ_RUN || sq_state == SQ_ROOM || dispatch_cycles_q == 10'd0);

      inv_queue_check : assert (sq_state != SQ_CHECK || queue_cycles_q == 10'd0);
      inv_queue_run : assert (sq_state != SQ_RUN || queue_cycles_q <= 10'd1);
      inv_queue_abort :
      assert (sq_state != SQ_ABORT || queue_cycles_q == 10'd0 ||
              (queue_cycles_q == 10'd1 && u_queue.abort_timer_q != 16'd0));
      inv_queue_report : assert (!report_phase || queue_cycles_q <= report_cycles_q + 10'd2);
      inv_queue_idle : assert (sq_state != SQ_IDLE || queue_cycles_q <= REPORT_BOUND + 2);
      inv_queue_load :
      assert (sq_state != SQ_LOAD || queue_cycles_q <= REPORT_BOUND + 2 + load_pos);
    end
  end

`ifdef CTL_REACH
  // Witness run: a job pushed in cycle 2 reaches its report under the
  // assumptions above, so they leave the normal path open.
  reg [1:0] reach_cycle_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) reach_cycle_q <= 2'd0;
    else if (reach_cycle_q != 2'd3) reach_cycle_q <= reach_cycle_q + 2'd1;
  end

  always @(*) begin
    assume (ctl_check_done == (reach_cycle_q == 2'd2));
    assume (all_idle && pk_done && gpc_done && !det_dump_valid);
    assume (!ctl_abort_req && wipe_job_err == 2'd0 && ctl_check_reason == MGN_REF_NONE);
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      never_reported : assert (!ctl_rpt_ok);
    end
  end
`endif

endmodule
