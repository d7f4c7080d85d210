// Front-end register window: settings, status, counters and read mux.
// Every request is answered in the next cycle. Settings pulses (restart,
// DC clear, histogram restart) come out in that same cycle, together with
// the new setting.
module mgn_fe_regs (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         ctl_rb_req,
    input  wire         ctl_rb_write,
    input  wire [ 11:0] ctl_rb_addr,
    input  wire [ 31:0] ctl_rb_wdata,
    output reg          fe_rb_ack,
    output reg  [ 31:0] fe_rb_rdata,
    output reg          fe_rb_err,
    input  wire [ 47:0] tick,
    input  wire         overflow,
    input  wire [ 47:0] drops,
    input  wire         a_out_valid,
    input  wire         a_out_gap,
    input  wire         a_miss,
    input  wire [ 21:0] a_dc_i,
    input  wire [ 21:0] a_dc_q,
    input  wire         a_hist_held,
    input  wire [639:0] a_hist_readout,
    input  wire [ 19:0] a_hist_fill,
    input  wire         b_out_valid,
    input  wire         b_out_gap,
    input  wire         b_miss,
    input  wire [ 21:0] b_dc_i,
    input  wire [ 21:0] b_dc_q,
    input  wire         b_hist_held,
    input  wire [639:0] b_hist_readout,
    input  wire [ 19:0] b_hist_fill,
    output wire         a_enable,
    output wire [  1:0] a_rate,
    output wire [  1:0] a_band,
    output reg  [ 31:0] a_if_freq,
    output reg  [  3:0] a_dc_shift,
    output reg  [ 19:0] a_hist_window,
    output reg          a_restart,
    output reg          a_flush,
    output reg          a_dc_clear,
    output reg          a_hist_restart,
    output reg          a_hist_release,
    output wire         b_enable,
    output wire [  1:0] b_rate,
    output wire [  1:0] b_band,
    output reg  [ 31:0] b_if_freq,
    output reg  [  3:0] b_dc_shift,
    output reg  [ 19:0] b_hist_window,
    output reg          b_restart,
    output reg          b_flush,
    output reg          b_dc_clear,
    output reg          b_hist_restart,
    output reg          b_hist_release
);

  `include "mgn_defs.vh"

  // offsets
  localparam [11:0] REG_STATUS = 12'h000;
  localparam [11:0] REG_OVF_COUNT = 12'h004;
  localparam [11:0] REG_DROP_COUNT = 12'h008;
  localparam [11:0] REG_TICK_LO = 12'h00C;
  localparam [11:0] REG_TICK_HI = 12'h010;
  localparam [3:0] PAGE_A = 4'h1;
  localparam [3:0] PAGE_B = 4'h2;
  localparam [7:0] REG_CTRL = 8'h00;
  localparam [7:0] REG_IF_FREQ = 8'h04;
  localparam [7:0] REG_DC_CTRL = 8'h08;
  localparam [7:0] REG_DC_I = 8'h0C;
  localparam [7:0] REG_DC_Q = 8'h10;
  localparam [7:0] REG_HIST_WIN = 8'h14;
  localparam [7:0] REG_GAP_COUNT = 8'h18;
  localparam [7:0] REG_MISS_COUNT = 8'h1C;
  localparam [7:0] REG_HIST_FILL = 8'h20;
  localparam [1:0] HIST_I_BLOCK = 2'd1;
  localparam [1:0] HIST_Q_BLOCK = 2'd2;

  // STATUS bits
  localparam integer ST_GAP_A = 0;
  localparam integer ST_GAP_B = 1;
  localparam integer ST_OVF = 2;
  localparam integer ST_HIST_A = 3;
  localparam integer ST_HIST_B = 4;

  localparam integer COUNT_W = 32;
  localparam integer HIST_COUNT_W = 20;
  localparam [4:0] CTRL_RESET = 5'b00001;
  localparam integer CTRL_RATE_LSB = 1;
  localparam integer CTRL_BAND_MSB = 4;

  reg [4:0] a_ctrl_q;
  reg [4:0] b_ctrl_q;
  reg [2:0] status_q;
  reg [COUNT_W-1:0] ovf_count_q;
  reg [COUNT_W-1:0] drop_count_q;
  reg [15:0] tick_hi_q;
  reg [COUNT_W-1:0] a_gap_count_q;
  reg [COUNT_W-1:0] a_miss_count_q;
  reg [COUNT_W-1:0] b_gap_count_q;
  reg [COUNT_W-1:0] b_miss_count_q;

  // decode
  wire [3:0] page = ctl_rb_addr[11:8];
  wire [7:0] offset = ctl_rb_addr[7:0];
  wire page_stream = (page == PAGE_A) || (page == PAGE_B);
  wire [1:0] hist_block = offset[7:6];
  wire [3:0] hist_bin = offset[5:2];
  wire is_status = (ctl_rb_addr == REG_STATUS);
  wire is_common_ro = (ctl_rb_addr == REG_OVF_COUNT) || (ctl_rb_addr == REG_DROP_COUNT) ||
                      (ctl_rb_addr == REG_TICK_LO) || (ctl_rb_addr == REG_TICK_HI);
  wire is_stream_rw = page_stream && ((offset == REG_CTRL) || (offset == REG_IF_FREQ) ||
                                      (offset == REG_DC_CTRL) || (offset == REG_HIST_WIN));
  wire is_stream_ro = page_stream && ((offset == REG_DC_I) || (offset == REG_DC_Q) ||
                                      (offset == REG_GAP_COUNT) || (offset == REG_MISS_COUNT) ||
                                      (offset == REG_HIST_FILL) ||
                                      (hist_block == HIST_I_BLOCK) || (hist_block == HIST_Q_BLOCK));
  wire mapped = is_status || is_common_ro || is_stream_rw || is_stream_ro;
  wire refused = !mapped || (ctl_rb_write && (is_common_ro || is_stream_ro));
  wire write_ok = ctl_rb_req && ctl_rb_write && !refused;
  wire write_a = write_ok && (page == PAGE_A);
  wire write_b = write_ok && (page == PAGE_B);

  // writes that change the rate, band or IF
  wire [CTRL_BAND_MSB:CTRL_RATE_LSB] ctrl_fields = ctl_rb_wdata[CTRL_BAND_MSB:CTRL_RATE_LSB];
  wire a_ctrl_change = (offset == REG_CTRL) && (ctrl_fields != a_ctrl_q[CTRL_BAND_MSB:CTRL_RATE_LSB]);
  wire b_ctrl_change = (offset == REG_CTRL) && (ctrl_fields != b_ctrl_q[CTRL_BAND_MSB:CTRL_RATE_LSB]);
  wire a_if_change = (offset == REG_IF_FREQ) && (ctl_rb_wdata != a_if_freq);
  wire b_if_change = (offset == REG_IF_FREQ) && (ctl_rb_wdata != b_if_freq);

  function [COUNT_W-1:0] count_up(input [COUNT_W-1:0] count, input step);
    begin
      count_up = (step && count != {COUNT_W{1'b1}}) ? count + 1'b1 : count;
    end
  endfunction

  // settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_ctrl_q       <= CTRL_RESET;
      a_if_freq      <= 32'd0;
      a_dc_shift     <= 4'd0;
      a_hist_window  <= 20'd0;
      a_restart      <= 1'b0;
      a_flush        <= 1'b0;
      a_dc_clear     <= 1'b0;
      a_hist_restart <= 1'b0;
      b_ctrl_q       <= CTRL_RESET;
      b_if_freq      <= 32'd0;
      b_dc_shift     <= 4'd0;
      b_hist_window  <= 20'd0;
      b_restart      <= 1'b0;
      b_flush        <= 1'b0;
      b_dc_clear     <= 1'b0;
      b_hist_restart <= 1'b0;
    end else begin
      a_restart      <= write_a && ((offset == REG_CTRL) || (offset == REG_IF_FREQ));
      a_flush        <= write_a && (a_ctrl_change || a_if_change);
      a_dc_clear     <= write_a && (offset == REG_DC_CTRL);
      a_hist_restart <= write_a && (offset == REG_HIST_WIN);
      b_restart      <= write_b && ((offset == REG_CTRL) || (offset == REG_IF_FREQ));
      b_flush        <= write_b && (b_ctrl_change || b_if_change);
      b_dc_clear     <= write_b && (offset == REG_DC_CTRL);
      b_hist_restart <= write_b && (offset == REG_HIST_WIN);
      if (write_a && offset == REG_CTRL) a_ctrl_q <= ctl_rb_wdata[4:0];
      if (write_a && offset == REG_IF_FREQ) a_if_freq <= ctl_rb_wdata;
      if (write_a && offset == REG_DC_CTRL) a_dc_shift <= ctl_rb_wdata[3:0];
      if (write_a && offset == REG_HIST_WIN) a_hist_window <= ctl_rb_wdata[19:0];
      if (write_b && offset == REG_CTRL) b_ctrl_q <= ctl_rb_wdata[4:0];
      if (write_b && offset == REG_IF_FREQ) b_if_freq <= ctl_rb_wdata;
      if (write_b && offset == REG_DC_CTRL) b_dc_shift <= ctl_rb_wdata[3:0];
      if (write_b && offset == REG_HIST_WIN) b_hist_window <= ctl_rb_wdata[19:0];
    end
  end

  assign a_enable = a_ctrl_q[0];
  assign a_rate   = a_ctrl_q[2:1];
  assign a_band   = a_ctrl_q[4:3];
  assign b_enable = b_ctrl_q[0];
  assign b_rate   = b_ctrl_q[2:1];
  assign b_band   = b_ctrl_q[4:3];

  // status and counters, hardware set wins over a clearing write
  wire status_write = write_ok && is_status;
  wire a_gap_seen = a_out_valid && a_out_gap;
  wire b_gap_seen = b_out_valid && b_out_gap;
  wire [COUNT_W:0] drop_sum = {1'b0, drop_count_q} + {1'b0, drops[COUNT_W-1:0]};
  wire drop_saturate = drop_sum[COUNT_W] || (drops[MGN_TICK_W-1:COUNT_W] != 16'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q       <= 3'd0;
      ovf_count_q    <= {COUNT_W{1'b0}};
      drop_count_q   <= {COUNT_W{1'b0}};
      a_gap_count_q  <= {COUNT_W{1'b0}};
      a_miss_count_q <= {COUNT_W{1'b0}};
      b_gap_count_q  <= {COUNT_W{1'b0}};
      b_miss_count_q <= {COUNT_W{1'b0}};
      a_hist_release <= 1'b0;
      b_hist_release <= 1'b0;
    end else begin
      status_q[ST_GAP_A] <= a_gap_seen || (status_q[ST_GAP_A] && !(status_write && ctl_rb_wdata[ST_GAP_A]));
      status_q[ST_GAP_B] <= b_gap_seen || (status_q[ST_GAP_B] && !(status_write && ctl_rb_wdata[ST_GAP_B]));
      status_q[ST_OVF] <= overflow || (status_q[ST_OVF] && !(status_write && ctl_rb_wdata[ST_OVF]));
      a_hist_release <= status_write && ctl_rb_wdata[ST_HIST_A];
      b_hist_release <= status_write && ctl_rb_wdata[ST_HIST_B];
      ovf_count_q <= count_up(ovf_count_q, overflow);
      a_gap_count_q <= count_up(a_gap_count_q, a_gap_seen);
      a_miss_count_q <= count_up(a_miss_count_q, a_miss);
      b_gap_count_q <= count_up(b_gap_count_q, b_gap_seen);
      b_miss_count_q <= count_up(b_miss_count_q, b_miss);
      if (overflow) begin
        drop_count_q <= drop_saturate ? {COUNT_W{1'b1}} : drop_sum[COUNT_W-1:0];
      end
    end
  end

  // read mux
  reg [31:0] stream_data;
  reg [31:0] read_data;
  wire [639:0] page_hist = (page == PAGE_B) ? b_hist_readout : a_hist_readout;
  wire [HIST_COUNT_W-1:0] hist_count = page_hist[{hist_block[1], hist_bin}*HIST_COUNT_W+:HIST_COUNT_W];

  always @(*) begin
    stream_data = 32'd0;
    case (offset)
      REG_CTRL: stream_data = {27'd0, (page == PAGE_B) ? b_ctrl_q : a_ctrl_q};
      REG_IF_FREQ: stream_data = (page == PAGE_B) ? b_if_freq : a_if_freq;
      REG_DC_CTRL: stream_data = {28'd0, (page == PAGE_B) ? b_dc_shift : a_dc_shift};
      REG_DC_I:
      stream_data = (page == PAGE_B) ? {{10{b_dc_i[21]}}, b_dc_i} : {{10{a_dc_i[21]}}, a_dc_i};
      REG_DC_Q:
      stream_data = (page == PAGE_B) ? {{10{b_dc_q[21]}}, b_dc_q} : {{10{a_dc_q[21]}}, a_dc_q};
      REG_HIST_WIN: stream_data = {12'd0, (page == PAGE_B) ? b_hist_window : a_hist_window};
      REG_GAP_COUNT: stream_data = (page == PAGE_B) ? b_gap_count_q : a_gap_count_q;
      REG_MISS_COUNT: stream_data = (page == PAGE_B) ? b_miss_count_q : a_miss_count_q;
      REG_HIST_FILL: stream_data = {12'd0, (page == PAGE_B) ? b_hist_fill : a_hist_fill};
      default: stream_data = {12'd0, hist_count};
    endcase
  end

  always @(*) begin
    read_data = 32'd0;
    if (page_stream) begin
      read_data = stream_data;
    end else begin
      case (ctl_rb_addr)
        REG_STATUS: read_data = {27'd0, b_hist_held, a_hist_held, status_q};
        REG_OVF_COUNT: read_data = ovf_count_q;
        REG_DROP_COUNT: read_data = drop_count_q;
        REG_TICK_LO: read_data = tick[31:0];
        REG_TICK_HI: read_data = {16'd0, tick_hi_q};
        default: read_data = 32'd0;
      endcase
    end
  end

  // response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_rb_ack   <= 1'b0;
      fe_rb_rdata <= 32'd0;
      fe_rb_err   <= 1'b0;
      tick_hi_q   <= 16'd0;
    end else begin
      fe_rb_ack   <= ctl_rb_req;
      fe_rb_err   <= ctl_rb_req && refused;
      fe_rb_rdata <= (ctl_rb_req && !ctl_rb_write && mapped) ? read_data : 32'd0;
      if (ctl_rb_req && !ctl_rb_write && ctl_rb_addr == REG_TICK_LO) begin
        tick_hi_q <= tick[MGN_TICK_W-1:32];
      end
    end
  end

endmodule
