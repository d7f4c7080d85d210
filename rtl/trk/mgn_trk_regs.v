// Tracking register window. A request is decoded in the cycle after it
// arrives, when channel-page accesses go to the lane of that channel, and
// answered one cycle later. Commands, interrupt status and the common
// read-only summaries live here.

module mgn_trk_regs (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         ctl_rb_req,
    input  wire         ctl_rb_write,
    input  wire [ 11:0] ctl_rb_addr,
    input  wire [ 31:0] ctl_rb_wdata,
    output wire         trk_rb_ack,
    output wire [ 31:0] trk_rb_rdata,
    output wire         trk_rb_err,
    output wire         lane_wr_en,
    output wire [  2:0] lane_wr_lane,
    output wire [  1:0] lane_wr_slot,
    output wire [  4:0] lane_wr_word,
    output wire [ 31:0] lane_wr_data,
    output wire [  2:0] lane_rd_lane,
    output wire [  1:0] lane_rd_slot,
    output wire [  5:0] lane_rd_sel,
    output wire         lane_rd_mark,
    input  wire [255:0] lane_rd_data,
    input  wire [ 47:0] chan_state,
    input  wire [ 23:0] chan_running,
    input  wire [ 23:0] chan_unread,
    input  wire [ 23:0] latch_set,
    input  wire [ 23:0] latch_hit,
    input  wire         epoch_done,
    output wire [ 23:0] chan_both,
    input  wire [ 47:0] epoch_done_tick,
    input  wire [  5:0] irq_events,
    output wire         cmd_valid,
    output wire [  4:0] cmd_ch,
    output wire [  1:0] cmd_op,
    output wire [ 47:0] cmd_tick,
    output wire [ 19:0] cmd_chip,
    output wire [ 31:0] cmd_code_phase,
    output wire [ 31:0] cmd_carr_phase,
    output wire         cmd_dir,
    output wire         trk_irq
);

  `include "mgn_defs.vh"
  `include "mgn_trk_defs.vh"

  localparam [4:0] PAGE_LATCH_CHIP = 5'd25;
  localparam [4:0] PAGE_LATCH_CARR = 5'd28;
  localparam [4:0] PAGE_LATCH_PERIOD = 5'd29;
  localparam [4:0] CHANNEL_LAST = 5'd23;

  // channel to lane and slot
  function [2:0] lane_of(input [4:0] channel);
    integer lane_index;
    integer slot_index;
    integer index;
    begin
      lane_of = 3'd0;
      for (lane_index = 0; lane_index < MGN_LANES; lane_index = lane_index + 1) begin
        for (slot_index = 0; slot_index < MGN_LANE_CHANNELS; slot_index = slot_index + 1) begin
          index = lane_index * MGN_LANE_CHANNELS + slot_index;
          if ({27'd0, channel} == index) begin
            lane_of = lane_index[2:0];
          end
        end
      end
    end
  endfunction

  function [1:0] slot_of(input [4:0] channel);
    integer lane_index;
    integer slot_index;
    integer index;
    begin
      slot_of = 2'd0;
      for (lane_index = 0; lane_index < MGN_LANES; lane_index = lane_index + 1) begin
        for (slot_index = 0; slot_index < MGN_LANE_CHANNELS; slot_index = slot_index + 1) begin
          index = lane_index * MGN_LANE_CHANNELS + slot_index;
          if ({27'd0, channel} == index) begin
            slot_of = slot_index[1:0];
          end
        end
      end
    end
  endfunction

  // request stage
  reg        req_q;
  reg        req_write_q;
  reg [11:0] req_addr_q;
  reg [31:0] req_wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q       <= 1'b0;
      req_write_q <= 1'b0;
      req_addr_q  <= 12'd0;
      req_wdata_q <= 32'd0;
    end else begin
      req_q       <= ctl_rb_req;
      req_write_q <= ctl_rb_write;
      req_addr_q  <= ctl_rb_addr;
      req_wdata_q <= ctl_rb_wdata;
    end
  end

  // decode
  wire [63:0] chan_state_wide = {16'd0, chan_state};
  wire dec_page = (req_addr_q < TRK_REG_COMMON);
  wire [4:0] dec_page_ch = req_addr_q[11:7];
  wire [4:0] dec_word = req_addr_q[6:2];
  wire [4:0] dec_array = req_addr_q[11:7];
  wire [4:0] dec_array_ch = req_addr_q[6:2];
  wire        dec_latch = (dec_array >= PAGE_LATCH_CHIP) && (dec_array <= PAGE_LATCH_PERIOD) &&
      (dec_array_ch <= CHANNEL_LAST);
  wire [4:0] dec_ch = dec_page ? dec_page_ch : dec_array_ch;
  wire [2:0] dec_lane = lane_of(dec_ch);
  wire [1:0] dec_slot = slot_of(dec_ch);
  wire [1:0] dec_state = chan_state_wide[dec_ch*2+:2];
  wire dec_gen_word = (dec_word >= TRK_W_GEN_CTRL) && (dec_word <= TRK_W_OVERLAY);
  wire dec_page_rw = (dec_word <= TRK_W_DATA_BITS);
  wire dec_page_hit = (dec_word <= TRK_W_JUMP_TICK);
  wire [2:0] dec_array_index = dec_array[2:0] - PAGE_LATCH_CHIP[2:0];
  wire [5:0] dec_sel = dec_page ? {1'b0, dec_word} : TRK_SEL_LATCH_CHIP + {3'b000, dec_array_index};

  // common registers
  reg [23:0] latch_valid_q;
  reg [23:0] latch_fresh_q;
  reg [23:0] both_q;
  reg [TRK_IRQ_BITS-1:0] irq_status_q;
  reg [TRK_IRQ_BITS-1:0] irq_enable_q;
  reg [47:0] cmd_tick_q;
  reg [19:0] cmd_chip_q;
  reg [31:0] cmd_code_q;
  reg [31:0] cmd_carr_q;

  reg [31:0] common_data;
  reg common_hit;
  reg common_read_only;
  reg common_write_bad;

  wire [4:0] cmd_write_ch = req_wdata_q[4:0];
  wire [1:0] cmd_write_op = req_wdata_q[9:8];

  always @(*) begin
    common_data      = 32'd0;
    common_hit       = 1'b1;
    common_read_only = 1'b0;
    common_write_bad = 1'b0;
    case (req_addr_q)
      TRK_REG_IRQ_STATUS:     common_data[TRK_IRQ_BITS-1:0] = irq_status_q;
      TRK_REG_IRQ_ENABLE:     common_data[TRK_IRQ_BITS-1:0] = irq_enable_q;
      TRK_REG_CMD: begin
        common_write_bad = (cmd_write_ch > CHANNEL_LAST) || (cmd_write_op == 2'd0);
      end
      TRK_REG_CMD_TICK_LO:    common_data = cmd_tick_q[31:0];
      TRK_REG_CMD_TICK_HI:    common_data[15:0] = cmd_tick_q[47:32];
      TRK_REG_CMD_CHIP:       common_data[19:0] = cmd_chip_q;
      TRK_REG_CMD_CODE_PHASE: common_data = cmd_code_q;
      TRK_REG_CMD_CARR_PHASE: common_data = cmd_carr_q;
      TRK_REG_RUNNING: begin
        common_data[23:0] = chan_running;
        common_read_only  = 1'b1;
      end
      TRK_REG_DUMP_READY: begin
        common_data[23:0] = chan_unread;
        common_read_only  = 1'b1;
      end
      TRK_REG_EPOCH_TICK_LO: begin
        common_data      = epoch_done_tick[31:0];
        common_read_only = 1'b1;
      end
      TRK_REG_EPOCH_TICK_HI: begin
        common_data[15:0] = epoch_done_tick[47:32];
        common_read_only  = 1'b1;
      end
      TRK_REG_LATCH_VALID: begin
        common_data[23:0] = latch_valid_q;
        common_read_only  = 1'b1;
      end
      default:                common_hit = 1'b0;
    endcase
  end

  // access outcome
  wire [31:0] lane_data = lane_rd_data[dec_lane*32+:32];
  reg         acc_err;
  reg  [31:0] acc_data;

  always @(*) begin
    acc_err  = 1'b0;
    acc_data = 32'd0;
    if (dec_page) begin
      if (!dec_page_hit) begin
        acc_err = 1'b1;
      end else if (req_write_q) begin
        acc_err = !dec_page_rw || (dec_gen_word && dec_state != TRK_IDLE);
      end else begin
        acc_data = lane_data;
      end
    end else if (dec_latch) begin
      acc_err  = req_write_q;
      acc_data = lane_data;
    end else if (common_hit) begin
      acc_err  = req_write_q && (common_read_only || common_write_bad);
      acc_data = (req_addr_q == TRK_REG_CMD) ? 32'd0 : common_data;
    end else begin
      acc_err = 1'b1;
    end
  end

  wire acc_write = req_q && req_write_q && !acc_err;

  // latch valid bits
  // A read of LATCH_CARRn counts in its decode cycle, where the data is taken.
  // A latch in that cycle still sets the bit, and the read returns the old word.
  // The read clears the bit only if LATCH_CHIPn was read after the last latch,
  // so a latch that lands between the two reads leaves the bit set.
  wire latch_page_read = req_q && !req_write_q && dec_latch;
  wire [23:0] latch_read_ch = 24'd1 << dec_array_ch;
  wire [23:0] latch_chip_read = (latch_page_read && dec_array == PAGE_LATCH_CHIP) ? latch_read_ch : 24'd0;
  wire [23:0] latch_carr_read = (latch_page_read && dec_array == PAGE_LATCH_CARR) ? latch_read_ch : 24'd0;
  wire [23:0] latch_read = latch_carr_read & ~latch_fresh_q;
  wire [23:0] latch_stale = epoch_done ? ~latch_hit : 24'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_valid_q <= 24'd0;
      latch_fresh_q <= 24'd0;
    end else begin
      latch_valid_q <= (latch_valid_q & ~latch_read & ~latch_stale) | latch_set;
      latch_fresh_q <= (latch_fresh_q & ~latch_chip_read) | latch_set;
    end
  end

  // shadow of the L2C both-codes setting, for hand-offs
  wire both_write = acc_write && dec_page && dec_word == TRK_W_GEN_CTRL;
  wire both_mode = req_wdata_q[1:0] == MGN_GEN_CMCL &&
      req_wdata_q[TRK_GEN_L2C_LSB+:2] == TRK_L2C_BOTH;

  wire [23:0] both_next = (both_q & ~(24'd1 << dec_ch)) | ({23'd0, both_mode} << dec_ch);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      both_q <= 24'd0;
    end else if (both_write) begin
      both_q <= both_next;
    end
  end

  // answer
  reg        ack_q;
  reg        err_q;
  reg [31:0] rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= 32'd0;
    end else begin
      ack_q   <= req_q;
      err_q   <= req_q && acc_err;
      rdata_q <= (req_q && !req_write_q && !acc_err) ? acc_data : 32'd0;
    end
  end

  // common register writes and interrupt status
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {TRK_IRQ_BITS{1'b0}};
      irq_enable_q <= {TRK_IRQ_BITS{1'b0}};
      cmd_tick_q   <= 48'd0;
      cmd_chip_q   <= 20'd0;
      cmd_code_q   <= 32'd0;
      cmd_carr_q   <= 32'd0;
    end else begin
      if (acc_write && !dec_page) begin
        case (req_addr_q)
          TRK_REG_IRQ_ENABLE: irq_enable_q <= req_wdata_q[TRK_IRQ_BITS-1:0];
          TRK_REG_CMD_TICK_LO: cmd_tick_q[31:0] <= req_wdata_q;
          TRK_REG_CMD_TICK_HI: cmd_tick_q[47:32] <= req_wdata_q[15:0];
          TRK_REG_CMD_CHIP: cmd_chip_q <= req_wdata_q[19:0];
          TRK_REG_CMD_CODE_PHASE: cmd_code_q <= req_wdata_q;
          TRK_REG_CMD_CARR_PHASE: cmd_carr_q <= req_wdata_q;
          default: ;
        endcase
      end
      // a new event wins over a clear in the same cycle
      irq_status_q <= ((acc_write && !dec_page && req_addr_q == TRK_REG_IRQ_STATUS) ?
          (irq_status_q & ~req_wdata_q[TRK_IRQ_BITS-1:0]) : irq_status_q) | irq_events;
    end
  end

  assign trk_rb_ack     = ack_q;
  assign trk_rb_err     = err_q;
  assign trk_rb_rdata   = rdata_q;
  assign trk_irq        = |(irq_status_q & irq_enable_q);
  // a hand-off in the cycle of a GEN_CTRL write sees the new setting
  assign chan_both      = both_write ? both_next : both_q;

  assign lane_wr_en     = acc_write && dec_page;
  assign lane_wr_lane   = dec_lane;
  assign lane_wr_slot   = dec_slot;
  assign lane_wr_word   = dec_word;
  assign lane_wr_data   = req_wdata_q;
  assign lane_rd_lane   = dec_lane;
  assign lane_rd_slot   = dec_slot;
  assign lane_rd_sel    = dec_sel;
  assign lane_rd_mark   = req_q && !req_write_q && dec_page && dec_word == TRK_W_DUMP_SEQ;

  assign cmd_valid      = acc_write && req_addr_q == TRK_REG_CMD;
  assign cmd_ch         = cmd_write_ch;
  assign cmd_op         = cmd_write_op;
  assign cmd_tick       = cmd_tick_q;
  assign cmd_chip       = cmd_chip_q;
  assign cmd_code_phase = cmd_code_q;
  assign cmd_carr_phase = cmd_carr_q;
  assign cmd_dir        = req_wdata_q[TRK_CMD_DIR];

endmodule
