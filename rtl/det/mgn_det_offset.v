// Per-bin code-phase offset, rotation and grid row base.
// Seven-stage pipeline: the bin is split into rotation row and sub-offset by
// a reciprocal multiply, the slip per pass is formed modulo 2^37 and
// multiplied by the pass number, and the rounded offset is taken from bits
// [36:24]. The row base (plane x bins + bin) x window length runs beside it.
module mgn_det_offset #(
    parameter integer TAG_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [      6:0] in_bin,
    input  wire [     10:0] in_pass,
    input  wire [      6:0] in_plane,
    input  wire [TAG_W-1:0] in_tag,
    input  wire [      3:0] cfg_nsub,
    input  wire [      7:0] cfg_bins,
    input  wire [     13:0] cfg_win_len,
    input  wire [     15:0] cfg_rot_first,
    input  wire [     15:0] cfg_rot_step,
    input  wire [     31:0] cfg_code_slip,
    input  wire [     31:0] cfg_sub_slip,
    input  wire [     12:0] cfg_point_mask,
    output reg              out_valid,
    output reg  [TAG_W-1:0] out_tag,
    output reg  [     12:0] out_offset,
    output reg  [      6:0] out_row,
    output reg  [      2:0] out_sub,
    output reg  [     23:0] out_rot,
    output reg  [     14:0] out_base
);

  localparam integer SLIP_W = 37;
  localparam integer RECIP_W = 11;
  localparam integer RECIP_SHIFT = 10;
  localparam integer ROUND_BIT = 23;
  localparam integer POINT_LSB = 24;

  // floor(b / NSUB) = (b * RECIP) >> 10, exact for b < 128 and NSUB 1 to 8
  reg [RECIP_W-1:0] recip;
  always @(*) begin
    case (cfg_nsub)
      4'd2:    recip = 11'd512;
      4'd3:    recip = 11'd342;
      4'd4:    recip = 11'd256;
      4'd5:    recip = 11'd205;
      4'd6:    recip = 11'd171;
      4'd7:    recip = 11'd147;
      4'd8:    recip = 11'd128;
      default: recip = 11'd1024;
    endcase
  end

  // stage 1: reciprocal product, grid row
  reg             valid_s1;
  reg [TAG_W-1:0] tag_s1;
  reg [      6:0] bin_s1;
  reg [     10:0] pass_s1;
  reg [     17:0] quot_s1;
  reg [     14:0] grid_row_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    tag_s1      <= in_tag;
    bin_s1      <= in_bin;
    pass_s1     <= in_pass;
    quot_s1     <= in_bin * recip;
    grid_row_s1 <= in_plane * cfg_bins + {8'd0, in_bin};
  end

  // stage 2: row, sub-offset, rotation, row base
  wire        [      6:0] row_s1 = quot_s1[RECIP_SHIFT+:7];
  wire        [     10:0] row_nsub_s1 = row_s1 * cfg_nsub;
  wire signed [     23:0] row_step_s1 = $signed({1'b0, row_s1}) * $signed(cfg_rot_step);

  reg                     valid_s2;
  reg         [TAG_W-1:0] tag_s2;
  reg         [     10:0] pass_s2;
  reg         [      6:0] row_s2;
  reg         [      2:0] sub_s2;
  reg signed  [     23:0] rot_s2;
  reg         [     14:0] base_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    tag_s2  <= tag_s1;
    pass_s2 <= pass_s1;
    row_s2  <= row_s1;
    sub_s2  <= bin_s1[2:0] - row_nsub_s1[2:0];
    rot_s2  <= row_step_s1 + {{8{cfg_rot_first[15]}}, cfg_rot_first};
    base_s2 <= grid_row_s1 * cfg_win_len;
  end

  // stage 3: partial products of the slip, the rotation cut into 12-bit halves
  wire [11:0] rot_low_s2 = rot_s2[11:0];
  wire signed [11:0] rot_high_s2 = rot_s2[23:12];
  wire signed [29:0] code_ll_s2 = $signed(
      {1'b0, rot_low_s2}
  ) * $signed(
      {1'b0, cfg_code_slip[15:0]}
  );
  wire signed [28:0] code_lh_s2 = $signed({1'b0, rot_low_s2}) * $signed(cfg_code_slip[31:16]);
  wire signed [28:0] code_hl_s2 = rot_high_s2 * $signed({1'b0, cfg_code_slip[15:0]});
  wire signed [27:0] code_hh_s2 = rot_high_s2 * $signed(cfg_code_slip[31:16]);
  wire signed [35:0] sub_part_s2 = $signed({1'b0, sub_s2}) * $signed(cfg_sub_slip);

  reg valid_s3;
  reg [TAG_W-1:0] tag_s3;
  reg [10:0] pass_s3;
  reg [6:0] row_s3;
  reg [2:0] sub_s3;
  reg [23:0] rot_s3;
  reg [14:0] base_s3;
  reg [SLIP_W-1:0] code_ll_s3;
  reg [SLIP_W-1:0] code_lh_s3;
  reg [SLIP_W-1:0] code_hl_s3;
  reg [SLIP_W-1:0] code_hh_s3;
  reg [SLIP_W-1:0] sub_part_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always @(posedge clk) begin
    tag_s3      <= tag_s2;
    pass_s3     <= pass_s2;
    row_s3      <= row_s2;
    sub_s3      <= sub_s2;
    rot_s3      <= rot_s2;
    base_s3     <= base_s2;
    code_ll_s3  <= {{7{code_ll_s2[29]}}, code_ll_s2};
    code_lh_s3  <= {code_lh_s2[20:0], 16'd0};
    code_hl_s3  <= {code_hl_s2[24:0], 12'd0};
    code_hh_s3  <= {code_hh_s2[8:0], 28'd0};
    sub_part_s3 <= {sub_part_s2[35], sub_part_s2};
  end

  // stage 3b: two partial sums
  reg              valid_s3b;
  reg [ TAG_W-1:0] tag_s3b;
  reg [      10:0] pass_s3b;
  reg [       6:0] row_s3b;
  reg [       2:0] sub_s3b;
  reg [      23:0] rot_s3b;
  reg [      14:0] base_s3b;
  reg [SLIP_W-1:0] code_low_s3b;
  reg [SLIP_W-1:0] code_high_s3b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3b <= 1'b0;
    end else begin
      valid_s3b <= valid_s3;
    end
  end

  always @(posedge clk) begin
    tag_s3b       <= tag_s3;
    pass_s3b      <= pass_s3;
    row_s3b       <= row_s3;
    sub_s3b       <= sub_s3;
    rot_s3b       <= rot_s3;
    base_s3b      <= base_s3;
    code_low_s3b  <= code_ll_s3 + code_lh_s3;
    code_high_s3b <= code_hl_s3 + code_hh_s3 + sub_part_s3;
  end

  // stage 4: slip per pass, modulo 2^37
  reg              valid_s4;
  reg [ TAG_W-1:0] tag_s4;
  reg [      10:0] pass_s4;
  reg [       6:0] row_s4;
  reg [       2:0] sub_s4;
  reg [      23:0] rot_s4;
  reg [      14:0] base_s4;
  reg [SLIP_W-1:0] slip_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3b;
    end
  end

  always @(posedge clk) begin
    tag_s4  <= tag_s3b;
    pass_s4 <= pass_s3b;
    row_s4  <= row_s3b;
    sub_s4  <= sub_s3b;
    rot_s4  <= rot_s3b;
    base_s4 <= base_s3b;
    slip_s4 <= code_low_s3b + code_high_s3b;
  end

  // stage 5: pass times slip, in three slices
  reg             valid_s5;
  reg [TAG_W-1:0] tag_s5;
  reg [      6:0] row_s5;
  reg [      2:0] sub_s5;
  reg [     23:0] rot_s5;
  reg [     14:0] base_s5;
  reg [     26:0] prod_lo_s5;
  reg [     26:0] prod_mid_s5;
  reg [     15:0] prod_hi_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always @(posedge clk) begin
    tag_s5      <= tag_s4;
    row_s5      <= row_s4;
    sub_s5      <= sub_s4;
    rot_s5      <= rot_s4;
    base_s5     <= base_s4;
    prod_lo_s5  <= pass_s4 * slip_s4[15:0];
    prod_mid_s5 <= pass_s4 * slip_s4[31:16];
    prod_hi_s5  <= pass_s4 * slip_s4[36:32];
  end

  wire unused_products = ^{
    bin_s1[6:3],
    quot_s1[17],
    quot_s1[9:0],
    row_nsub_s1[10:3],
    code_lh_s2[28:21],
    code_hl_s2[28:25],
    code_hh_s2[27:9],
    prod_mid_s5[26:21],
    prod_hi_s5[15:5]
  };

  // stage 6: round half up to whole points
  wire [SLIP_W-1:0] prod_sum_s5 = {10'd0, prod_lo_s5} + {prod_mid_s5[20:0], 16'd0} +
      {prod_hi_s5[4:0], 32'd0} + (37'd1 << ROUND_BIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s5;
    end
  end

  wire unused_fraction = ^prod_sum_s5[POINT_LSB-1:0];

  always @(posedge clk) begin
    out_tag    <= tag_s5;
    out_row    <= row_s5;
    out_sub    <= sub_s5;
    out_rot    <= rot_s5;
    out_base   <= base_s5;
    out_offset <= prod_sum_s5[POINT_LSB+:13] & cfg_point_mask;
  end

endmodule
