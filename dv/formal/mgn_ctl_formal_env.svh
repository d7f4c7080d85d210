// Queue, AXI writer and shared environment of the control harnesses

`ifndef CTL_ABORT_WAIT_W
`define CTL_ABORT_WAIT_W 16
`endif

  // The proofs need only the queue and the writer, so we wire these two as
  // mgn_ctl does and leave out the APB side, the register block and the push
  // check, whose outputs become free inputs. The drain harness defines
  // CTL_WRITER_ONLY and drives the writer's stream itself.
  wire          ctl_wr_ready;
  wire          ctl_wr_drained;
  wire          ctl_wr_dump_err;
  wire          ctl_wr_report_err;

`ifndef CTL_WRITER_ONLY
  wire          ctl_push_done;
  wire          ctl_push_accepted;
  wire [  31:0] ctl_next_seq;
  wire [   4:0] ctl_queue_count;
  wire [1023:0] ctl_job_desc;
  wire [  31:0] ctl_job_seq;
  wire          ctl_rpt_ok;
  wire          ctl_rpt_fail;
  wire          ctl_wr_start;
  wire [  31:0] ctl_wr_start_addr;
  wire          ctl_wr_start_report;
  wire          ctl_wr_end;
  wire          ctl_wr_valid;
  wire [  63:0] ctl_wr_data;
  wire          ctl_wr_last;

  mgn_ctl_queue #(
      .ABORT_WAIT_W(`CTL_ABORT_WAIT_W)
  ) u_queue (
      .*,
      .ctl_push_reason    (),
      .ctl_job_running    (),
      .ctl_seq_valid      (),
      .ctl_job_start      (),
      .ctl_job_abort      (),
      .ctl_dump_ready     (),
      .ctl_rpt_idx        (),
      .ctl_rpt_tap_valid  (),
      .ctl_rpt_tap_idx    (),
      .ctl_rpt_tap_word   (),
      .ctl_held_wr_en     (),
      .ctl_held_wr_idx    (),
      .ctl_held_wr_data   (),
      .ctl_evt_queue_empty()
  );
`endif

  wire [  31:0] m_axi_awaddr;
  wire [   7:0] m_axi_awlen;
  wire          m_axi_awvalid;
  wire          m_axi_wlast;
  wire          m_axi_wvalid;
  wire          m_axi_bready;

  mgn_ctl_axi u_axi (
      .*,
      .ctl_wr_slverr(),
      .ctl_wr_decerr(),
      .m_axi_awid   (),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awlock (),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awqos  (),
      .m_axi_wdata  (),
      .m_axi_wstrb  ()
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

`ifndef CTL_WRITER_ONLY
  localparam [3:0] SQ_IDLE = 4'd0;
  localparam [3:0] SQ_LOAD = 4'd1;
  localparam [3:0] SQ_CHECK = 4'd2;
  localparam [3:0] SQ_RUN = 4'd3;
  localparam [3:0] SQ_ABORT = 4'd4;
  localparam [3:0] SQ_DRAIN = 4'd5;
  localparam [3:0] SQ_ROOM = 4'd6;
  localparam [3:0] SQ_FEED = 4'd7;
  localparam [3:0] SQ_WAIT = 4'd8;
  localparam [4:0] WORD_LAST = 5'd31;

  wire rpt_end = ctl_rpt_ok || ctl_rpt_fail;
  wire [3:0] sq_state = u_queue.sq_state_q;

  // The register block holds the push write until push_done, so a new check
  // never lands while one is pending.
  reg push_pending_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) push_pending_q <= 1'b0;
    else if (ctl_check_done) push_pending_q <= 1'b1;
    else if (ctl_push_done) push_pending_q <= 1'b0;
  end

  always @(*) begin
    if (push_pending_q) assume (!ctl_check_done);
  end

  // Ring entries are 256-byte aligned by the register block, and the push
  // check refuses a dump address that is not 8-byte aligned. The queue RAM is
  // free here, so we put the second rule on the word as it is loaded.
  wire load_dump_addr = u_queue.load_rd_s2 && (u_queue.load_idx_s2 == MGN_DW_DUMP_ADDR);

  always @(*) begin
    assume (ctl_ring_entry_addr[7:0] == 8'd0);
    if (load_dump_addr) assume (u_queue.ram_rd_data[2:0] == 3'd0);
  end

  // load pipeline and writer state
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

  // indexes follow each other and end at the last word
  wire pipe_ok = (!(load_s1 && load_s2) || load_idx_s1 == load_idx_s2 + 5'd1) &&
      (!(load_issue && load_s1) || load_idx == load_idx_s1 + 5'd1) &&
      (!(load_issue && !load_s1) || (!load_s2 && load_idx == 5'd0)) &&
      (load_issue || !load_s1 || load_idx_s1 == WORD_LAST) &&
      (load_s1 || !load_s2 || load_idx_s2 == WORD_LAST);
`endif

`ifdef CTL_SLAVE_IN_TIME
`ifndef CTL_AW_STALL
`define CTL_AW_STALL 3
`endif
`ifndef CTL_W_STALL
`define CTL_W_STALL 3
`endif
`ifndef CTL_B_WAIT
`define CTL_B_WAIT 7
`endif

  localparam integer AW_STALL = `CTL_AW_STALL;
  localparam integer W_STALL = `CTL_W_STALL;
  localparam integer B_WAIT = `CTL_B_WAIT;

  // slave model
  reg [2:0] written_q;
  reg [3:0] aw_stall_q;
  reg [3:0] w_stall_q;
  reg [3:0] b_wait_q;

  wire [2:0] written_now = written_q + {2'd0, w_done && m_axi_wlast} - {2'd0, b_done};

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      written_q  <= 3'd0;
      aw_stall_q <= 4'd0;
      w_stall_q  <= 4'd0;
      b_wait_q   <= 4'd0;
    end else begin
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
    if (written_q == 3'd0) assume (!m_axi_bvalid);
    if (aw_stall_q == AW_STALL[3:0]) assume (m_axi_awready);
    if (w_stall_q == W_STALL[3:0]) assume (m_axi_wready);
    if (written_q != 3'd0 && b_wait_q == B_WAIT[3:0]) assume (m_axi_bvalid);
  end
`endif
