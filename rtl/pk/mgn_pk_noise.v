// Noise sums of the peak search: the cell count n, S1 and S2. Final-pass
// cells add and zone cells subtract, each cell squared in three 16-bit
// partial products. The wide adders are cut in two, so the high halves add
// one clock after the low halves with the carries kept in between.
module mgn_pk_noise (
    input wire clk,
    input wire rst_n,
    input wire ctl_job_start,
    input wire ctl_job_abort,

    input wire        in_valid,
    input wire        in_sub,
    input wire [31:0] in_value,

    output reg [15:0] noise_cells,
    output reg [47:0] noise_sum,
    output reg [79:0] noise_sumsq
);

  reg noise_valid_1;
  reg noise_sub_1;
  reg [31:0] noise_value_1;
  reg [31:0] square_hh_1;
  reg [31:0] square_hl_1;
  reg [31:0] square_ll_1;
  reg noise_valid_2;
  reg noise_sub_2;
  reg [31:0] noise_value_2;
  reg [63:0] square_2;
  reg sumsq_high_valid;
  reg sumsq_carry;
  reg [39:0] sumsq_high_addend;
  reg sum_carry;
  reg [23:0] sum_high_addend;
  wire [47:0] sum_addend = noise_sub_2 ? ~{16'd0, noise_value_2} : {16'd0, noise_value_2};
  wire [24:0] sum_low = {1'b0, noise_sum[23:0]} + {1'b0, sum_addend[23:0]} + {24'd0, noise_sub_2};
  wire [79:0] sumsq_addend = noise_sub_2 ? ~{16'd0, square_2} : {16'd0, square_2};
  wire [40:0] sumsq_low = {1'b0, noise_sumsq[39:0]} + {1'b0, sumsq_addend[39:0]} +
      {40'd0, noise_sub_2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_valid_1 <= 1'b0;
      noise_valid_2 <= 1'b0;
    end else begin
      noise_valid_1 <= in_valid && !ctl_job_abort;
      noise_valid_2 <= noise_valid_1 && !ctl_job_abort;
    end
  end

  always @(posedge clk) begin
    noise_sub_1   <= in_sub;
    noise_value_1 <= in_value;
    square_hh_1   <= in_value[31:16] * in_value[31:16];
    square_hl_1   <= in_value[31:16] * in_value[15:0];
    square_ll_1   <= in_value[15:0] * in_value[15:0];
    noise_sub_2   <= noise_sub_1;
    noise_value_2 <= noise_value_1;
    square_2      <= {square_hh_1, 32'd0} + {15'd0, square_hl_1, 17'd0} + {32'd0, square_ll_1};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_cells <= 16'd0;
      noise_sum   <= 48'd0;
      noise_sumsq <= 80'd0;
    end else if (ctl_job_start) begin
      noise_cells <= 16'd0;
      noise_sum   <= 48'd0;
      noise_sumsq <= 80'd0;
    end else begin
      // S2 adds its low half with the cell and its high half a cycle later
      if (noise_valid_2) begin
        noise_sumsq[39:0] <= sumsq_low[39:0];
        noise_sum[23:0]   <= sum_low[23:0];
        if (noise_sub_2) begin
          noise_cells <= noise_cells - 16'd1;
        end else begin
          noise_cells <= noise_cells + 16'd1;
        end
      end
      if (sumsq_high_valid) begin
        noise_sumsq[79:40] <= noise_sumsq[79:40] + sumsq_high_addend + {39'd0, sumsq_carry};
        noise_sum[47:24]   <= noise_sum[47:24] + sum_high_addend + {23'd0, sum_carry};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sumsq_high_valid  <= 1'b0;
      sumsq_carry       <= 1'b0;
      sumsq_high_addend <= 40'd0;
      sum_carry         <= 1'b0;
      sum_high_addend   <= 24'd0;
    end else begin
      sumsq_high_valid  <= noise_valid_2 && !ctl_job_start;
      sumsq_carry       <= sumsq_low[40];
      sumsq_high_addend <= sumsq_addend[79:40];
      sum_carry         <= sum_low[24];
      sum_high_addend   <= sum_addend[47:24];
    end
  end

endmodule
