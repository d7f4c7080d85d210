// Top-level testbench: clocks, reset and bus drive points, sample player

module mgn_tb;

`ifndef MGN_TB_COCOTB_CLOCKS
  // 61.38 MHz core and 20.46 MHz sample clock
  localparam realtime CoreHalf = 8.146;
  localparam realtime FeHalf = 24.438;
  localparam realtime FeSkew = 3.217;
`endif

  logic        clk_core;
  logic        clk_fe;
  // The top checker also samples rst_core_n as data, to count clock edges in reset.
  /* verilator lint_off SYNCASYNCNET */
  logic        rst_core_n;
  /* verilator lint_on SYNCASYNCNET */
  logic        rst_fe_n;

  logic [ 3:0] fe_a_i;
  logic [ 3:0] fe_a_q;
  logic [ 1:0] fe_a_mode;
  logic        fe_a_valid;
  logic [ 3:0] fe_b_i;
  logic [ 3:0] fe_b_q;
  logic [ 1:0] fe_b_mode;
  logic        fe_b_valid;

  // The bench drives and reads these from cocotb.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  logic [ 3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic        m_axi_awlock;
  logic [ 3:0] m_axi_awcache;
  logic [ 2:0] m_axi_awprot;
  logic [ 3:0] m_axi_awqos;
  logic        m_axi_awvalid;
  logic        m_axi_awready;
  logic [63:0] m_axi_wdata;
  logic [ 7:0] m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_wvalid;
  logic        m_axi_wready;
  logic [ 3:0] m_axi_bid;
  logic [ 1:0] m_axi_bresp;
  logic        m_axi_bvalid;
  logic        m_axi_bready;
  logic        irq;
  /* verilator lint_on UNUSEDSIGNAL */

  // core cycle counter for latency measurements
  logic [63:0] core_cycles;

  // Both resets fall shortly after time zero so that every flop with an
  // asynchronous reset sees the edge, as it would see the level at power-up.
  initial begin
    clk_core      = 1'b0;
    clk_fe        = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    m_axi_awready = 1'b0;
    m_axi_wready  = 1'b0;
    m_axi_bid     = '0;
    m_axi_bresp   = '0;
    m_axi_bvalid  = 1'b0;
    core_cycles   = '0;
    rst_core_n    = 1'b1;
    rst_fe_n      = 1'b1;
    #1;
    rst_core_n = 1'b0;
    rst_fe_n   = 1'b0;
  end

  // Under Verilator cocotb drives both clocks, because signals read at a
  // clock edge made by a delay loop there already show the edge's updates.
`ifndef MGN_TB_COCOTB_CLOCKS
  always #(CoreHalf) clk_core = ~clk_core;

  initial begin
    #(FeSkew);
    forever #(FeHalf) clk_fe = ~clk_fe;
  end
`endif

  always @(posedge clk_core) core_cycles <= core_cycles + 1;

  mgn_tb_player player (
      .clk_fe    (clk_fe),
      .fe_a_i    (fe_a_i),
      .fe_a_q    (fe_a_q),
      .fe_a_mode (fe_a_mode),
      .fe_a_valid(fe_a_valid),
      .fe_b_i    (fe_b_i),
      .fe_b_q    (fe_b_q),
      .fe_b_mode (fe_b_mode),
      .fe_b_valid(fe_b_valid)
  );

  mgn_top dut (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .clk_fe       (clk_fe),
      .rst_fe_n     (rst_fe_n),
      .fe_a_i       (fe_a_i),
      .fe_a_q       (fe_a_q),
      .fe_a_mode    (fe_a_mode),
      .fe_a_valid   (fe_a_valid),
      .fe_b_i       (fe_b_i),
      .fe_b_q       (fe_b_q),
      .fe_b_mode    (fe_b_mode),
      .fe_b_valid   (fe_b_valid),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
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
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .irq          (irq)
  );

endmodule
