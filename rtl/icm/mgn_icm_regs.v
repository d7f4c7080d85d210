// Interference monitor register window, status and interrupt. Every
// request is answered in the next cycle, and a write takes effect in that
// same cycle.
module mgn_icm_regs (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         ctl_rb_req,
    input  wire         ctl_rb_write,
    input  wire [ 11:0] ctl_rb_addr,
    input  wire [ 31:0] ctl_rb_wdata,
    output reg          icm_rb_ack,
    output reg  [ 31:0] icm_rb_rdata,
    output reg          icm_rb_err,
    output wire         icm_irq,
    // settings
    output wire         cfg_enable,
    output wire [  1:0] cfg_source,
    output wire         cfg_snap_stream,
    output wire [  3:0] cfg_log2k,
    output reg          cfg_ctrl_write,
    output reg  [ 31:0] cfg_thresh,
    output wire [  3:0] cfg_match,
    output wire [  7:0] cfg_age_max,
    output wire [  3:0] cfg_notch_shift,
    output wire [  4:0] cfg_notch_step,
    output wire [  1:0] cfg_engage,
    output wire [  1:0] cfg_freeze,
    output wire [ 15:0] cfg_exc_half,
    output wire [ 12:0] cfg_exc_max,
    output wire [ 47:0] cfg_snap_tick,
    output reg  [  1:0] cfg_clear,
    // state
    input  wire         enable_clear,
    input  wire [  6:0] status_set,
    input  wire         sweep_done,
    input  wire         sweep_busy,
    input  wire [  4:0] sweep_shift,
    input  wire [  2:0] sweep_peaks,
    input  wire [  1:0] sweep_source,
    input  wire [255:0] tone_freq,
    input  wire [255:0] tone_power,
    input  wire [151:0] tone_info,
    input  wire [255:0] notch_freq
);

  `include "mgn_icm_defs.vh"

  localparam [11:0] REG_CTRL = 12'h000;
  localparam [11:0] REG_STATUS = 12'h004;
  localparam [11:0] REG_IRQ_EN = 12'h008;
  localparam [11:0] REG_THRESH = 12'h00C;
  localparam [11:0] REG_TONE_CFG = 12'h010;
  localparam [11:0] REG_NOTCH_CFG = 12'h014;
  localparam [11:0] REG_EXC_CFG = 12'h018;
  localparam [11:0] REG_SNAP_TICK_LO = 12'h01C;
  localparam [11:0] REG_SNAP_TICK_HI = 12'h020;
  localparam [11:0] REG_CMD = 12'h024;
  localparam [11:0] REG_SWEEP_COUNT = 12'h028;
  localparam [11:0] REG_SWEEP_INFO = 12'h02C;
  localparam [11:0] TABLE_FIRST = 12'h100;
  localparam [11:0] TABLE_LAST = 12'h17C;

  localparam [31:0] THRESH_RESET = 32'h0400_0000;
  localparam [15:0] TONE_CFG_RESET = 16'h0201;
  localparam [19:0] NOTCH_CFG_RESET = 20'h000C6;
  localparam [28:0] EXC_CFG_RESET = 29'h0010_0180;

  reg [7:0] ctrl_q;
  reg [ICM_ST_BITS-1:0] status_q;
  reg [ICM_ST_BITS-1:0] irq_en_q;
  reg [15:0] tone_cfg_q;
  reg [19:0] notch_cfg_q;
  reg [28:0] exc_cfg_q;
  reg [47:0] snap_tick_q;
  reg [31:0] sweep_count_q;

  // decode
  wire is_table = (ctl_rb_addr >= TABLE_FIRST) && (ctl_rb_addr <= TABLE_LAST) &&
      (ctl_rb_addr[1:0] == 2'd0);
  wire is_rw = (ctl_rb_addr == REG_CTRL) || (ctl_rb_addr == REG_STATUS) ||
      (ctl_rb_addr == REG_IRQ_EN) || (ctl_rb_addr == REG_THRESH) ||
      (ctl_rb_addr == REG_TONE_CFG) || (ctl_rb_addr == REG_NOTCH_CFG) ||
      (ctl_rb_addr == REG_EXC_CFG) || (ctl_rb_addr == REG_SNAP_TICK_LO) ||
      (ctl_rb_addr == REG_SNAP_TICK_HI) || (ctl_rb_addr == REG_CMD);
  wire is_ro = is_table || (ctl_rb_addr == REG_SWEEP_COUNT) || (ctl_rb_addr == REG_SWEEP_INFO);
  wire refused = !(is_rw || is_ro) || (ctl_rb_write && is_ro);
  wire write_ok = ctl_rb_req && ctl_rb_write && !refused;

  // settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q         <= 8'd0;
      irq_en_q       <= {ICM_ST_BITS{1'b0}};
      cfg_thresh     <= THRESH_RESET;
      tone_cfg_q     <= TONE_CFG_RESET;
      notch_cfg_q    <= NOTCH_CFG_RESET;
      exc_cfg_q      <= EXC_CFG_RESET;
      snap_tick_q    <= 48'd0;
      cfg_ctrl_write <= 1'b0;
      cfg_clear      <= 2'd0;
    end else begin
      cfg_ctrl_write <= write_ok && (ctl_rb_addr == REG_CTRL);
      cfg_clear      <= (write_ok && (ctl_rb_addr == REG_CMD)) ? ctl_rb_wdata[1:0] : 2'd0;
      if (write_ok && ctl_rb_addr == REG_CTRL) ctrl_q <= ctl_rb_wdata[7:0];
      else if (enable_clear) ctrl_q[0] <= 1'b0;
      if (write_ok && ctl_rb_addr == REG_IRQ_EN) irq_en_q <= ctl_rb_wdata[ICM_ST_BITS-1:0];
      if (write_ok && ctl_rb_addr == REG_THRESH) cfg_thresh <= ctl_rb_wdata;
      if (write_ok && ctl_rb_addr == REG_TONE_CFG) tone_cfg_q <= ctl_rb_wdata[15:0] & 16'hFF0F;
      if (write_ok && ctl_rb_addr == REG_NOTCH_CFG) notch_cfg_q <= ctl_rb_wdata[19:0] & 20'hF01FF;
      if (write_ok && ctl_rb_addr == REG_EXC_CFG) exc_cfg_q <= ctl_rb_wdata[28:0];
      if (write_ok && ctl_rb_addr == REG_SNAP_TICK_LO) snap_tick_q[31:0] <= ctl_rb_wdata;
      if (write_ok && ctl_rb_addr == REG_SNAP_TICK_HI) snap_tick_q[47:32] <= ctl_rb_wdata[15:0];
    end
  end

  assign cfg_enable = ctrl_q[0];
  assign cfg_source = ctrl_q[2:1];
  assign cfg_snap_stream = ctrl_q[3];
  assign cfg_log2k = (ctrl_q[7:4] < ICM_LOG2K_MIN[3:0]) ? ICM_LOG2K_MIN[3:0] :
                     (ctrl_q[7:4] > ICM_LOG2K_MAX[3:0]) ? ICM_LOG2K_MAX[3:0] : ctrl_q[7:4];
  assign cfg_match = tone_cfg_q[3:0];
  assign cfg_age_max = tone_cfg_q[15:8];
  assign cfg_notch_shift = (notch_cfg_q[3:0] == 4'd0) ? 4'd1 :
                           (notch_cfg_q[3:0] > 4'd8) ? 4'd8 : notch_cfg_q[3:0];
  assign cfg_notch_step = notch_cfg_q[8:4];
  assign cfg_engage = notch_cfg_q[17:16];
  assign cfg_freeze = notch_cfg_q[19:18];
  assign cfg_exc_half = exc_cfg_q[15:0];
  assign cfg_exc_max = exc_cfg_q[28:16];
  assign cfg_snap_tick = snap_tick_q;

  // status, a hardware set wins over a clearing write
  wire status_write = write_ok && (ctl_rb_addr == REG_STATUS);
  wire [ICM_ST_BITS-1:0] status_clear = status_write ? ctl_rb_wdata[ICM_ST_BITS-1:0] : {ICM_ST_BITS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q      <= {ICM_ST_BITS{1'b0}};
      sweep_count_q <= 32'd0;
    end else begin
      status_q <= status_set | (status_q & ~status_clear);
      if (sweep_done && sweep_count_q != 32'hFFFF_FFFF) sweep_count_q <= sweep_count_q + 1'b1;
    end
  end

  assign icm_irq = |(status_q & irq_en_q);

  // read mux
  wire [ 2:0] table_entry = {ctl_rb_addr[6], ctl_rb_addr[5:4]};
  wire [ 1:0] table_field = ctl_rb_addr[3:2];
  wire [18:0] entry_info = tone_info[19*table_entry+:19];
  reg  [31:0] table_data;
  reg  [31:0] read_data;

  always @(*) begin
    case (table_field)
      2'd0: table_data = tone_freq[32*table_entry+:32];
      2'd1: table_data = tone_power[32*table_entry+:32];
      2'd2: table_data = {6'd0, entry_info[18:9], entry_info[8:1], 7'd0, entry_info[0]};
      default: table_data = notch_freq[32*table_entry+:32];
    endcase
  end

  always @(*) begin
    read_data = 32'd0;
    if (is_table) begin
      read_data = table_data;
    end else begin
      case (ctl_rb_addr)
        REG_CTRL: read_data = {24'd0, ctrl_q};
        REG_STATUS: read_data = {25'd0, status_q};
        REG_IRQ_EN: read_data = {25'd0, irq_en_q};
        REG_THRESH: read_data = cfg_thresh;
        REG_TONE_CFG: read_data = {16'd0, tone_cfg_q};
        REG_NOTCH_CFG: read_data = {12'd0, notch_cfg_q};
        REG_EXC_CFG: read_data = {3'd0, exc_cfg_q};
        REG_SNAP_TICK_LO: read_data = snap_tick_q[31:0];
        REG_SNAP_TICK_HI: read_data = {16'd0, snap_tick_q[47:32]};
        REG_SWEEP_COUNT: read_data = sweep_count_q;
        REG_SWEEP_INFO:
        read_data = {11'd0, sweep_busy, 2'd0, sweep_source, 5'd0, sweep_peaks, 3'd0, sweep_shift};
        default: read_data = 32'd0;
      endcase
    end
  end

  // response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      icm_rb_ack   <= 1'b0;
      icm_rb_rdata <= 32'd0;
      icm_rb_err   <= 1'b0;
    end else begin
      icm_rb_ack   <= ctl_rb_req;
      icm_rb_err   <= ctl_rb_req && refused;
      icm_rb_rdata <= (ctl_rb_req && !ctl_rb_write && !refused) ? read_data : 32'd0;
    end
  end

endmodule
