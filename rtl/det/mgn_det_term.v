// Detector term of one cell and its new sum. The term is y itself in
// coherent mode, |y|^2 in PCND and y x conj(v) in PCDD. It is registered,
// scaled to the reference exponent by amounts that arrive one clock after y,
// and registered again, so the term is ready three clocks after y. The new
// sum is formed from the old one at that point without a further register.
module mgn_det_term (
    input wire clk,

    input wire [1:0] cfg_mode,

    // sample y and previous output v
    input wire [15:0] in_re,
    input wire [15:0] in_im,
    input wire [15:0] prev_re,
    input wire [15:0] prev_im,

    // scaling one clock after y
    input wire [7:0] left_amount,
    input wire [7:0] right_amount,

    // old sum three clocks after y
    input wire [31:0] sum_re,
    input wire [31:0] sum_im,
    input wire        sum_zero,
    input wire        sum_first,

    output reg [31:0] new_re,
    output reg [31:0] new_im,
    output reg        new_clip
);

  localparam [1:0] MODE_COH = 2'd0;
  localparam [1:0] MODE_PCND = 2'd1;

  wire is_pcnd = cfg_mode == MODE_PCND;
  wire is_coh = cfg_mode == MODE_COH;

  // product
  reg signed [15:0] yr, yi, vr, vi;
  reg signed [33:0] pr, pi;

  always @(*) begin
    yr = in_re;
    yi = in_im;
    vr = is_pcnd ? yr : prev_re;
    vi = is_pcnd ? yi : prev_im;
    pr = yr * vr + yi * vi;
    pi = yi * vr - yr * vi;
  end

  reg [33:0] scaled_re_q;
  reg [33:0] scaled_im_q;

  always @(posedge clk) begin
    if (is_coh) begin
      scaled_re_q <= {{18{in_re[15]}}, in_re};
      scaled_im_q <= {{18{in_im[15]}}, in_im};
    end else begin
      scaled_re_q <= pr;
      scaled_im_q <= pi;
    end
  end

  // scale to the reference exponent
  wire [31:0] term_re;
  wire [31:0] term_im;
  wire        term_re_clip;
  wire        term_im_clip;

  mgn_det_shift #(
      .STAGED(1)
  ) u_shift_re (
      .clk         (clk),
      .value       (scaled_re_q),
      .left_amount (left_amount),
      .right_amount(right_amount),
      .out_unsigned(is_pcnd),
      .result      (term_re),
      .clipped     (term_re_clip)
  );

  mgn_det_shift #(
      .STAGED(1)
  ) u_shift_im (
      .clk         (clk),
      .value       (scaled_im_q),
      .left_amount (left_amount),
      .right_amount(right_amount),
      .out_unsigned(1'b0),
      .result      (term_im),
      .clipped     (term_im_clip)
  );

  reg [31:0] term_re_q;
  reg [31:0] term_im_q;
  reg        term_clip_q;

  always @(posedge clk) begin
    term_re_q   <= term_re;
    term_im_q   <= term_im;
    term_clip_q <= term_re_clip || (term_im_clip && !is_pcnd);
  end

  // new sum
  wire signed [32:0] wide_re = $signed({sum_re[31], sum_re}) + $signed({term_re_q[31], term_re_q});
  wire signed [32:0] wide_im = $signed({sum_im[31], sum_im}) + $signed({term_im_q[31], term_im_q});
  wire        [32:0] wide_unsigned = {1'b0, sum_re} + {1'b0, term_re_q};
  wire               over_re = wide_re > $signed(33'h0_7FFF_FFFF);
  wire               under_re = wide_re < $signed(33'h1_8000_0000);
  wire               over_im = wide_im > $signed(33'h0_7FFF_FFFF);
  wire               under_im = wide_im < $signed(33'h1_8000_0000);

  always @(*) begin
    if (sum_zero) begin
      new_re   = 32'd0;
      new_im   = 32'd0;
      new_clip = 1'b0;
    end else if (sum_first) begin
      new_re   = term_re_q;
      new_im   = term_im_q;
      new_clip = term_clip_q;
    end else if (is_pcnd) begin
      new_re   = wide_unsigned[32] ? 32'hFFFF_FFFF : wide_unsigned[31:0];
      new_im   = sum_im;
      new_clip = term_clip_q || wide_unsigned[32];
    end else begin
      new_re   = over_re ? 32'h7FFF_FFFF : (under_re ? 32'h8000_0000 : wide_re[31:0]);
      new_im   = over_im ? 32'h7FFF_FFFF : (under_im ? 32'h8000_0000 : wide_im[31:0]);
      new_clip = term_clip_q || over_re || under_re || over_im || under_im;
    end
  end

endmodule
