// Complex multiply, rounded by 15 bits and saturated, two cycles
module mgn_fft_cmul (
    input  wire               clk,
    input  wire signed [15:0] a_re,
    input  wire signed [15:0] a_im,
    input  wire signed [15:0] b_re,
    input  wire signed [15:0] b_im,
    input  wire               bypass,
    output reg signed  [15:0] y_re,
    output reg signed  [15:0] y_im,
    output reg                y_sat
);

  localparam integer PROD_W = 32;
  localparam integer SUM_W = 34;
  localparam integer FRAC_W = 15;
  localparam signed [SUM_W-1:0] HALF = 34'sd16384;
  localparam signed [SUM_W-1:0] MAX_VALUE = 34'sd32767;
  localparam signed [SUM_W-1:0] MIN_VALUE = -34'sd32768;

  // products
  reg signed [PROD_W-1:0] prod_rr_s1;
  reg signed [PROD_W-1:0] prod_ii_s1;
  reg signed [PROD_W-1:0] prod_ri_s1;
  reg signed [PROD_W-1:0] prod_ir_s1;
  reg signed [      15:0] pass_re_s1;
  reg signed [      15:0] pass_im_s1;
  reg                     bypass_s1;

  always @(posedge clk) begin
    prod_rr_s1 <= a_re * b_re;
    prod_ii_s1 <= a_im * b_im;
    prod_ri_s1 <= a_re * b_im;
    prod_ir_s1 <= a_im * b_re;
    pass_re_s1 <= a_re;
    pass_im_s1 <= a_im;
    bypass_s1  <= bypass;
  end

  // sums, rounding, saturation
  wire signed [SUM_W-1:0] wide_rr = {{(SUM_W - PROD_W) {prod_rr_s1[PROD_W-1]}}, prod_rr_s1};
  wire signed [SUM_W-1:0] wide_ii = {{(SUM_W - PROD_W) {prod_ii_s1[PROD_W-1]}}, prod_ii_s1};
  wire signed [SUM_W-1:0] wide_ri = {{(SUM_W - PROD_W) {prod_ri_s1[PROD_W-1]}}, prod_ri_s1};
  wire signed [SUM_W-1:0] wide_ir = {{(SUM_W - PROD_W) {prod_ir_s1[PROD_W-1]}}, prod_ir_s1};
  wire signed [SUM_W-1:0] sum_re = (wide_rr - wide_ii + HALF) >>> FRAC_W;
  wire signed [SUM_W-1:0] sum_im = (wide_ri + wide_ir + HALF) >>> FRAC_W;
  wire                    high_re = sum_re > MAX_VALUE;
  wire                    low_re = sum_re < MIN_VALUE;
  wire                    high_im = sum_im > MAX_VALUE;
  wire                    low_im = sum_im < MIN_VALUE;

  always @(posedge clk) begin
    if (bypass_s1) begin
      y_re  <= pass_re_s1;
      y_im  <= pass_im_s1;
      y_sat <= 1'b0;
    end else begin
      y_re  <= high_re ? 16'sh7fff : low_re ? 16'sh8000 : sum_re[15:0];
      y_im  <= high_im ? 16'sh7fff : low_im ? 16'sh8000 : sum_im[15:0];
      y_sat <= high_re | low_re | high_im | low_im;
    end
  end

endmodule
