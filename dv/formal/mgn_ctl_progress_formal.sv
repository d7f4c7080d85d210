// Report and dispatch bounds of the control unit under a slave that answers in time
`ifndef CTL_AW_STALL
`define CTL_AW_STALL 3
`endif
`ifndef CTL_W_STALL
`define CTL_W_STALL 3
`endif
`ifndef CTL_B_WAIT
`define CTL_B_WAIT 7
`endif
`ifndef CTL_DRAIN_BOUND
`define CTL_DRAIN_BOUND 203
`endif

module mgn_ctl_progress_formal (
    input wire          clk_core,
    input wire          core_rst_n,
    input wire [1023:0] ctl_stage_desc,
    input wire          ctl_check_done,
    input wire [   7:0] ctl_check_reason,
    input wire          ctl_abort_req,
    input wire          ctl_abort_flush,
    input wire [  31:0] ctl_abort_seq,
    input wire          snap_idle,
    input wire          cgen_idle,
    input wire          wipe_idle,
    input wire          fft_idle,
    input wire          det_idle,
    input wire          pk_idle,
    input wire          gpc_idle,
    input wire [   1:0] fe_a_rate,
    input wire [   1:0] fe_a_band,
    input wire [   1:0] fe_b_rate,
    input wire [   1:0] fe_b_band,
    input wire [   1:0] wipe_job_err,
    input wire          det_done,
    input wire          pk_done,
    input wire          gpc_done,
    input wire          det_dump_valid,
    input wire [  63:0] det_dump_data,
    input wire          det_dump_last,
    input wire [  63:0] pk_rpt_word,
    input wire [  63:0] fft_rpt_word,
    input wire [  63:0] gpc_rpt_word,
    input wire          ctl_ring_room,
    input wire [  31:0] ctl_ring_entry_addr,
    input wire          ctl_held_free,
    input wire          m_axi_awready,
    input wire          m_axi_wready,
    input wire [   1:0] m_axi_bresp,
    input wire          m_axi_bvalid
);

  `include "mgn_defs.vh"

  localparam integer AW_STALL = `CTL_AW_STALL;
  localparam integer W_STALL = `CTL_W_STALL;
  localparam integer B_WAIT = `CTL_B_WAIT;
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

  localparam [3:0] SQ_IDLE = 4'd0;
  localparam [3:0] SQ_LOAD = 4'd1;
  localparam [3:0] SQ_CHECK = 4'd2;
  localparam [3:0] SQ_RUN = 4'd3;
  localparam [3:0] SQ_ABORT = 4'd4;
  localparam [3:0] SQ_DRAIN = 4'd5;
  localparam [3:0] SQ_ROOM = 4'd6;
  localparam [3:0] SQ_FEED = 4'd7;
  localparam [3:0] SQ_WAIT = 4'd8;

  wire          ctl_push_done;
  wire          ctl_push_accepted;
  wire [   7:0] ctl_push_reason;
  wire [  31:0] ctl_next_seq;
  wire [   4:0] ctl_queue_count;
  wire          ctl_job_running;
  wire          ctl_seq_valid;
  wire          ctl_job_start;
  wire          ctl_job_abort;
  wire [1023:0] ctl_job_desc;
  wire [  31:0] ctl_job_seq;
  wire          ctl_dump_ready;
  wire [   4:0] ctl_rpt_idx;
  wire          ctl_held_wr_en;
  wire [   4:0] ctl_held_wr_idx;
  wire [  63:0] ctl_held_wr_data;
  wire          ctl_rpt_ok;
  wire          ctl_rpt_fail;
  wire          ctl_evt_queue_empty;
  wire          ctl_wr_start;
  wire [  31:0] ctl_wr_start_addr;
  wire          ctl_wr_start_report;
  wire          ctl_wr_end;
  wire          ctl_wr_valid;
  wire          ctl_wr_ready;
  wire [  63:0] ctl_wr_data;
  wire          ctl_wr_last;
  wire          ctl_wr_drained;
  wire          ctl_wr_dump_err;
  wire          ctl_wr_report_err;
  wire          ctl_rpt_tap_valid;
  wire [   4:0] ctl_rpt_tap_idx;
  wire [  63:0] ctl_rpt_tap_word;
  wire [  31:0] m_axi_awaddr;
  wire [   7:0] m_axi_awlen;
  wire          m_axi_awvalid;
  wire          m_axi_wlast;
  wire          m_axi_wvalid;
  wire          m_axi_bready;

  mgn_ctl_queue u_queue (
      .clk_core           (clk_core),
      .core_rst_n         (core_rst_n),
      .ctl_stage_desc     (ctl_stage_desc),
      .ctl_check_done     (ctl_check_done),
      .ctl_check_reason   (ctl_check_reason),
      .ctl_push_done      (ctl_push_done),
      .ctl_push_accepted  (ctl_push_accepted),
      .ctl_push_reason    (ctl_push_reason),
      .ctl_next_seq       (ctl_next_seq),
      .ctl_queue_count    (ctl_queue_count),
      .ctl_job_running    (ctl_job_running),
      .ctl_seq_valid      (ctl_seq_valid),
      .ctl_abort_req      (ctl_abort_req),
      .ctl_abort_flush    (ctl_abort_flush),
      .ctl_abort_seq      (ctl_abort_seq),
      .snap_idle          (snap_idle),
      .cgen_idle          (cgen_idle),
      .wipe_idle          (wipe_idle),
      .fft_idle           (fft_idle),
      .det_idle           (det_idle),
      .pk_idle            (pk_idle),
      .gpc_idle           (gpc_idle),
      .fe_a_rate          (fe_a_rate),
      .fe_a_band          (fe_a_band),
      .fe_b_rate          (fe_b_rate),
      .fe_b_band          (fe_b_band),
      .wipe_job_err       (wipe_job_err),
      .det_done           (det_done),
      .pk_done            (pk_done),
      .gpc_done           (gpc_done),
      .ctl_job_start      (ctl_job_start),
      .ctl_job_abort      (ctl_job_abort),
      .ctl_job_desc       (ctl_job_desc),
      .ctl_job_seq        (ctl_job_seq),
      .det_dump_valid     (det_dump_valid),
      .det_dump_data      (det_dump_data),
      .det_dump_last      (det_dump_last),
      .ctl_dump_ready     (ctl_dump_ready),
      .ctl_rpt_idx        (ctl_rpt_idx),
      .pk_rpt_word        (pk_rpt_word),
      .fft_rpt_word       (fft_rpt_word),
      .gpc_rpt_word       (gpc_rpt_word),
      .ctl_rpt_tap_valid  (ctl_rpt_tap_valid),
      .ctl_rpt_tap_idx    (ctl_rpt_tap_idx),
      .ctl_rpt_tap_word   (ctl_rpt_tap_word),
      .ctl_ring_room      (ctl_ring_room),
      .ctl_ring_entry_addr(ctl_ring_entry_addr),
      .ctl_held_free      (ctl_held_free),
      .ctl_held_wr_en     (ctl_held_wr_en),
      .ctl_held_wr_idx    (ctl_held_wr_idx),
      .ctl_held_wr_data   (ctl_held_wr_data),
      .ctl_rpt_ok         (ctl_rpt_ok),
      .ctl_rpt_fail       (ctl_rpt_fail),
      .ctl_evt_queue_empty(ctl_evt_queue_empty),
      .ctl_wr_start       (ctl_wr_start),
      .ctl_wr_start_addr  (ctl_wr_start_addr),
      .ctl_wr_start_report(ctl_wr_start_report),
      .ctl_wr_end         (ctl_wr_end),
      .ctl_wr_valid       (ctl_wr_valid),
      .ctl_wr_ready       (ctl_wr_ready),
      .ctl_wr_data        (ctl_wr_data),
      .ctl_wr_last        (ctl_wr_last),
      .ctl_wr_drained     (ctl_wr_drained),
      .ctl_wr_dump_err    (ctl_wr_dump_err),
      .ctl_wr_report_err  (ctl_wr_report_err)
  );

  mgn_ctl_axi u_axi (
      .clk_core           (clk_core),
      .core_rst_n         (core_rst_n),
      .ctl_wr_start       (ctl_wr_start),
      .ctl_wr_start_addr  (ctl_wr_start_addr),
      .ctl_wr_start_report(ctl_wr_start_report),
      .ctl_wr_end         (ctl_wr_end),
      .ctl_wr_valid       (ctl_wr_valid),
      .ctl_wr_ready       (ctl_wr_ready),
      .ctl_wr_data        (ctl_wr_data),
      .ctl_wr_last        (ctl_wr_last),
      .ctl_wr_drained     (ctl_wr_drained),
      .ctl_wr_dump_err    (ctl_wr_dump_err),
      .ctl_wr_report_err  (ctl_wr_report_err),
      .ctl_wr_slverr      (),
      .ctl_wr_decerr      (),
      .m_axi_awid         (),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (),
      .m_axi_awburst      (),
      .m_axi_awlock       (),
      .m_axi_awcache      (),
      .m_axi_awprot       (),
      .m_axi_awqos        (),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (),
      .m_axi_wstrb        (),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready)
  );

  // reset in the first cycle only
  reg formal_init_q = 1'b1;

  always @(posedge clk_core) formal_init_q <= 1'b0;

  always @(*) begin
    assume (core_rst_n == !formal_init_q);
  end

  wire aw_done = m_axi_awvalid && m_axi_awready;
  wire w_done = m_axi_wvalid && m_axi_wready;
  wire b_done = m_axi_bvalid && m_axi_bready;
  wire rpt_end = ctl_rpt_ok || ctl_rpt_fail;
  wire [3:0] sq_state = u_queue.sq_state_q;
  wire all_idle = snap_idle && cgen_idle && wipe_idle && fft_idle && det_idle && pk_idle &&
      gpc_idle;

  // slave model
  reg push_pending_q;
  reg [2:0] written_q;
  reg [3:0] aw_stall_q;
  reg [3:0] w_stall_q;
  reg [3:0] b_wait_q;

  wire [2:0] written_now = written_q + {2'd0, w_done && m_axi_wlast} - {2'd0, b_done};

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      push_pending_q <= 1'b0;
      written_q      <= 3'd0;
      aw_stall_q     <= 4'd0;
      w_stall_q      <= 4'd0;
      b_wait_q       <= 4'd0;
    end else begin
      if (ctl_check_done) push_pending_q <= 1'b1;
      else if (ctl_push_done) push_pending_q <= 1'b0;
      written_q  <= written_now;
      aw_stall_q <= (m_axi_awvalid && !m_axi_awready) ? aw_stall_q + 4'd1 : 4'd0;
      w_stall_q  <= (m_axi_wvalid && !m_axi_wready) ? w_stall_q + 4'd1 : 4'd0;
      b_wait_q   <= (written_q != 3'd0 && !b_done) ? b_wait_q + 4'd1 : 4'd0;
    end
  end

  // The slave answers only bursts whose last beat it took, raises AWREADY
  // and WREADY after at most AW_STALL and W_STALL cycles of waiting, and
  // gives the oldest open burst its response within B_WAIT cycles.
  always @(*) begin
    if (push_pending_q) assume (!ctl_check_done);
    if (written_q == 3'd0) assume (!m_axi_bvalid);
    if (aw_stall_q == AW_STALL[3:0]) assume (m_axi_awready);
    if (w_stall_q == W_STALL[3:0]) assume (m_axi_wready);
    if (written_q != 3'd0 && b_wait_q == B_WAIT[3:0]) assume (m_axi_bvalid);
  end

  // Firmware keeps up with the ring and the held report, and addresses are
  // aligned as the register block and the push check make them.
  wire load_dump_addr = u_queue.load_rd_s2 && (u_queue.load_idx_s2 == MGN_DW_DUMP_ADDR);

  always @(*) begin
    assume (ctl_ring_room && ctl_held_free);
    assume (ctl_ring_entry_addr[7:0] == 8'd0);
    if (load_dump_addr) assume (u_queue.ram_rd_data[2:0] == 3'd0);
  end

  // Invariants proved by ctl_order:prove, whose environment contains this
  // one. The writer is empty while the queue is idle, loading, checking or
  // waiting for ring room, and the load pipeline runs in order.
  localparam [4:0] WORD_LAST = 5'd31;

  wire load_issue = u_queue.load_issue_q;
  wire load_s1 = u_queue.load_rd_s1;
  wire load_s2 = u_queue.load_rd_s2;
  wire [4:0] load_idx = u_queue.load_idx_q;
  wire [4:0] load_idx_s1 = u_queue.load_idx_s1;
  wire [4:0] load_idx_s2 = u_queue.load_idx_s2;
  wire load_busy = load_issue || load_s1 || load_s2;
  wire writer_quiet = sq_state == SQ_IDLE || sq_state == SQ_LOAD || sq_state == SQ_CHECK ||
      sq_state == SQ_ROOM;
  wire writer_empty = u_axi.plan_pend_q == 6'd0 && u_axi.fifo_count == 6'd0 &&
      u_axi.flight_q == 3'd0 && !m_axi_awvalid;
  wire pipe_ok = (!(load_s1 && load_s2) || load_idx_s1 == load_idx_s2 + 5'd1) &&
      (!(load_issue && load_s1) || load_idx == load_idx_s1 + 5'd1) &&
      (!(load_issue && !load_s1) || (!load_s2 && load_idx == 5'd0)) &&
      (load_issue || !load_s1 || load_idx_s1 == WORD_LAST) &&
      (load_s1 || !load_s2 || load_idx_s2 == WORD_LAST);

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
