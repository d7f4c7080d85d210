// Sequential multiplier for the block setup, one 16 x 16 product per cycle
module mgn_wipe_mul (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        mul_clear,
    input  wire        mul_start,
    input  wire [47:0] mul_a,
    input  wire [47:0] mul_b,
    output wire        mul_done,
    output wire [63:0] mul_product
);

  localparam integer DIGIT_W = 16;
  localparam integer STEP_W = 3;
  localparam [STEP_W-1:0] STEP_LAST = 3'd5;

  reg  [       47:0] mul_a_q;
  reg  [       47:0] mul_b_q;
  reg                mul_run_q;
  reg  [ STEP_W-1:0] mul_step_q;

  reg                mul_valid_s1;
  reg                mul_last_s1;
  reg  [        1:0] mul_shift_s1;
  reg  [DIGIT_W-1:0] mul_digit_a_s1;
  reg  [DIGIT_W-1:0] mul_digit_b_s1;

  reg                mul_valid_s2;
  reg                mul_last_s2;
  reg  [        1:0] mul_shift_s2;
  reg  [       31:0] mul_partial_s2;

  reg  [       63:0] mul_acc_q;
  reg                mul_done_q;

  reg  [        1:0] mul_index_a;
  reg  [        1:0] mul_index_b;
  wire [DIGIT_W-1:0] mul_digit_a;
  wire [DIGIT_W-1:0] mul_digit_b;
  wire [       63:0] mul_partial_wide;

  // digit pair of each step
  // Only the six pairs with i + j <= 2 are summed. That is the exact product
  // when one operand is below 2^16 or both are below 2^32, and the product
  // modulo 2^48 otherwise, which is all the setup needs.
  always @(*) begin
    case (mul_step_q)
      3'd0: begin
        mul_index_a = 2'd0;
        mul_index_b = 2'd0;
      end
      3'd1: begin
        mul_index_a = 2'd0;
        mul_index_b = 2'd1;
      end
      3'd2: begin
        mul_index_a = 2'd1;
        mul_index_b = 2'd0;
      end
      3'd3: begin
        mul_index_a = 2'd0;
        mul_index_b = 2'd2;
      end
      3'd4: begin
        mul_index_a = 2'd1;
        mul_index_b = 2'd1;
      end
      default: begin
        mul_index_a = 2'd2;
        mul_index_b = 2'd0;
      end
    endcase
  end

  assign mul_digit_a = (mul_index_a == 2'd0) ? mul_a_q[15:0] :
                       (mul_index_a == 2'd1) ? mul_a_q[31:16] : mul_a_q[47:32];
  assign mul_digit_b = (mul_index_b == 2'd0) ? mul_b_q[15:0] :
                       (mul_index_b == 2'd1) ? mul_b_q[31:16] : mul_b_q[47:32];

  // step counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_run_q  <= 1'b0;
      mul_step_q <= {STEP_W{1'b0}};
    end else if (mul_clear) begin
      mul_run_q  <= 1'b0;
      mul_step_q <= {STEP_W{1'b0}};
    end else if (mul_start) begin
      mul_run_q  <= 1'b1;
      mul_step_q <= {STEP_W{1'b0}};
    end else if (mul_run_q) begin
      mul_step_q <= mul_step_q + 1'b1;
      if (mul_step_q == STEP_LAST) begin
        mul_run_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (mul_start) begin
      mul_a_q <= mul_a;
      mul_b_q <= mul_b;
    end
  end

  // digit select
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_s1 <= 1'b0;
      mul_last_s1  <= 1'b0;
    end else begin
      mul_valid_s1 <= mul_run_q && !mul_clear;
      mul_last_s1  <= mul_run_q && (mul_step_q == STEP_LAST);
    end
  end

  always @(posedge clk) begin
    mul_shift_s1   <= mul_index_a + mul_index_b;
    mul_digit_a_s1 <= mul_digit_a;
    mul_digit_b_s1 <= mul_digit_b;
  end

  // partial product
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_s2 <= 1'b0;
      mul_last_s2  <= 1'b0;
    end else begin
      mul_valid_s2 <= mul_valid_s1 && !mul_clear;
      mul_last_s2  <= mul_valid_s1 && mul_last_s1 && !mul_clear;
    end
  end

  always @(posedge clk) begin
    mul_shift_s2   <= mul_shift_s1;
    mul_partial_s2 <= mul_digit_a_s1 * mul_digit_b_s1;
  end

  // accumulate
  assign mul_partial_wide = {32'd0, mul_partial_s2} << (DIGIT_W * mul_shift_s2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_acc_q  <= 64'd0;
      mul_done_q <= 1'b0;
    end else begin
      mul_done_q <= mul_valid_s2 && mul_last_s2 && !mul_clear;
      if (mul_start) begin
        mul_acc_q <= 64'd0;
      end else if (mul_valid_s2) begin
        mul_acc_q <= mul_acc_q + mul_partial_wide;
      end
    end
  end

  assign mul_done    = mul_done_q;
  assign mul_product = mul_acc_q;

endmodule
