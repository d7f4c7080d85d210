// AXI4 write master for grid dumps and reports. Words of one stream enter a
// FIFO, and a planner cuts the words that no burst owns yet into INCR bursts
// of up to 16 beats that stop at every 4 KiB boundary. W beats of a burst go
// out only after its address was accepted, and each burst leaves a kind tag
// that the in-order write response pops.
module mgn_ctl_axi (
    input  wire        clk_core,
    input  wire        core_rst_n,
    input  wire        ctl_wr_start,
    input  wire [31:0] ctl_wr_start_addr,
    input  wire        ctl_wr_start_report,
    input  wire        ctl_wr_end,
    input  wire        ctl_wr_valid,
    output wire        ctl_wr_ready,
    input  wire [63:0] ctl_wr_data,
    input  wire        ctl_wr_last,
    output wire        ctl_wr_drained,
    output wire        ctl_wr_dump_err,
    output wire        ctl_wr_report_err,
    output wire        ctl_wr_slverr,
    output wire        ctl_wr_decerr,
    output wire [ 3:0] m_axi_awid,
    output reg  [31:0] m_axi_awaddr,
    output reg  [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire        m_axi_awlock,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    output wire [ 3:0] m_axi_awqos,
    output reg         m_axi_awvalid,
    input  wire        m_axi_awready,
    output wire [63:0] m_axi_wdata,
    output wire [ 7:0] m_axi_wstrb,
    output wire        m_axi_wlast,
    output wire        m_axi_wvalid,
    input  wire        m_axi_wready,
    input  wire [ 1:0] m_axi_bresp,
    input  wire        m_axi_bvalid,
    output wire        m_axi_bready
);

  `include "mgn_defs.vh"

  localparam integer FIFO_ADDR_W = 5;
  localparam integer PEND_W = FIFO_ADDR_W + 1;
  localparam integer BEAT_W = 5;
  localparam integer FLIGHT_W = 3;
  localparam [FLIGHT_W-1:0] FLIGHT_MAX = MGN_AXI_MAX_BURSTS[FLIGHT_W-1:0];
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;
  localparam [4:0] PAGE_LAST_LINE = 5'h1F;

  reg  [         31:0] plan_addr_q;
  reg  [   PEND_W-1:0] plan_pend_q;
  reg                  plan_end_q;
  reg                  plan_report_q;
  reg  [ FLIGHT_W-1:0] flight_q;
  reg                  aw_report_q;
  reg  [   BEAT_W-2:0] w_beat_q;
  reg                  bready_q;

  wire                 fifo_in_ready;
  wire                 fifo_out_valid;
  wire                 fifo_out_ready;
  wire [         63:0] fifo_out_data;
  wire [FIFO_ADDR_W:0] fifo_count;
  wire                 word_in;
  wire [   BEAT_W-1:0] page_room;
  wire [   BEAT_W-1:0] burst_beats;
  wire                 burst_full;
  wire                 burst_issue;
  wire                 aw_done;
  wire                 wq_in_ready;
  wire                 wq_valid;
  wire [   BEAT_W-2:0] wq_len;
  wire                 w_done;
  wire                 w_end;
  wire                 tag_in_ready;
  wire                 tag_valid;
  wire                 tag_report;
  wire                 b_done;
  wire                 b_error;

  // fixed fields
  assign m_axi_awid = {MGN_AXI_ID_W{1'b0}};
  assign m_axi_awsize = 3'd3;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awqos = 4'd0;
  assign m_axi_wstrb = 8'hFF;
  assign m_axi_bready = bready_q;

  // word FIFO
  assign ctl_wr_ready = fifo_in_ready;
  assign word_in = ctl_wr_valid & fifo_in_ready;

  mgn_fifo_sync #(
      .WIDTH (MGN_AXI_DATA_W),
      .ADDR_W(FIFO_ADDR_W)
  ) u_word_fifo (
      .clk      (clk_core),
      .rst_n    (core_rst_n),
      .in_valid (ctl_wr_valid),
      .in_ready (fifo_in_ready),
      .in_data  (ctl_wr_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  // burst planning
  assign page_room = (plan_addr_q[11:7] == PAGE_LAST_LINE) ?
      (5'd16 - {1'b0, plan_addr_q[6:3]}) : 5'd16;
  assign burst_full = ({1'b0, plan_pend_q} >= {2'b00, page_room});
  assign burst_beats = burst_full ? page_room : plan_pend_q[BEAT_W-1:0];
  assign burst_issue = (burst_full | (plan_end_q & (plan_pend_q != {PEND_W{1'b0}}))) &
      ~m_axi_awvalid & (flight_q < FLIGHT_MAX) & wq_in_ready & tag_in_ready;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      plan_addr_q   <= 32'd0;
      plan_pend_q   <= {PEND_W{1'b0}};
      plan_end_q    <= 1'b0;
      plan_report_q <= 1'b0;
    end else begin
      if (ctl_wr_start) begin
        plan_addr_q   <= ctl_wr_start_addr;
        plan_report_q <= ctl_wr_start_report;
        plan_end_q    <= 1'b0;
      end else begin
        if (burst_issue) begin
          plan_addr_q <= plan_addr_q + {24'd0, burst_beats, 3'd0};
        end
        if (ctl_wr_end || (word_in && ctl_wr_last)) begin
          plan_end_q <= 1'b1;
        end
      end
      plan_pend_q <= plan_pend_q + {{(PEND_W - 1) {1'b0}}, word_in} -
          (burst_issue ? {1'b0, burst_beats} : {PEND_W{1'b0}});
    end
  end

  // address channel
  assign aw_done = m_axi_awvalid & m_axi_awready;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_awaddr  <= 32'd0;
      m_axi_awlen   <= 8'd0;
      aw_report_q   <= 1'b0;
      bready_q      <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      if (burst_issue) begin
        m_axi_awvalid <= 1'b1;
        m_axi_awaddr  <= plan_addr_q;
        m_axi_awlen   <= {4'd0, burst_beats[BEAT_W-2:0] - 1'b1};
        aw_report_q   <= plan_report_q;
      end else if (aw_done) begin
        m_axi_awvalid <= 1'b0;
      end
    end
  end

  // beat counts and response tags of accepted bursts
  mgn_fifo_sync #(
      .WIDTH (BEAT_W - 1),
      .ADDR_W(2)
  ) u_len_fifo (
      .clk      (clk_core),
      .rst_n    (core_rst_n),
      .in_valid (aw_done),
      .in_ready (wq_in_ready),
      .in_data  (m_axi_awlen[BEAT_W-2:0]),
      .out_valid(wq_valid),
      .out_ready(w_end),
      .out_data (wq_len),
      .count    ()
  );

  mgn_fifo_sync #(
      .WIDTH (1),
      .ADDR_W(2)
  ) u_tag_fifo (
      .clk      (clk_core),
      .rst_n    (core_rst_n),
      .in_valid (aw_done),
      .in_ready (tag_in_ready),
      .in_data  (aw_report_q),
      .out_valid(tag_valid),
      .out_ready(b_done),
      .out_data (tag_report),
      .count    ()
  );

  // data channel
  assign m_axi_wvalid = wq_valid & fifo_out_valid;
  assign m_axi_wdata = fifo_out_data;
  assign m_axi_wlast = (w_beat_q == wq_len);
  assign fifo_out_ready = wq_valid & m_axi_wready;
  assign w_done = m_axi_wvalid & m_axi_wready;
  assign w_end = w_done & m_axi_wlast;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      w_beat_q <= {(BEAT_W - 1) {1'b0}};
    end else if (w_end) begin
      w_beat_q <= {(BEAT_W - 1) {1'b0}};
    end else if (w_done) begin
      w_beat_q <= w_beat_q + 1'b1;
    end
  end

  // responses
  assign b_done = m_axi_bvalid & bready_q;
  assign b_error = b_done & m_axi_bresp[1];
  assign ctl_wr_dump_err = b_error & tag_valid & ~tag_report;
  assign ctl_wr_report_err = b_error & tag_valid & tag_report;
  assign ctl_wr_slverr = b_done & (m_axi_bresp == RESP_SLVERR);
  assign ctl_wr_decerr = b_done & (m_axi_bresp == RESP_DECERR);

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      flight_q <= {FLIGHT_W{1'b0}};
    end else begin
      flight_q <= flight_q + {{(FLIGHT_W - 1) {1'b0}}, burst_issue} -
          {{(FLIGHT_W - 1) {1'b0}}, b_done};
    end
  end

  assign ctl_wr_drained = (plan_pend_q == {PEND_W{1'b0}}) &
      (fifo_count == {(FIFO_ADDR_W + 1) {1'b0}}) & (flight_q == {FLIGHT_W{1'b0}});

endmodule
