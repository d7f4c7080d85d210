// Job queue and AXI writer of the control unit, against a free environment
module mgn_ctl_formal (
    `include "mgn_ctl_formal_ports.svh"
);

  `include "mgn_defs.vh"
  `include "mgn_ctl_formal_env.svh"

  localparam integer FLIGHT_MAX = 4;

  wire push_in = ctl_push_done && ctl_push_accepted;

  // environment bookkeeping
  reg stream_report_q;
  reg [3:0] bursts_issued_q;
  reg [3:0] bursts_written_q;
  reg [3:0] bursts_answered_q;
  reg [7:0] burst_report_q;

  // a burst belongs to the stream opened by the last ctl_wr_start
  wire report_burst = stream_report_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      stream_report_q   <= 1'b0;
      bursts_issued_q   <= 4'd0;
      bursts_written_q  <= 4'd0;
      bursts_answered_q <= 4'd0;
      burst_report_q    <= 8'd0;
    end else begin
      if (ctl_wr_start) stream_report_q <= ctl_wr_start_report;
      if (aw_done) begin
        bursts_issued_q <= bursts_issued_q + 4'd1;
        burst_report_q[bursts_issued_q[2:0]] <= report_burst;
      end
      if (w_done && m_axi_wlast) bursts_written_q <= bursts_written_q + 4'd1;
      if (b_done) bursts_answered_q <= bursts_answered_q + 4'd1;
    end
  end

  // the slave answers only written bursts
  always @(*) begin
    if (bursts_answered_q == bursts_written_q) assume (!m_axi_bvalid);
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
  wire job_in_hand = (sq_state != SQ_IDLE && sq_state != SQ_LOAD) || rpt_end;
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
  wire dump_word_loaded = sq_state == SQ_CHECK ||
      (sq_state == SQ_LOAD && load_s2 && load_idx_s2 > MGN_DW_DUMP_ADDR);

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
      inv_report_wait : assert (!rpt_end || (sq_state == SQ_WAIT && ctl_wr_drained));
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

  reg [`CTL_ABORT_WAIT_W:0] abort_cycles_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) abort_cycles_q <= 0;
    else if (sq_state != SQ_ABORT) abort_cycles_q <= 0;
    else abort_cycles_q <= abort_cycles_q + 1'b1;
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      abort_wait_bounded : assert (abort_cycles_q <= WAIT_CYCLES);
      inv_abort_timer :
      assert (sq_state != SQ_ABORT || abort_cycles_q == {1'b0, u_queue.abort_timer_q});
    end
  end
`endif

endmodule
