// PSNR in Q8.8 dB from num = n*peak - S1 and den = n*S2 - S1^2, with
// 10*log10(num / sqrt(den)) taken as (2*log2(num) - log2(den)) * 10*log10(2)/2.
module mgn_pk_psnr (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire        peak_present,
    input  wire [48:0] num,
    input  wire [95:0] den,
    output reg         done,
    output reg  [15:0] psnr
);

  localparam [12:0] DB_SCALE = 13'd6165;
  localparam [15:0] PSNR_MIN = 16'h8000;
  localparam [15:0] PSNR_MAX = 16'h7FFF;

  function [6:0] leading_one(input [95:0] value);
    integer bit_index;
    begin
      leading_one = 7'd0;
      for (bit_index = 0; bit_index < 96; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_one = bit_index[6:0];
        end
      end
    end
  endfunction

  // stage 1: leading ones and special cases
  reg         valid_1;
  reg         low_1;
  reg         high_1;
  reg  [95:0] num_1;
  reg  [95:0] den_1;
  reg  [ 6:0] num_msb_1;
  reg  [ 6:0] den_msb_1;

  wire        num_positive = !num[48] && num[47:0] != 48'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
    end else begin
      valid_1 <= start;
    end
  end

  always @(posedge clk) begin
    low_1     <= !peak_present || !num_positive;
    high_1    <= den == 96'd0;
    num_1     <= {48'd0, num[47:0]};
    den_1     <= den;
    num_msb_1 <= leading_one({48'd0, num[47:0]});
    den_msb_1 <= leading_one(den);
  end

  // stage 2: table index below the leading one, log2 in Q7.12
  wire [95:0] num_norm = num_1 << (7'd95 - num_msb_1);
  wire [95:0] den_norm = den_1 << (7'd95 - den_msb_1);
  wire [11:0] num_fraction;
  wire [11:0] den_fraction;

  mgn_pk_log2_rom u_num_rom (
      .index(num_norm[94:87]),
      .value(num_fraction)
  );

  mgn_pk_log2_rom u_den_rom (
      .index(den_norm[94:87]),
      .value(den_fraction)
  );

  reg        valid_2;
  reg        low_2;
  reg        high_2;
  reg [18:0] num_log_2;
  reg [18:0] den_log_2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_2 <= 1'b0;
    end else begin
      valid_2 <= valid_1;
    end
  end

  always @(posedge clk) begin
    low_2     <= low_1;
    high_2    <= high_1;
    num_log_2 <= {num_msb_1, num_fraction};
    den_log_2 <= {den_msb_1, den_fraction};
  end

  // stage 3: log2 of the squared ratio
  reg               valid_3;
  reg               low_3;
  reg               high_3;
  reg signed [21:0] log_ratio;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_3 <= 1'b0;
    end else begin
      valid_3 <= valid_2;
    end
  end

  always @(posedge clk) begin
    low_3     <= low_2;
    high_3    <= high_2;
    log_ratio <= $signed({2'b00, num_log_2, 1'b0}) - $signed({3'b000, den_log_2});
  end

  // stage 4: scale to dB
  wire signed [35:0] scaled = log_ratio * $signed({1'b0, DB_SCALE}) + 36'sd32768;
  wire signed [19:0] rounded = scaled[35:16];

  wire unused_bits = ^{num_norm[95], num_norm[86:0], den_norm[95], den_norm[86:0], scaled[15:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
      psnr <= 16'd0;
    end else begin
      done <= valid_3;
      if (valid_3) begin
        if (low_3) begin
          psnr <= PSNR_MIN;
        end else if (high_3) begin
          psnr <= PSNR_MAX;
        end else if (rounded > 20'sd32767) begin
          psnr <= PSNR_MAX;
        end else if (rounded < -20'sd32768) begin
          psnr <= PSNR_MIN;
        end else begin
          psnr <= rounded[15:0];
        end
      end
    end
  end

endmodule
