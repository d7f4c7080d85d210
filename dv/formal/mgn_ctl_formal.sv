// Job queue and AXI writer of the control unit, against a free environment
`ifndef CTL_ABORT_WAIT_W
`define CTL_ABORT_WAIT_W 16
`endif

module mgn_ctl_formal (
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

  localparam integer FLIGHT_MAX = 4;
  localparam [3:0] SQ_IDLE = 4'd0;
  localparam [3:0] SQ_LOAD = 4'd1;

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

  mgn_ctl_queue #(
      .ABORT_WAIT_W(`CTL_ABORT_WAIT_W)
  ) u_queue (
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
  wire push_in = ctl_push_done && ctl_push_accepted;

  // environment bookkeeping
  reg stream_report_q;
  reg push_pending_q;
  reg [3:0] bursts_issued_q;
  reg [3:0] bursts_written_q;
  reg [3:0] bursts_answered_q;
  reg [7:0] burst_report_q;

  // a burst belongs to the stream opened by the last ctl_wr_start
  wire report_burst = stream_report_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      stream_report_q   <= 1'b0;
      push_pending_q    <= 1'b0;
      bursts_issued_q   <= 4'd0;
      bursts_written_q  <= 4'd0;
      bursts_answered_q <= 4'd0;
      burst_report_q    <= 8'd0;
    end else begin
      if (ctl_wr_start) stream_report_q <= ctl_wr_start_report;
      if (ctl_check_done) push_pending_q <= 1'b1;
      else if (ctl_push_done) push_pending_q <= 1'b0;
      if (aw_done) begin
        bursts_issued_q <= bursts_issued_q + 4'd1;
        burst_report_q[bursts_issued_q[2:0]] <= report_burst;
      end
      if (w_done && m_axi_wlast) bursts_written_q <= bursts_written_q + 4'd1;
      if (b_done) bursts_answered_q <= bursts_answered_q + 4'd1;
    end
  end

  // The register block holds the push write until push_done, so a new check
  // never lands while one is pending. The slave answers only written bursts.
  always @(*) begin
    if (push_pending_q) assume (!ctl_check_done);
    if (bursts_answered_q == bursts_written_q) assume (!m_axi_bvalid);
  end

  // Ring entries are 256-byte aligned by the register block, and the push
  // check refuses a dump address that is not 8-byte aligned. The queue RAM is
  // free here, so we put the second rule on the word as it is loaded.
  wire load_dump_addr = u_queue.load_rd_s2 && (u_queue.load_idx_s2 == MGN_DW_DUMP_ADDR);

  always @(*) begin
    assume (ctl_ring_entry_addr[7:0] == 8'd0);
    if (load_dump_addr) assume (u_queue.ram_rd_data[2:0] == 3'd0);
  end

  // ordering counters
  reg [31:0] pushed_q;
  reg [31:0] reported_q;
  reg [2:0] dump_flight_q;
  reg [3:0] beat_q;
  reg [3:0] burst_len_q[0:7];

  wire [31:0] pushed_now = pushed_q + {31'd0, push_in};
  wire answer_report = burst_report_q[bursts_answered_q[2:0]];
  wire [3:0] flight = bursts_issued_q - bursts_answered_q;
  wire job_in_hand = (u_queue.sq_state_q != SQ_IDLE && u_queue.sq_state_q != SQ_LOAD) || rpt_end;
  wire [12:0] burst_end = {1'b0, m_axi_awaddr[11:0]} + {2'b00, m_axi_awlen + 8'd1, 3'd0};

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pushed_q      <= 32'd0;
      reported_q    <= 32'd0;
      dump_flight_q <= 3'd0;
      beat_q        <= 4'd0;
    end else begin
      if (push_in) pushed_q <= pushed_q + 32'd1;
      if (rpt_end) reported_q <= reported_q + 32'd1;
      dump_flight_q <= dump_flight_q + {2'd0, aw_done && !report_burst} -
          {2'd0, b_done && !answer_report};
      if (aw_done) burst_len_q[bursts_issued_q[2:0]] <= m_axi_awlen[3:0];
      if (w_done) beat_q <= m_axi_wlast ? 4'd0 : beat_q + 4'd1;
    end
  end

`ifdef CTL_SAFETY
  always @(posedge clk_core) begin
    if (core_rst_n) begin
      // nothing lost, duplicated or reordered
      seq_matches_pushes : assert (ctl_next_seq == pushed_now);
      report_in_order :
      assert (!rpt_end || (ctl_job_seq == reported_q && pushed_now != reported_q));
      jobs_conserved :
      assert (pushed_now == reported_q + {27'd0, ctl_queue_count} + {31'd0, job_in_hand});
      queue_bounded : assert (ctl_queue_count <= 5'd16);

      // report after the dump's last response
      report_after_dump : assert (!(m_axi_awvalid && report_burst) || dump_flight_q == 3'd0);

      // bursts
      flight_max : assert ({1'b0, flight} + {4'd0, m_axi_awvalid} <= FLIGHT_MAX);
      burst_len_max : assert (!m_axi_awvalid || m_axi_awlen <= 8'd15);
      no_page_cross : assert (!m_axi_awvalid || burst_end <= 13'd4096);
      w_after_aw : assert (!m_axi_wvalid || bursts_written_q != bursts_issued_q);
      wlast_position :
      assert (!w_done || m_axi_wlast == (beat_q == burst_len_q[bursts_written_q[2:0]]));
    end
  end

  // Induction helpers. They tie the counters above to the queue state and
  // the writer FIFOs, so that k-induction closes after a few steps.
  localparam [3:0] SQ_CHECK = 4'd2;
  localparam [3:0] SQ_RUN = 4'd3;
  localparam [3:0] SQ_ABORT = 4'd4;
  localparam [3:0] SQ_ROOM = 4'd6;
  localparam [4:0] WORD_LAST = 5'd31;

  wire [3:0] sq_state = u_queue.sq_state_q;
  wire load_issue = u_queue.load_issue_q;
  wire load_s1 = u_queue.load_rd_s1;
  wire load_s2 = u_queue.load_rd_s2;
  wire [4:0] load_idx = u_queue.load_idx_q;
  wire [4:0] load_idx_s1 = u_queue.load_idx_s1;
  wire [4:0] load_idx_s2 = u_queue.load_idx_s2;
  wire load_busy = load_issue || load_s1 || load_s2;
  wire dump_word_loaded = sq_state == SQ_CHECK ||
      (sq_state == SQ_LOAD && load_s2 && load_idx_s2 > MGN_DW_DUMP_ADDR);
  wire writer_quiet = sq_state == SQ_IDLE || sq_state == SQ_LOAD ||
      sq_state == SQ_CHECK || sq_state == SQ_ROOM;
  wire writer_empty = u_axi.plan_pend_q == 6'd0 && u_axi.fifo_count == 6'd0 &&
      u_axi.flight_q == 3'd0 && !m_axi_awvalid;

  // load pipeline: indexes follow each other and end at the last word
  wire pipe_ok = (!(load_s1 && load_s2) || load_idx_s1 == load_idx_s2 + 5'd1) &&
      (!(load_issue && load_s1) || load_idx == load_idx_s1 + 5'd1) &&
      (!(load_issue && !load_s1) || (!load_s2 && load_idx == 5'd0)) &&
      (load_issue || !load_s1 || load_idx_s1 == WORD_LAST) &&
      (load_s1 || !load_s2 || load_idx_s2 == WORD_LAST);

  // writer FIFOs against the shadow of accepted bursts
  wire [2:0] len_count = u_axi.u_len_fifo.fifo_count_q;
  wire [2:0] tag_count = u_axi.u_tag_fifo.fifo_count_q;
  wire [1:0] len_rd_ptr = u_axi.u_len_fifo.fifo_rd_ptr_q;
  wire [1:0] tag_rd_ptr = u_axi.u_tag_fifo.fifo_rd_ptr_q;
  wire [3:0] waiting_w = bursts_issued_q - bursts_written_q;
  wire [3:0] waiting_b = bursts_written_q - bursts_answered_q;
  reg fifo_ok;
  reg [2:0] dump_in_window;
  reg [1:0] len_slot;
  reg [1:0] tag_slot;
  reg [2:0] written_slot;
  reg [2:0] answered_slot;
  integer entry;

  // FIFO slots and shadow slots wrap, so the indexes are cut to width first
  always @(*) begin
    fifo_ok = u_axi.u_len_fifo.fifo_wr_ptr_q == len_rd_ptr + len_count[1:0] &&
        u_axi.u_tag_fifo.fifo_wr_ptr_q == tag_rd_ptr + tag_count[1:0];
    dump_in_window = 3'd0;
    for (entry = 0; entry < 4; entry = entry + 1) begin
      len_slot = len_rd_ptr + entry[1:0];
      tag_slot = tag_rd_ptr + entry[1:0];
      written_slot = bursts_written_q[2:0] + entry[2:0];
      answered_slot = bursts_answered_q[2:0] + entry[2:0];
      if (entry < len_count) begin
        fifo_ok = fifo_ok && u_axi.u_len_fifo.fifo_mem[len_slot] == burst_len_q[written_slot];
      end
      if (entry < tag_count) begin
        fifo_ok = fifo_ok && u_axi.u_tag_fifo.fifo_mem[tag_slot] == burst_report_q[answered_slot];
      end
      if (entry < flight && !burst_report_q[answered_slot]) begin
        dump_in_window = dump_in_window + 3'd1;
      end
    end
  end

  wire beat_ok = u_axi.w_beat_q == beat_q && (len_count != 3'd0 || beat_q == 4'd0) &&
      (len_count == 3'd0 || beat_q <= burst_len_q[bursts_written_q[2:0]]);
  wire count_ok = {1'b0, len_count} == waiting_w && {1'b0, tag_count} == flight &&
      waiting_b <= flight && {1'b0, u_axi.flight_q} == flight + {3'd0, m_axi_awvalid} &&
      u_axi.flight_q <= FLIGHT_MAX;
  wire kind_ok = stream_report_q == u_axi.plan_report_q &&
      (!m_axi_awvalid || u_axi.aw_report_q == stream_report_q) &&
      (!stream_report_q || dump_flight_q == 3'd0) && dump_flight_q == dump_in_window;

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      inv_push_pending : assert (push_pending_q == (u_queue.copy_busy_q || ctl_push_done));
      inv_copy_room : assert (!u_queue.copy_busy_q || ctl_queue_count < 5'd16);
      inv_load_state : assert (!load_busy || sq_state == SQ_LOAD);
      inv_load_count : assert (sq_state != SQ_LOAD || ctl_queue_count != 5'd0);
      inv_load_pipe : assert (pipe_ok);
      inv_report_idle : assert (!rpt_end || sq_state == SQ_IDLE);
      inv_job_seq : assert (!(sq_state != SQ_IDLE || rpt_end) || ctl_job_seq == reported_q);
      inv_dump_closed : assert (sq_state == SQ_RUN || sq_state == SQ_ABORT || !u_queue.dump_open_q);
      inv_writer_quiet : assert (!writer_quiet || writer_empty);
      inv_counts : assert (count_ok);
      inv_fifos : assert (fifo_ok);
      inv_beat : assert (beat_ok);
      inv_kind : assert (kind_ok);
      inv_plan_aligned : assert (u_axi.plan_addr_q[2:0] == 3'd0 && m_axi_awaddr[2:0] == 3'd0);
      inv_dump_aligned : assert (!dump_word_loaded || ctl_job_desc[32*MGN_DW_DUMP_ADDR+:3] == 3'd0);
    end
  end

`endif

`ifdef CTL_REACH
  // Witness runs: each asserts that something can never happen and expects
  // the search to break it. We pin the inputs that play no part and push
  // one job in cycle 2, so the traces of about 130 cycles are found quickly.
  reg [1:0] reach_cycle_q;
  reg seen_error_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      reach_cycle_q <= 2'd0;
      seen_error_q  <= 1'b0;
    end else begin
      if (reach_cycle_q != 2'd3) reach_cycle_q <= reach_cycle_q + 2'd1;
      if (b_done && m_axi_bresp[1] && !answer_report) seen_error_q <= 1'b1;
    end
  end

  always @(*) begin
    assume (ctl_check_done == (reach_cycle_q == 2'd2));
    assume (snap_idle && cgen_idle && wipe_idle && fft_idle && det_idle && pk_idle && gpc_idle);
    assume (ctl_ring_room && ctl_held_free && gpc_done);
    assume (m_axi_awready && m_axi_wready && det_dump_valid);
    assume (!ctl_abort_req && wipe_job_err == 2'd0 && ctl_check_reason == MGN_REF_NONE);
  end

`ifdef CTL_REACH_FLIGHT
  always @(*) begin
    assume (!m_axi_bvalid);
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      never_four_in_flight : assert (flight != 4'd4);
    end
  end
`else
  // Every dump word is the last, each dump burst is answered at once with
  // SLVERR and each report burst with OKAY, and the job ends after the error.
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  always @(*) begin
    assume (det_dump_last && !det_done);
    assume (m_axi_bvalid == (bursts_written_q != bursts_answered_q));
    assume (m_axi_bresp == (answer_report ? RESP_OKAY : RESP_SLVERR));
    assume (pk_done == seen_error_q);
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      no_report_after_error : assert (!(rpt_end && seen_error_q));
    end
  end
`endif
`endif

`ifdef CTL_ABORT_WAIT
  // The abort wait at its real length. Idle flags and everything else stay
  // free, so units may never go idle; the wait must still end.
  localparam integer WAIT_CYCLES = 1 << `CTL_ABORT_WAIT_W;
  localparam [3:0] SQ_ABORT_W = 4'd4;

  reg [`CTL_ABORT_WAIT_W:0] abort_cycles_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) abort_cycles_q <= 0;
    else if (u_queue.sq_state_q != SQ_ABORT_W) abort_cycles_q <= 0;
    else abort_cycles_q <= abort_cycles_q + 1'b1;
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      abort_wait_bounded : assert (abort_cycles_q <= WAIT_CYCLES);
      inv_abort_timer :
      assert (u_queue.sq_state_q != SQ_ABORT_W ||
              abort_cycles_q == {1'b0, u_queue.abort_timer_q});
    end
  end
`endif

endmodule
