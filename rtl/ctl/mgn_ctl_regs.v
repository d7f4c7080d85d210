// Control window registers, interrupt status and the report holding store.
// Simple registers answer the local request in its own cycle. A PUSH write
// waits for the queue's verdict and a held word read waits for the RAM, so
// those two hold the ack back.
module mgn_ctl_regs (
    input  wire          clk_core,
    input  wire          core_rst_n,
    input  wire          ctl_loc_req,
    input  wire          ctl_loc_write,
    input  wire [  11:0] ctl_loc_addr,
    input  wire [  31:0] ctl_loc_wdata,
    output reg           ctl_loc_ack,
    output reg  [  31:0] ctl_loc_rdata,
    output reg           ctl_loc_err,
    output wire [1023:0] ctl_stage_desc,
    output wire          ctl_push_start,
    input  wire          ctl_push_done,
    input  wire          ctl_push_accepted,
    input  wire [   7:0] ctl_push_reason,
    input  wire [  31:0] ctl_next_seq,
    output wire          ctl_abort_req,
    output wire          ctl_abort_flush,
    output wire [  31:0] ctl_abort_seq,
    input  wire [   4:0] ctl_queue_count,
    input  wire          ctl_job_running,
    input  wire          ctl_seq_valid,
    input  wire [  31:0] ctl_running_seq,
    output wire          ctl_ring_room,
    output wire [  31:0] ctl_ring_entry_addr,
    output wire          ctl_held_free,
    input  wire          ctl_rpt_ok,
    input  wire          ctl_rpt_fail,
    input  wire [  31:0] ctl_rpt_seq,
    input  wire          ctl_held_wr_en,
    input  wire [   4:0] ctl_held_wr_idx,
    input  wire [  63:0] ctl_held_wr_data,
    input  wire          ctl_evt_queue_empty,
    input  wire          ctl_axi_err_report,
    input  wire          ctl_axi_err_dump,
    input  wire          ctl_axi_err_slverr,
    input  wire          ctl_axi_err_decerr,
    input  wire          fe_evt_gap_a,
    input  wire          fe_evt_gap_b,
    input  wire          fe_evt_ovf,
    input  wire          fe_evt_hist,
    input  wire          snap_evt,
    input  wire          icm_irq,
    input  wire          trk_irq,
    input  wire          lpa_irq,
    output reg           irq
);

  `include "mgn_defs.vh"

  localparam [MGN_IRQ_BITS-1:0] IRQ_LEVEL_MASK = (13'd1 << MGN_IRQ_ICM) | (13'd1 << MGN_IRQ_TRK) |
      (13'd1 << MGN_IRQ_LPA);

  localparam [31:0] CTL_ID = 32'h4D47_4E31;
  localparam [31:0] CTL_VERSION = 32'h0001_0000;

  // register offsets
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_VERSION = 12'h004;
  localparam [11:0] REG_IRQ_STATUS = 12'h008;
  localparam [11:0] REG_IRQ_ENABLE = 12'h00C;
  localparam [11:0] REG_QUEUE_STATUS = 12'h010;
  localparam [11:0] REG_PUSH = 12'h014;
  localparam [11:0] REG_PUSH_RESULT = 12'h018;
  localparam [11:0] REG_LAST_SEQ = 12'h01C;
  localparam [11:0] REG_ABORT = 12'h020;
  localparam [11:0] REG_ABORT_FLUSH = 12'h024;
  localparam [11:0] REG_RUNNING_SEQ = 12'h028;
  localparam [11:0] REG_RING_BASE = 12'h02C;
  localparam [11:0] REG_RING_SIZE = 12'h030;
  localparam [11:0] REG_RING_WR = 12'h034;
  localparam [11:0] REG_RING_RD = 12'h038;
  localparam [11:0] REG_HELD_STATUS = 12'h03C;
  localparam [11:0] REG_HELD_SEQ = 12'h040;
  localparam [11:0] REG_HELD_ACK = 12'h044;
  localparam [11:0] REG_AXI_ERR = 12'h048;
  localparam [4:0] REG_DESC_PAGE = 5'b00010;
  localparam [3:0] REG_HELD_PAGE = 4'b0010;

  localparam integer RING_IDX_W = 16;
  localparam integer AXI_ERR_BITS = 4;

  reg  [            31:0] stage_q        [0:MGN_DESC_WORDS-1];
  reg  [MGN_IRQ_BITS-1:0] irq_status_q;
  reg  [MGN_IRQ_BITS-1:0] irq_enable_q;
  reg  [             8:0] push_result_q;
  reg  [            31:8] ring_base_q;
  reg  [             3:0] ring_log2_q;
  reg  [  RING_IDX_W-1:0] ring_wr_q;
  reg  [  RING_IDX_W-1:0] ring_rd_q;
  reg                     held_valid_q;
  reg  [            31:0] held_seq_q;
  reg  [AXI_ERR_BITS-1:0] axi_err_q;
  reg                     push_wait_q;
  reg  [             1:0] held_rd_wait_q;
  reg                     held_rd_half_q;

  wire                    loc_rd;
  wire                    loc_wr;
  wire                    hit_desc;
  wire                    hit_held;
  wire                    wr_irq_status;
  wire                    wr_irq_enable;
  wire                    wr_ring_base;
  wire                    wr_ring_size;
  wire                    wr_ring_rd;
  wire                    wr_held_ack;
  wire                    wr_axi_err;
  wire                    held_rd_start;
  wire [MGN_IRQ_BITS-1:0] irq_event;
  wire [MGN_IRQ_BITS-1:0] irq_level;
  wire [AXI_ERR_BITS-1:0] axi_err_event;
  wire [MGN_IRQ_BITS-1:0] irq_status_d;
  wire [MGN_IRQ_BITS-1:0] irq_enable_d;
  wire [  RING_IDX_W-1:0] ring_used;
  wire [    RING_IDX_W:0] ring_entries;
  wire [  RING_IDX_W-1:0] ring_mask;
  wire                    held_ram_en;
  wire [             4:0] held_ram_addr;
  wire [            63:0] held_ram_rdata;
  reg  [            31:0] rd_mux;
  reg                     rd_known;
  reg                     wr_known;

  genvar word_idx;

  // decode
  assign loc_rd = ctl_loc_req & ~ctl_loc_write;
  assign loc_wr = ctl_loc_req & ctl_loc_write;
  assign hit_desc = (ctl_loc_addr[11:7] == REG_DESC_PAGE);
  assign hit_held = (ctl_loc_addr[11:8] == REG_HELD_PAGE);
  assign wr_irq_status = loc_wr & (ctl_loc_addr == REG_IRQ_STATUS);
  assign wr_irq_enable = loc_wr & (ctl_loc_addr == REG_IRQ_ENABLE);
  assign wr_ring_base = loc_wr & (ctl_loc_addr == REG_RING_BASE);
  assign wr_ring_size = loc_wr & (ctl_loc_addr == REG_RING_SIZE);
  assign wr_ring_rd = loc_wr & (ctl_loc_addr == REG_RING_RD);
  assign wr_held_ack = loc_wr & (ctl_loc_addr == REG_HELD_ACK) & ctl_loc_wdata[0];
  assign wr_axi_err = loc_wr & (ctl_loc_addr == REG_AXI_ERR);
  assign ctl_push_start = loc_wr & (ctl_loc_addr == REG_PUSH) & ctl_loc_wdata[0];
  assign ctl_abort_req = loc_wr & ((ctl_loc_addr == REG_ABORT) | (ctl_loc_addr == REG_ABORT_FLUSH));
  assign ctl_abort_flush = (ctl_loc_addr == REG_ABORT_FLUSH);
  assign ctl_abort_seq = ctl_loc_wdata;

  // A held word is read from the RAM only while the store is valid, and the
  // report copy writes it only while the store is free, so the two never meet.
  assign held_rd_start = loc_rd & hit_held & held_valid_q;

  // staging descriptor
  generate
    for (word_idx = 0; word_idx < MGN_DESC_WORDS; word_idx = word_idx + 1) begin : g_stage
      always @(posedge clk_core or negedge core_rst_n) begin
        if (!core_rst_n) begin
          stage_q[word_idx] <= 32'd0;
        end else if (loc_wr && hit_desc && ctl_loc_addr[6:2] == word_idx) begin
          stage_q[word_idx] <= ctl_loc_wdata;
        end
      end
      assign ctl_stage_desc[32*word_idx+:32] = stage_q[word_idx];
    end
  endgenerate

  // ring
  assign ring_entries = {{RING_IDX_W{1'b0}}, 1'b1} << ring_log2_q;
  assign ring_mask = ring_entries[RING_IDX_W-1:0] - 1'b1;
  assign ring_used = ring_wr_q - ring_rd_q;
  assign ctl_ring_room = ({1'b0, ring_used} < ring_entries);
  assign ctl_ring_entry_addr = {ring_base_q, 8'd0} + {8'd0, ring_wr_q & ring_mask, 8'd0};
  assign ctl_held_free = ~held_valid_q;

  // events
  assign irq_event[MGN_IRQ_REPORT] = ctl_rpt_ok;
  assign irq_event[MGN_IRQ_REFUSED] = ctl_push_done & ~ctl_push_accepted;
  assign irq_event[MGN_IRQ_AXI_ERR] = ctl_axi_err_slverr | ctl_axi_err_decerr;
  assign irq_event[MGN_IRQ_HELD] = ctl_rpt_fail;
  assign irq_event[MGN_IRQ_GAP_A] = fe_evt_gap_a;
  assign irq_event[MGN_IRQ_GAP_B] = fe_evt_gap_b;
  assign irq_event[MGN_IRQ_OVF] = fe_evt_ovf;
  assign irq_event[MGN_IRQ_SNAP] = snap_evt;
  assign irq_event[MGN_IRQ_HIST] = fe_evt_hist;
  assign irq_event[MGN_IRQ_QUEUE_EMPTY] = ctl_evt_queue_empty;
  assign irq_event[MGN_IRQ_ICM] = 1'b0;
  assign irq_event[MGN_IRQ_TRK] = 1'b0;
  assign irq_event[MGN_IRQ_LPA] = 1'b0;

  // unit summaries follow the unit's own status, so W1C here has no effect
  assign irq_level = ({{(MGN_IRQ_BITS-1){1'b0}}, icm_irq} << MGN_IRQ_ICM) |
      ({{(MGN_IRQ_BITS-1){1'b0}}, trk_irq} << MGN_IRQ_TRK) |
      ({{(MGN_IRQ_BITS-1){1'b0}}, lpa_irq} << MGN_IRQ_LPA);
  // A clearing write never hides an event of the same cycle.
  assign irq_status_d = (((irq_status_q & ~({MGN_IRQ_BITS{wr_irq_status}} &
      ctl_loc_wdata[MGN_IRQ_BITS-1:0])) | irq_event) & ~IRQ_LEVEL_MASK) | irq_level;
  assign irq_enable_d = wr_irq_enable ? ctl_loc_wdata[MGN_IRQ_BITS-1:0] : irq_enable_q;
  assign axi_err_event = {
    ctl_axi_err_decerr, ctl_axi_err_slverr, ctl_axi_err_dump, ctl_axi_err_report
  };

  // status, configuration
  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      irq_status_q  <= {MGN_IRQ_BITS{1'b0}};
      irq_enable_q  <= {MGN_IRQ_BITS{1'b0}};
      irq           <= 1'b0;
      push_result_q <= 9'd0;
      ring_base_q   <= 24'd0;
      ring_log2_q   <= 4'd0;
      ring_wr_q     <= {RING_IDX_W{1'b0}};
      ring_rd_q     <= {RING_IDX_W{1'b0}};
      held_valid_q  <= 1'b0;
      held_seq_q    <= 32'd0;
      axi_err_q     <= {AXI_ERR_BITS{1'b0}};
    end else begin
      irq_status_q <= irq_status_d;
      irq <= |(irq_status_d & irq_enable_d);
      axi_err_q <= (axi_err_q & ~({AXI_ERR_BITS{wr_axi_err}} & ctl_loc_wdata[AXI_ERR_BITS-1:0])) |
          axi_err_event;

      irq_enable_q <= irq_enable_d;
      if (wr_ring_base) begin
        ring_base_q <= ctl_loc_wdata[31:8];
      end
      if (wr_ring_size) begin
        ring_log2_q <= ctl_loc_wdata[3:0];
      end
      if (wr_ring_rd) begin
        ring_rd_q <= ctl_loc_wdata[RING_IDX_W-1:0];
      end
      if (ctl_push_done) begin
        push_result_q <= {ctl_push_accepted, ctl_push_reason};
      end
      if (ctl_rpt_ok) begin
        ring_wr_q <= ring_wr_q + 1'b1;
      end

      if (ctl_rpt_fail) begin
        held_valid_q <= 1'b1;
        held_seq_q   <= ctl_rpt_seq;
      end else if (wr_held_ack) begin
        held_valid_q <= 1'b0;
        held_seq_q   <= 32'd0;
      end
    end
  end

  // held report store
  assign held_ram_en   = ctl_held_wr_en | held_rd_start;
  assign held_ram_addr = ctl_held_wr_en ? ctl_held_wr_idx : ctl_loc_addr[7:3];

  mgn_ram_1p #(
      .WIDTH (64),
      .DEPTH (MGN_RPT_WORDS),
      .ADDR_W(5)
  ) u_held_ram (
      .clk  (clk_core),
      .rst_n(core_rst_n),
      .en   (held_ram_en),
      .we   (ctl_held_wr_en),
      .addr (held_ram_addr),
      .wdata(ctl_held_wr_data),
      .rdata(held_ram_rdata)
  );

  // read mux and access check
  always @(*) begin
    rd_mux   = 32'd0;
    rd_known = 1'b1;
    wr_known = 1'b0;
    case (ctl_loc_addr)
      REG_ID: rd_mux = CTL_ID;
      REG_VERSION: rd_mux = CTL_VERSION;
      REG_IRQ_STATUS: begin
        rd_mux[MGN_IRQ_BITS-1:0] = irq_status_q;
        wr_known = 1'b1;
      end
      REG_IRQ_ENABLE: begin
        rd_mux[MGN_IRQ_BITS-1:0] = irq_enable_q;
        wr_known = 1'b1;
      end
      REG_QUEUE_STATUS: rd_mux = {22'd0, ctl_seq_valid, ctl_job_running, 3'd0, ctl_queue_count};
      REG_PUSH: wr_known = 1'b1;
      REG_PUSH_RESULT: rd_mux = {23'd0, push_result_q};
      REG_LAST_SEQ: rd_mux = ctl_next_seq - 1'b1;
      REG_ABORT: wr_known = 1'b1;
      REG_ABORT_FLUSH: wr_known = 1'b1;
      REG_RUNNING_SEQ: rd_mux = ctl_running_seq;
      REG_RING_BASE: begin
        rd_mux   = {ring_base_q, 8'd0};
        wr_known = 1'b1;
      end
      REG_RING_SIZE: begin
        rd_mux[3:0] = ring_log2_q;
        wr_known = 1'b1;
      end
      REG_RING_WR: rd_mux[RING_IDX_W-1:0] = ring_wr_q;
      REG_RING_RD: begin
        rd_mux[RING_IDX_W-1:0] = ring_rd_q;
        wr_known = 1'b1;
      end
      REG_HELD_STATUS: rd_mux[0] = held_valid_q;
      REG_HELD_SEQ: rd_mux = held_seq_q;
      REG_HELD_ACK: wr_known = 1'b1;
      REG_AXI_ERR: begin
        rd_mux[AXI_ERR_BITS-1:0] = axi_err_q;
        wr_known = 1'b1;
      end
      default: begin
        if (hit_desc) begin
          rd_mux   = stage_q[ctl_loc_addr[6:2]];
          wr_known = 1'b1;
        end else begin
          rd_known = hit_held;
        end
      end
    endcase
  end

  // local answer
  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      push_wait_q    <= 1'b0;
      held_rd_wait_q <= 2'd0;
      held_rd_half_q <= 1'b0;
    end else begin
      if (ctl_push_start) begin
        push_wait_q <= 1'b1;
      end else if (ctl_push_done) begin
        push_wait_q <= 1'b0;
      end
      held_rd_wait_q <= {held_rd_wait_q[0], held_rd_start};
      if (held_rd_start) begin
        held_rd_half_q <= ctl_loc_addr[2];
      end
    end
  end

  always @(*) begin
    ctl_loc_ack   = 1'b0;
    ctl_loc_rdata = 32'd0;
    ctl_loc_err   = 1'b0;
    if (held_rd_wait_q[1]) begin
      ctl_loc_ack   = 1'b1;
      ctl_loc_rdata = held_rd_half_q ? held_ram_rdata[63:32] : held_ram_rdata[31:0];
    end else if (push_wait_q) begin
      ctl_loc_ack = ctl_push_done;
    end else if (ctl_loc_req && !ctl_push_start && !held_rd_start) begin
      ctl_loc_ack   = 1'b1;
      ctl_loc_rdata = rd_mux;
      ctl_loc_err   = ctl_loc_write ? ~wr_known : ~rd_known;
    end
  end

endmodule
