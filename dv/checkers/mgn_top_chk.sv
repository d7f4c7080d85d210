// Top-level invariants at the APB and AXI ports of mgn_top

module mgn_top_chk (
    input logic        clk_core,
    input logic        rst_core_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic [ 3:0] m_axi_awid,
    input logic [31:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic [ 2:0] m_axi_awsize,
    input logic [ 1:0] m_axi_awburst,
    input logic        m_axi_awlock,
    input logic [ 3:0] m_axi_awcache,
    input logic [ 2:0] m_axi_awprot,
    input logic [ 3:0] m_axi_awqos,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [63:0] m_axi_wdata,
    input logic [ 7:0] m_axi_wstrb,
    input logic        m_axi_wlast,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    // bresp[1] alone tells SLVERR and DECERR from OKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ 1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        m_axi_bvalid,
    input logic        m_axi_bready
);

  localparam logic [2:0] MaxBursts = 3'd4;
  localparam logic [4:0] MaxBeats = 5'd16;
  localparam int BeatBytes = 8;
  localparam logic [12:0] PageBytes = 13'd4096;
  localparam logic [7:0] ApbLimit = 8'd48;
  localparam int LenSlots = 8;
  localparam int ReportBytes = 256;

  // control window registers that place the report ring
  localparam logic [15:0] RingBaseAddr = 16'h002C;
  localparam logic [15:0] RingSizeAddr = 16'h0030;
  localparam logic [15:0] RingReadAddr = 16'h0038;

  // burst kinds
  localparam logic [1:0] KindDump = 2'd0;
  localparam logic [1:0] KindReportFirst = 2'd1;
  localparam logic [1:0] KindReportSecond = 2'd2;
  // Allow one flop after the two-flop reset synchronizer before bready must be high.
  localparam int ReleaseCycles = 3;

  logic        aw_fire;
  logic        w_fire;
  logic        b_fire;
  logic [ 2:0] in_flight;
  logic [31:0] aw_count;
  logic [31:0] w_bursts;
  logic [ 4:0] w_beats;
  logic [ 7:0] aw_lens         [LenSlots];
  logic [ 7:0] apb_wait;
  logic [ 1:0] since_reset;
  logic [12:0] burst_end;
  logic [ 1:0] reset_edges;

  logic        apb_write_done;
  logic [31:0] ring_base;
  logic [ 3:0] ring_log2;
  logic [15:0] ring_read;
  logic [15:0] ring_written;
  logic [31:0] ring_bytes;
  logic        aw_in_ring;
  logic [31:0] entry_address;
  logic [ 1:0] aw_kind;
  logic [ 1:0] burst_kind      [LenSlots];
  logic [ 1:0] w_kind;
  logic [31:0] b_count;
  logic [ 1:0] b_kind;
  logic        report_failed;
  logic [31:0] reports_seen;
  logic        report_open;
  logic [ 2:0] dumps_in_flight;
  logic        dump_open;
  logic [31:0] dump_next;

  assign aw_fire   = m_axi_awvalid && m_axi_awready;
  assign w_fire    = m_axi_wvalid && m_axi_wready;
  assign b_fire    = m_axi_bvalid && m_axi_bready;
  assign burst_end = {1'b0, m_axi_awaddr[11:0]} + 13'((32'(m_axi_awlen) + 1) * BeatBytes);

  // burst bookkeeping
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      in_flight <= '0;
      aw_count  <= '0;
      w_bursts  <= '0;
      w_beats   <= '0;
    end else begin
      in_flight <= in_flight + 3'(aw_fire) - 3'(b_fire);
      if (aw_fire) begin
        aw_lens[aw_count%LenSlots] <= m_axi_awlen;
        aw_count <= aw_count + 1;
      end
      if (w_fire) begin
        if (m_axi_wlast) begin
          w_bursts <= w_bursts + 1;
          w_beats  <= '0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
    end
  end

  // report ring placement, snooped from completed APB writes
  assign apb_write_done = psel && penable && pready && pwrite && !pslverr;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      ring_base <= '0;
      ring_log2 <= '0;
      ring_read <= '0;
    end else if (apb_write_done) begin
      if (paddr == RingBaseAddr) ring_base <= {pwdata[31:8], 8'd0};
      if (paddr == RingSizeAddr) ring_log2 <= pwdata[3:0];
      if (paddr == RingReadAddr) ring_read <= pwdata[15:0];
    end
  end

  assign ring_bytes = 32'(ReportBytes) << ring_log2;
  assign aw_in_ring = m_axi_awaddr >= ring_base && m_axi_awaddr - ring_base < ring_bytes;
  assign entry_address = ring_base + ((32'(ring_written) & ((32'd1 << ring_log2) - 1)) * ReportBytes);
  assign aw_kind = !aw_in_ring ? KindDump : report_open ? KindReportSecond : KindReportFirst;
  assign w_kind = burst_kind[w_bursts%LenSlots];
  assign b_kind = burst_kind[b_count%LenSlots];

  // Reports are told from dumps by address. A report is two bursts, its SEQ
  // is in bits [31:0] of its first beat, and RING_WR advances when both
  // responses are OK.
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      report_open     <= 1'b0;
      b_count         <= '0;
      report_failed   <= 1'b0;
      ring_written    <= '0;
      reports_seen    <= '0;
      dumps_in_flight <= '0;
      dump_open       <= 1'b0;
      dump_next       <= '0;
    end else begin
      if (aw_fire) begin
        burst_kind[aw_count%LenSlots] <= aw_kind;
        if (aw_kind == KindReportFirst) report_open <= 1'b1;
        if (aw_kind == KindReportSecond) report_open <= 1'b0;
        if (aw_kind == KindDump) begin
          dump_open <= 1'b1;
          dump_next <= m_axi_awaddr + ((32'(m_axi_awlen) + 1) * BeatBytes);
        end else begin
          dump_open <= 1'b0;
        end
      end
      dumps_in_flight <= dumps_in_flight + 3'(aw_fire && aw_kind == KindDump) -
          3'(b_fire && b_kind == KindDump);
      if (w_fire && w_beats == 0 && w_bursts < aw_count && w_kind == KindReportFirst) begin
        reports_seen <= reports_seen + 1;
      end
      if (b_fire) begin
        b_count <= b_count + 1;
        if (b_kind == KindReportFirst) report_failed <= m_axi_bresp[1];
        if (b_kind == KindReportSecond) begin
          if (!report_failed && !m_axi_bresp[1]) ring_written <= ring_written + 1;
        end
      end
    end
  end

  // the master leaves reset two cycles after rst_core_n rises
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) since_reset <= '0;
    else if (since_reset != 2'(ReleaseCycles)) since_reset <= since_reset + 1;
  end

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) apb_wait <= '0;
    else if (psel && penable && !pready) apb_wait <= apb_wait + 1;
    else apb_wait <= '0;
  end

  // Count clock edges seen in reset. Flops of the block only settle after the
  // first edge in reset when they start from a random state, so we check from the second.
  initial reset_edges = '0;
  always @(posedge clk_core) begin
    if (rst_core_n) reset_edges <= '0;
    else if (reset_edges != 2'd3) reset_edges <= reset_edges + 1;
  end

  // ports held quiet in reset
  always @(posedge clk_core) begin
    if (!rst_core_n && reset_edges >= 2'd2) begin
      assert (!m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
      else $error("AXI valid or bready high during core reset");
      assert (!pready && !pslverr && prdata == '0)
      else $error("APB outputs not quiet during core reset");
    end
  end

  // address channel
  aw_stable :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen}
  ))
  else $error("AW dropped or changed before awready");

  aw_fixed_fields :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      m_axi_awvalid |-> m_axi_awid == 4'd0 && m_axi_awsize == 3'd3 && m_axi_awburst == 2'd1 &&
      !m_axi_awlock && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0 && m_axi_awqos == 4'd0)
  else $error("AW fixed field wrong");

  aw_length :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      m_axi_awvalid |-> m_axi_awlen[7:4] == 4'd0 && m_axi_awaddr[2:0] == 3'd0)
  else $error("AW length over 16 beats or address not 8-byte aligned");

  aw_no_page_cross :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      m_axi_awvalid |-> burst_end <= PageBytes)
  else $error("burst at %h of %0d beats crosses 4 KiB", m_axi_awaddr, m_axi_awlen + 1);

  aw_max_in_flight :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      aw_fire |-> 3'(in_flight - 3'(b_fire)) < MaxBursts)
  else $error("more than four bursts in flight");

  // data channel
  w_stable :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wlast}
  ))
  else $error("W dropped or changed before wready");

  w_full_strobes :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      m_axi_wvalid |-> m_axi_wstrb == 8'hff)
  else $error("partial write strobes");

  w_lead_one_burst :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) w_fire |-> w_bursts <= aw_count)
  else $error("write data more than one burst ahead of its address");

  // wlast on beat awlen of each burst, once the burst's address is known
  w_last_position :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      w_fire && w_bursts < aw_count |->
      m_axi_wlast == (5'(aw_lens[w_bursts%LenSlots]) == w_beats))
  else $error("wlast not on the burst's last beat");

  w_beats_bound :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) w_fire |-> w_beats < MaxBeats)
  else $error("burst longer than 16 beats");

  aw_matches_early_data :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      aw_fire && w_bursts == aw_count && w_beats != 0 |-> 5'(m_axi_awlen) >= w_beats)
  else $error("burst address shorter than the data already sent");

  // reports and dumps: none lost, duplicated or reordered
  report_entry_address :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      aw_fire && aw_kind == KindReportFirst |-> m_axi_awaddr == entry_address)
  else $error("report written to %h, next ring entry is %h", m_axi_awaddr, entry_address);

  report_two_bursts :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      aw_fire && aw_kind != KindDump |-> m_axi_awlen == 8'(MaxBeats - 1) &&
      m_axi_awaddr[6:0] == 7'd0 && (aw_kind == KindReportFirst) == (m_axi_awaddr[7] == 1'b0))
  else $error("report burst at %h is not one of the two 16-beat halves", m_axi_awaddr);

  report_ring_room :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      aw_fire && aw_kind == KindReportFirst |-> 32'(16'(ring_written - ring_read)) < (32'd1 << ring_log2))
  else $error("report written into a full ring");

  report_after_dump :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      aw_fire && aw_kind == KindReportFirst |-> dumps_in_flight == 3'(b_fire && b_kind == KindDump))
  else $error("report issued before the dump's last response");

  report_in_sequence :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      w_fire && w_beats == 0 && w_bursts < aw_count && w_kind == KindReportFirst |->
      m_axi_wdata[31:0] == reports_seen)
  else $error("report SEQ %0d out of order", m_axi_wdata[31:0]);

  dump_contiguous :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      aw_fire && aw_kind == KindDump && dump_open |-> m_axi_awaddr == dump_next)
  else $error("dump burst at %h does not follow the previous one at %h", m_axi_awaddr, dump_next);

  // response channel
  b_ready_out_of_reset :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      since_reset == 2'(ReleaseCycles) |-> m_axi_bready)
  else $error("bready low out of reset");

  // APB
  apb_completes :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) apb_wait < ApbLimit)
  else $error("APB access not complete within 48 cycles");

  // cover points
  cover_four_in_flight :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) in_flight == 3'(MaxBursts));
  cover_aw_stall :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) m_axi_awvalid && !m_axi_awready);
  cover_w_stall :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) m_axi_wvalid && !m_axi_wready);
  cover_report_written :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) aw_fire && aw_kind == KindReportFirst);
  cover_dump_then_report :
  cover property (@(posedge clk_core) disable iff (!rst_core_n)
      aw_fire && aw_kind == KindReportFirst && dump_open);
  cover_error_response :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) b_fire && m_axi_bresp[1]);

endmodule

bind mgn_top mgn_top_chk top_chk (
    .clk_core     (clk_core),
    .rst_core_n   (rst_core_n),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock (m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awqos  (m_axi_awqos),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);
