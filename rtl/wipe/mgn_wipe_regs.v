// Carrier wipe register window at 0x4000; every register is read only.
module mgn_wipe_regs (
    input wire clk,
    input wire rst_n,

    input  wire        ctl_rb_req,
    input  wire        ctl_rb_write,
    input  wire [11:0] ctl_rb_addr,
    output wire        wipe_rb_ack,
    output wire [31:0] wipe_rb_rdata,
    output wire        wipe_rb_err,

    input wire [ 9:0] reg_status,
    input wire [31:0] reg_blocks_filled,
    input wire [31:0] reg_blocks_taken,
    input wire [31:0] reg_sat_count,
    input wire [47:0] reg_nco_phase,
    input wire [47:0] reg_nco_freq,
    input wire [31:0] reg_fill_pos,
    input wire [47:0] reg_win_tick,
    input wire [23:0] reg_win_len,
    input wire [ 5:0] reg_last_exp
);

  localparam [11:0] ADDR_STATUS = 12'h000;
  localparam [11:0] ADDR_BLOCKS_FILLED = 12'h004;
  localparam [11:0] ADDR_BLOCKS_TAKEN = 12'h008;
  localparam [11:0] ADDR_SAT_COUNT = 12'h00C;
  localparam [11:0] ADDR_NCO_PHASE_LO = 12'h010;
  localparam [11:0] ADDR_NCO_PHASE_HI = 12'h014;
  localparam [11:0] ADDR_NCO_FREQ_LO = 12'h018;
  localparam [11:0] ADDR_NCO_FREQ_HI = 12'h01C;
  localparam [11:0] ADDR_FILL_POS = 12'h020;
  localparam [11:0] ADDR_WIN_TICK_LO = 12'h024;
  localparam [11:0] ADDR_WIN_TICK_HI = 12'h028;
  localparam [11:0] ADDR_WIN_LEN = 12'h02C;
  localparam [11:0] ADDR_LAST_EXP = 12'h030;

  reg        rb_ack_q;
  reg        rb_err_q;
  reg [31:0] rb_rdata_q;
  reg [15:0] shadow_phase_hi_q;
  reg [47:0] shadow_freq_q;
  reg [31:0] read_value;
  reg        read_hit;

  always @(*) begin
    read_hit   = 1'b1;
    read_value = 32'd0;
    case (ctl_rb_addr)
      ADDR_STATUS:        read_value = {22'd0, reg_status};
      ADDR_BLOCKS_FILLED: read_value = reg_blocks_filled;
      ADDR_BLOCKS_TAKEN:  read_value = reg_blocks_taken;
      ADDR_SAT_COUNT:     read_value = reg_sat_count;
      ADDR_NCO_PHASE_LO:  read_value = reg_nco_phase[31:0];
      ADDR_NCO_PHASE_HI:  read_value = {16'd0, shadow_phase_hi_q};
      ADDR_NCO_FREQ_LO:   read_value = shadow_freq_q[31:0];
      ADDR_NCO_FREQ_HI:   read_value = {16'd0, shadow_freq_q[47:32]};
      ADDR_FILL_POS:      read_value = reg_fill_pos;
      ADDR_WIN_TICK_LO:   read_value = reg_win_tick[31:0];
      ADDR_WIN_TICK_HI:   read_value = {16'd0, reg_win_tick[47:32]};
      ADDR_WIN_LEN:       read_value = {8'd0, reg_win_len};
      ADDR_LAST_EXP:      read_value = {26'd0, reg_last_exp};
      default:            read_hit = 1'b0;
    endcase
  end

  // one cycle to answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_ack_q   <= 1'b0;
      rb_err_q   <= 1'b0;
      rb_rdata_q <= 32'd0;
    end else begin
      rb_ack_q   <= ctl_rb_req;
      rb_err_q   <= ctl_rb_req && (ctl_rb_write || !read_hit);
      rb_rdata_q <= (ctl_rb_req && !ctl_rb_write && read_hit) ? read_value : 32'd0;
    end
  end

  // A read of NCO_PHASE_LO captures the rest of the phase and the frequency.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_phase_hi_q <= 16'd0;
      shadow_freq_q     <= 48'd0;
    end else if (ctl_rb_req && !ctl_rb_write && ctl_rb_addr == ADDR_NCO_PHASE_LO) begin
      shadow_phase_hi_q <= reg_nco_phase[47:32];
      shadow_freq_q     <= reg_nco_freq;
    end
  end

  assign wipe_rb_ack   = rb_ack_q;
  assign wipe_rb_rdata = rb_rdata_q;
  assign wipe_rb_err   = rb_err_q;

endmodule
