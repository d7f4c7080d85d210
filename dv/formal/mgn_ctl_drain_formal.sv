// Drain time of the AXI writer once its stream has ended
`define CTL_WRITER_ONLY
`define CTL_SLAVE_IN_TIME

module mgn_ctl_drain_formal (
    input wire        clk_core,
    input wire        core_rst_n,
    input wire        ctl_wr_start,
    input wire [31:0] ctl_wr_start_addr,
    input wire        ctl_wr_start_report,
    input wire        ctl_wr_end,
    input wire        ctl_wr_valid,
    input wire [63:0] ctl_wr_data,
    input wire        ctl_wr_last,
    input wire        m_axi_awready,
    input wire        m_axi_wready,
    input wire [ 1:0] m_axi_bresp,
    input wire        m_axi_bvalid
);

  `include "mgn_ctl_formal_env.svh"

  localparam integer COUNT_W = 9;
  localparam integer FIFO_WORDS = 32;
  localparam integer FLIGHT_MAX = 4;
  localparam integer BURSTS_MAX = 3;

  // Weights of the remaining work: a word in the FIFO costs at most one beat
  // with its stalls, a burst yet to be planned its issue, address and
  // response, and a burst in flight its address and its response.
  localparam integer WORD_COST = W_STALL + 1;
  localparam integer AW_COST = AW_STALL + 1;
  localparam integer B_COST = B_WAIT + 1;
  localparam integer PLAN_COST = 1 + AW_COST + B_COST;
  localparam integer DRAIN_BOUND = WORD_COST * FIFO_WORDS + PLAN_COST * BURSTS_MAX + AW_COST +
      B_COST * FLIGHT_MAX;

  wire word_in = ctl_wr_valid && ctl_wr_ready;

  // streams start on a 64-bit word
  always @(*) begin
    assume (ctl_wr_start_addr[2:0] == 3'd0);
  end

  // The stream ends with its last word or with ctl_wr_end. Nothing enters the
  // writer after that until it has drained and a new stream starts, as in
  // the queue's drain and wait states.
  reg closed_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) closed_q <= 1'b0;
    else if (ctl_wr_start) closed_q <= 1'b0;
    else if (ctl_wr_end || (word_in && ctl_wr_last)) closed_q <= 1'b1;
  end

  always @(*) begin
    if (closed_q && !ctl_wr_drained) assume (!ctl_wr_valid && !ctl_wr_start);
  end

  reg [COUNT_W-1:0] drain_cycles_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) drain_cycles_q <= {COUNT_W{1'b0}};
    else if (closed_q && !ctl_wr_drained) drain_cycles_q <= drain_cycles_q + 1'b1;
    else drain_cycles_q <= {COUNT_W{1'b0}};
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      drain_bounded : assert (drain_cycles_q <= DRAIN_BOUND[COUNT_W-1:0]);
    end
  end

  // Remaining work. Bursts still to plan are counted by cutting the pending
  // words the way the planner will, at 16 beats and at 4 KiB boundaries.
  localparam [4:0] PAGE_LAST_LINE = 5'h1F;

  wire [5:0] pend = u_axi.plan_pend_q;
  wire [5:0] words = u_axi.fifo_count;
  wire [2:0] flight = u_axi.flight_q;
  wire [2:0] len_count = u_axi.u_len_fifo.fifo_count_q;
  wire [1:0] len_rd_ptr = u_axi.u_len_fifo.fifo_rd_ptr_q;
  wire [2:0] tag_count = u_axi.u_tag_fifo.fifo_count_q;
  reg [5:0] plan_left;
  reg [8:0] plan_line;
  reg [4:0] plan_room;
  reg [2:0] bursts_left;
  reg [6:0] owned;
  reg [1:0] len_slot;
  integer step;
  integer entry;

  always @(*) begin
    plan_left   = pend;
    plan_line   = u_axi.plan_addr_q[11:3];
    bursts_left = 3'd0;
    plan_room   = 5'd16;
    for (step = 0; step < 4; step = step + 1) begin
      if (plan_left != 6'd0) begin
        plan_room   = (plan_line[8:4] == PAGE_LAST_LINE) ? 5'd16 - {1'b0, plan_line[3:0]} : 5'd16;
        bursts_left = bursts_left + 3'd1;
        if ({1'b0, plan_left} > {2'b00, plan_room}) begin
          plan_left = plan_left - {1'b0, plan_room};
          plan_line = plan_line + {4'd0, plan_room};
        end else begin
          plan_left = 6'd0;
        end
      end
    end
    owned = m_axi_awvalid ? {3'd0, m_axi_awlen[3:0]} + 7'd1 : 7'd0;
    for (entry = 0; entry < 4; entry = entry + 1) begin
      len_slot = len_rd_ptr + entry[1:0];
      if (entry < len_count) begin
        owned = owned + {3'd0, u_axi.u_len_fifo.fifo_mem[len_slot]} + 7'd1;
      end
    end
    if (len_count != 3'd0) owned = owned - {3'd0, u_axi.w_beat_q};
  end

  wire [COUNT_W+1:0] work_plus = WORD_COST * words + PLAN_COST * bursts_left +
      AW_COST * m_axi_awvalid + B_COST * flight;
  wire [COUNT_W+1:0] work_minus = aw_stall_q + w_stall_q + b_wait_q;

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      inv_closed_end : assert (!closed_q || u_axi.plan_end_q);
      inv_len_fifo :
      assert (u_axi.u_len_fifo.fifo_wr_ptr_q == len_rd_ptr + len_count[1:0] && len_count <= 3'd4);
      inv_tag_fifo :
      assert ({1'b0, tag_count} == {1'b0, len_count} + {1'b0, written_q} && tag_count <= 3'd4);
      inv_flight :
      assert ({1'b0, flight} == {1'b0, tag_count} + {3'd0, m_axi_awvalid} && flight <= 3'd4);
      inv_words : assert (words <= 6'd32);
      inv_beat :
      assert (len_count == 3'd0 ? u_axi.w_beat_q == 4'd0 :
                         u_axi.w_beat_q <= u_axi.u_len_fifo.fifo_mem[len_rd_ptr]);
      inv_owned : assert ({1'b0, words} == {1'b0, pend} + owned && pend <= words);
      inv_len : assert (!m_axi_awvalid || m_axi_awlen <= 8'd15);
      inv_aw_stall : assert (aw_stall_q <= AW_STALL && (aw_stall_q == 4'd0 || m_axi_awvalid));
      inv_w_stall : assert (w_stall_q <= W_STALL && (w_stall_q == 4'd0 || m_axi_wvalid));
      inv_b_wait : assert (b_wait_q <= B_WAIT && (b_wait_q == 4'd0 || written_q != 3'd0));
      inv_bready : assert (m_axi_bready || (written_q == 3'd0 && flight == 3'd0));
      inv_bursts : assert (bursts_left <= BURSTS_MAX);
      inv_work :
      assert (!closed_q || ctl_wr_drained ||
              {3'b000, drain_cycles_q} + work_plus <= DRAIN_BOUND + work_minus);
    end
  end

endmodule
