// Zero-padded DFT across branches or lags, with the largest bin power.
// We take one complex term x(j) W(j k step) per cycle, k outer and j inner,
// add the terms of a bin exactly, round the bin by 2^-18 to 32 bits and
// square it. The 32 x 16 and 32 x 32 products are split into 16-bit
// partial products so that no stage holds more than one multiply and an add.
module mgn_gpc_dft (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire          start,
    input wire [   4:0] in_count,
    input wire          half_size,
    input wire [1215:0] in_data,

    output reg        done,
    output reg [63:0] max_power,
    output reg [ 4:0] max_bin,
    output reg        clipped
);

  `include "mgn_gpc_defs.vh"

  // twiddles C(n), S(n) for n = 0 .. 8; the rest by symmetry
  function [15:0] quarter_cos(input [3:0] n);
    begin
      case (n)
        4'd0: quarter_cos = 16'd16384;
        4'd1: quarter_cos = 16'd16069;
        4'd2: quarter_cos = 16'd15137;
        4'd3: quarter_cos = 16'd13623;
        4'd4: quarter_cos = 16'd11585;
        4'd5: quarter_cos = 16'd9102;
        4'd6: quarter_cos = 16'd6270;
        4'd7: quarter_cos = 16'd3196;
        default: quarter_cos = 16'd0;
      endcase
    end
  endfunction

  // cos(2 pi n / 32) x 16384
  function [15:0] twiddle_cos(input [4:0] n);
    reg [4:0] folded;
    begin
      folded = n[4] ? 5'd0 - n : n;
      if (!folded[4] && folded[3:0] <= 4'd8) begin
        twiddle_cos = quarter_cos(folded[3:0]);
      end else begin
        twiddle_cos = 16'd0 - quarter_cos(4'd0 - folded[3:0]);
      end
    end
  endfunction

  // sin(2 pi n / 32) x 16384 = cos(2 pi (n - 8) / 32)
  function [15:0] twiddle_sin(input [4:0] n);
    begin
      twiddle_sin = twiddle_cos(n - 5'd8);
    end
  endfunction

  // term sequencing
  reg        running;
  reg  [4:0] bin;
  reg  [4:0] index;
  reg  [4:0] angle;
  reg  [4:0] bin_last;
  reg  [4:0] count_last;
  reg  [4:0] bin_step;

  wire       term_last = index == count_last;
  wire       bin_final = bin == bin_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running    <= 1'b0;
      bin        <= 5'd0;
      index      <= 5'd0;
      angle      <= 5'd0;
      bin_last   <= 5'd0;
      count_last <= 5'd0;
      bin_step   <= 5'd0;
    end else if (flush) begin
      running <= 1'b0;
    end else if (start) begin
      running    <= 1'b1;
      bin        <= 5'd0;
      index      <= 5'd0;
      angle      <= 5'd0;
      bin_last   <= half_size ? 5'd15 : 5'd31;
      count_last <= in_count - 5'd1;
      bin_step   <= half_size ? 5'd2 : 5'd1;
    end else if (running) begin
      if (term_last) begin
        index <= 5'd0;
        angle <= 5'd0;
        bin   <= bin + 5'd1;
        if (bin_final) begin
          running <= 1'b0;
        end
      end else begin
        index <= index + 5'd1;
        angle <= angle + bin * bin_step;
      end
    end
  end

  // stage 1: operands, padded to 32 entries so that every index is in range
  wire       [2047:0] in_padded = {832'd0, in_data};

  reg                 op_valid;
  reg                 op_first;
  reg                 op_last;
  reg        [   4:0] op_bin;
  reg signed [  31:0] op_re;
  reg signed [  31:0] op_im;
  reg signed [  15:0] op_cos;
  reg signed [  15:0] op_sin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= running && !flush;
    end
  end

  always @(posedge clk) begin
    op_first <= index == 5'd0;
    op_last  <= term_last;
    op_bin   <= bin;
    op_re    <= in_padded[64*index+:32];
    op_im    <= in_padded[64*index+32+:32];
    op_cos   <= twiddle_cos(angle);
    op_sin   <= twiddle_sin(angle);
  end

  // stage 2: partial products, x = high x 2^16 + low
  reg                part_valid;
  reg                part_first;
  reg                part_last;
  reg         [ 4:0] part_bin;
  reg signed  [31:0] part_re_cos_hi;
  reg signed  [32:0] part_re_cos_lo;
  reg signed  [31:0] part_im_sin_hi;
  reg signed  [32:0] part_im_sin_lo;
  reg signed  [31:0] part_im_cos_hi;
  reg signed  [32:0] part_im_cos_lo;
  reg signed  [31:0] part_re_sin_hi;
  reg signed  [32:0] part_re_sin_lo;

  wire signed [15:0] re_hi = op_re[31:16];
  wire signed [16:0] re_lo = {1'b0, op_re[15:0]};
  wire signed [15:0] im_hi = op_im[31:16];
  wire signed [16:0] im_lo = {1'b0, op_im[15:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid <= 1'b0;
    end else begin
      part_valid <= op_valid && !flush;
    end
  end

  always @(posedge clk) begin
    part_first     <= op_first;
    part_last      <= op_last;
    part_bin       <= op_bin;
    part_re_cos_hi <= re_hi * op_cos;
    part_re_cos_lo <= re_lo * op_cos;
    part_im_sin_hi <= im_hi * op_sin;
    part_im_sin_lo <= im_lo * op_sin;
    part_im_cos_hi <= im_hi * op_cos;
    part_im_cos_lo <= im_lo * op_cos;
    part_re_sin_hi <= re_hi * op_sin;
    part_re_sin_lo <= re_lo * op_sin;
  end

  // stage 3: whole products
  reg               prod_valid;
  reg               prod_first;
  reg               prod_last;
  reg        [ 4:0] prod_bin;
  reg signed [47:0] prod_re_cos;
  reg signed [47:0] prod_im_sin;
  reg signed [47:0] prod_im_cos;
  reg signed [47:0] prod_re_sin;

  function signed [47:0] join_parts(input signed [31:0] high, input signed [32:0] low);
    begin
      join_parts = ({{16{high[31]}}, high} <<< 16) + {{15{low[32]}}, low};
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid <= 1'b0;
    end else begin
      prod_valid <= part_valid && !flush;
    end
  end

  always @(posedge clk) begin
    prod_first  <= part_first;
    prod_last   <= part_last;
    prod_bin    <= part_bin;
    prod_re_cos <= join_parts(part_re_cos_hi, part_re_cos_lo);
    prod_im_sin <= join_parts(part_im_sin_hi, part_im_sin_lo);
    prod_im_cos <= join_parts(part_im_cos_hi, part_im_cos_lo);
    prod_re_sin <= join_parts(part_re_sin_hi, part_re_sin_lo);
  end

  // stage 4: complex term x W = (xr C + xi S) + i (xi C - xr S)
  reg               term_valid;
  reg               term_first;
  reg               term_last_q;
  reg        [ 4:0] term_bin;
  reg signed [48:0] term_re;
  reg signed [48:0] term_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= prod_valid && !flush;
    end
  end

  always @(posedge clk) begin
    term_first  <= prod_first;
    term_last_q <= prod_last;
    term_bin    <= prod_bin;
    term_re     <= {prod_re_cos[47], prod_re_cos} + {prod_im_sin[47], prod_im_sin};
    term_im     <= {prod_im_cos[47], prod_im_cos} - {prod_re_sin[47], prod_re_sin};
  end

  // stage 5: bin sums
  reg signed  [53:0] acc_re;
  reg signed  [53:0] acc_im;
  reg                sum_valid;
  reg         [ 4:0] sum_bin;
  reg signed  [53:0] sum_re;
  reg signed  [53:0] sum_im;

  wire signed [53:0] next_re = (term_first ? 54'sd0 : acc_re) + {{5{term_re[48]}}, term_re};
  wire signed [53:0] next_im = (term_first ? 54'sd0 : acc_im) + {{5{term_im[48]}}, term_im};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= term_valid && term_last_q && !flush;
    end
  end

  always @(posedge clk) begin
    if (term_valid) begin
      acc_re <= next_re;
      acc_im <= next_im;
    end
    sum_bin <= term_bin;
    sum_re  <= next_re;
    sum_im  <= next_im;
  end

  // stage 6: round by 2^-18 and clip to 32 bits
  localparam signed [53:0] ROUND_HALF = 54'sd1 <<< (GPC_DFT_SHIFT - 1);

  wire signed [53:0] shifted_re = (sum_re + ROUND_HALF) >>> GPC_DFT_SHIFT;
  wire signed [53:0] shifted_im = (sum_im + ROUND_HALF) >>> GPC_DFT_SHIFT;
  wire               re_fits = shifted_re[53:31] == {23{shifted_re[31]}};
  wire               im_fits = shifted_im[53:31] == {23{shifted_im[31]}};

  reg                bin_valid;
  reg         [ 4:0] bin_index;
  reg signed  [31:0] bin_re;
  reg signed  [31:0] bin_im;
  reg                bin_clip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_valid <= 1'b0;
    end else begin
      bin_valid <= sum_valid && !flush;
    end
  end

  always @(posedge clk) begin
    bin_index <= sum_bin;
    bin_re    <= re_fits ? shifted_re[31:0] : (shifted_re[53] ? 32'h8000_0000 : 32'h7FFF_FFFF);
    bin_im    <= im_fits ? shifted_im[31:0] : (shifted_im[53] ? 32'h8000_0000 : 32'h7FFF_FFFF);
    bin_clip  <= !re_fits || !im_fits;
  end

  // stage 7: square partials, u = high x 2^16 + low
  wire signed [15:0] bre_hi = bin_re[31:16];
  wire signed [16:0] bre_lo = {1'b0, bin_re[15:0]};
  wire signed [15:0] bim_hi = bin_im[31:16];
  wire signed [16:0] bim_lo = {1'b0, bin_im[15:0]};

  reg                sq_valid;
  reg         [ 4:0] sq_index;
  reg signed  [31:0] sq_re_hh;
  reg signed  [32:0] sq_re_hl;
  reg signed  [33:0] sq_re_ll;
  reg signed  [31:0] sq_im_hh;
  reg signed  [32:0] sq_im_hl;
  reg signed  [33:0] sq_im_ll;
  reg                sq_clip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid <= 1'b0;
    end else begin
      sq_valid <= bin_valid && !flush;
    end
  end

  always @(posedge clk) begin
    sq_index <= bin_index;
    sq_re_hh <= bre_hi * bre_hi;
    sq_re_hl <= bre_hi * bre_lo;
    sq_re_ll <= bre_lo * bre_lo;
    sq_im_hh <= bim_hi * bim_hi;
    sq_im_hl <= bim_hi * bim_lo;
    sq_im_ll <= bim_lo * bim_lo;
    sq_clip  <= bin_clip;
  end

  // stage 8: squares
  function [63:0] join_square(input signed [31:0] hh, input signed [32:0] hl,
                              input signed [33:0] ll);
    // modulo 2^64 is exact here, because the square is below 2^63
    begin
      join_square = ({{32{hh[31]}}, hh} << 32) + ({{31{hl[32]}}, hl} << 17) + {{30{ll[33]}}, ll};
    end
  endfunction

  reg        pw_valid;
  reg [ 4:0] pw_index;
  reg [63:0] pw_re;
  reg [63:0] pw_im;
  reg        pw_clip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pw_valid <= 1'b0;
    end else begin
      pw_valid <= sq_valid && !flush;
    end
  end

  always @(posedge clk) begin
    pw_index <= sq_index;
    pw_re    <= join_square(sq_re_hh, sq_re_hl, sq_re_ll);
    pw_im    <= join_square(sq_im_hh, sq_im_hl, sq_im_ll);
    pw_clip  <= sq_clip;
  end

  // stage 9: power
  reg        power_valid;
  reg [ 4:0] power_index;
  reg [63:0] power;
  reg        power_clip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_valid <= 1'b0;
    end else begin
      power_valid <= pw_valid && !flush;
    end
  end

  always @(posedge clk) begin
    power_index <= pw_index;
    power       <= pw_re + pw_im;
    power_clip  <= pw_clip;
  end

  // stage 10: largest bin, first one on a tie
  wire power_last = power_index == bin_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done      <= 1'b0;
      max_power <= 64'd0;
      max_bin   <= 5'd0;
      clipped   <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        clipped <= 1'b0;
      end else if (power_valid && !flush) begin
        if (power_index == 5'd0 || power > max_power) begin
          max_power <= power;
          max_bin   <= power_index;
        end
        if (power_clip) begin
          clipped <= 1'b1;
        end
        if (power_last) begin
          done <= 1'b1;
        end
      end
    end
  end

endmodule
