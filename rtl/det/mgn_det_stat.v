// Cell statistic from its sums: |S|^2 shifted, the sum itself, |S|, or the
// real part offset by 2^31 so that it orders and sums as an unsigned value
module mgn_det_stat #(
    parameter integer TAG_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush,
    input  wire [      1:0] cfg_mode,
    input  wire [      5:0] cfg_stat_shift,
    input  wire             cfg_pcdd_real,
    input  wire             in_valid,
    input  wire [     31:0] in_sum_re,
    input  wire [     31:0] in_sum_im,
    input  wire [TAG_W-1:0] in_tag,
    output reg              out_valid,
    output reg  [     31:0] out_value,
    output reg  [TAG_W-1:0] out_tag
);

  localparam [1:0] MODE_COH = 2'd0;
  localparam [1:0] MODE_PCDD = 2'd2;
  localparam integer SQRT_TAG_W = TAG_W + 32;

  // stage 1: magnitudes
  reg             valid_1;
  reg [     31:0] mag_re_1;
  reg [     31:0] mag_im_1;
  reg [     31:0] raw_1;
  reg [TAG_W-1:0] tag_1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
    end else begin
      valid_1 <= in_valid && !flush;
    end
  end

  always @(posedge clk) begin
    mag_re_1 <= in_sum_re[31] ? 32'd0 - in_sum_re : in_sum_re;
    mag_im_1 <= in_sum_im[31] ? 32'd0 - in_sum_im : in_sum_im;
    raw_1    <= in_sum_re;
    tag_1    <= in_tag;
  end

  // stage 2: 16x16 partial products of both squares
  reg             valid_2;
  reg [     31:0] re_hh_2;
  reg [     31:0] re_hl_2;
  reg [     31:0] re_ll_2;
  reg [     31:0] im_hh_2;
  reg [     31:0] im_hl_2;
  reg [     31:0] im_ll_2;
  reg [     31:0] raw_2;
  reg [TAG_W-1:0] tag_2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_2 <= 1'b0;
    end else begin
      valid_2 <= valid_1 && !flush;
    end
  end

  always @(posedge clk) begin
    re_hh_2 <= mag_re_1[31:16] * mag_re_1[31:16];
    re_hl_2 <= mag_re_1[31:16] * mag_re_1[15:0];
    re_ll_2 <= mag_re_1[15:0] * mag_re_1[15:0];
    im_hh_2 <= mag_im_1[31:16] * mag_im_1[31:16];
    im_hl_2 <= mag_im_1[31:16] * mag_im_1[15:0];
    im_ll_2 <= mag_im_1[15:0] * mag_im_1[15:0];
    raw_2   <= raw_1;
    tag_2   <= tag_1;
  end

  // stage 3: squares
  reg             valid_3;
  reg [     63:0] square_re_3;
  reg [     63:0] square_im_3;
  reg [     31:0] raw_3;
  reg [TAG_W-1:0] tag_3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_3 <= 1'b0;
    end else begin
      valid_3 <= valid_2 && !flush;
    end
  end

  always @(posedge clk) begin
    square_re_3 <= {re_hh_2, 32'd0} + {15'd0, re_hl_2, 17'd0} + {32'd0, re_ll_2};
    square_im_3 <= {im_hh_2, 32'd0} + {15'd0, im_hl_2, 17'd0} + {32'd0, im_ll_2};
    raw_3       <= raw_2;
    tag_3       <= tag_2;
  end

  // stage 4: halves of the squared magnitude (below 2^63 + 1), then the carry
  reg             valid_4h;
  reg [     32:0] power_low_4h;
  reg [     32:0] power_high_4h;
  reg [     31:0] raw_4h;
  reg [TAG_W-1:0] tag_4h;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_4h <= 1'b0;
    end else begin
      valid_4h <= valid_3 && !flush;
    end
  end

  always @(posedge clk) begin
    power_low_4h  <= {1'b0, square_re_3[31:0]} + {1'b0, square_im_3[31:0]};
    power_high_4h <= {1'b0, square_re_3[63:32]} + {1'b0, square_im_3[63:32]};
    raw_4h        <= raw_3;
    tag_4h        <= tag_3;
  end

  reg             valid_4;
  reg [     63:0] power_4;
  reg [     31:0] raw_4;
  reg [TAG_W-1:0] tag_4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_4 <= 1'b0;
    end else begin
      valid_4 <= valid_4h && !flush;
    end
  end

  always @(posedge clk) begin
    power_4 <= {power_high_4h[31:0] + {31'd0, power_low_4h[32]}, power_low_4h[31:0]};
    raw_4   <= raw_4h;
    tag_4   <= tag_4h;
  end

  wire unused_carry = power_high_4h[32];

  // coherent statistic beside the root
  wire [63:0] shifted_4 = power_4 >> cfg_stat_shift;
  wire [31:0] coherent_4 = (shifted_4[63:32] != 32'd0) ? 32'hFFFF_FFFF : shifted_4[31:0];
  wire real_stat = (cfg_mode == MODE_PCDD) && cfg_pcdd_real;
  wire [31:0] offset_4 = {~raw_4[31], raw_4[30:0]};
  wire [31:0] direct_4 = (cfg_mode == MODE_COH) ? coherent_4 : (real_stat ? offset_4 : raw_4);

  wire root_valid;
  wire [31:0] root;
  wire [SQRT_TAG_W-1:0] root_tag;

  mgn_det_sqrt #(
      .TAG_W(SQRT_TAG_W)
  ) u_sqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (valid_4),
      .in_value (power_4),
      .in_tag   ({direct_4, tag_4}),
      .out_valid(root_valid),
      .out_root (root),
      .out_tag  (root_tag)
  );

  // mode select
  wire [31:0] direct_out = root_tag[SQRT_TAG_W-1-:32];
  wire        use_root = (cfg_mode == MODE_PCDD) && !cfg_pcdd_real;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= root_valid && !flush;
    end
  end

  always @(posedge clk) begin
    out_value <= use_root ? root : direct_out;
    out_tag   <= root_tag[TAG_W-1:0];
  end

endmodule
