// Sequential shift-add multiplier for unsigned operands, one multiplier bit
// per cycle, B_W cycles from start to done.
module mgn_lpa_mul #(
    parameter integer A_W = 32,
    parameter integer B_W = 32
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire [    A_W-1:0] a_in,
    input  wire [    B_W-1:0] b_in,
    output reg                done,
    output wire [A_W+B_W-1:0] product
);

  localparam integer COUNT_W = 7;

  reg                mul_run_q;
  reg  [COUNT_W-1:0] mul_count_q;
  reg  [    A_W-1:0] mul_a_q;
  reg  [A_W+B_W-1:0] mul_acc_q;

  wire [      A_W:0] mul_upper;

  // add the multiplicand into the upper half when the low bit is set
  assign mul_upper = mul_acc_q[0] ? ({1'b0, mul_acc_q[A_W+B_W-1:B_W]} + {1'b0, mul_a_q})
                                  : {1'b0, mul_acc_q[A_W+B_W-1:B_W]};
  assign product = mul_acc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_run_q   <= 1'b0;
      mul_count_q <= {COUNT_W{1'b0}};
      mul_a_q     <= {A_W{1'b0}};
      mul_acc_q   <= {(A_W + B_W) {1'b0}};
      done        <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        mul_run_q   <= 1'b1;
        mul_count_q <= B_W[COUNT_W-1:0];
        mul_a_q     <= a_in;
        mul_acc_q   <= {{A_W{1'b0}}, b_in};
      end else if (mul_run_q) begin
        mul_acc_q   <= {mul_upper, mul_acc_q[B_W-1:1]};
        mul_count_q <= mul_count_q - 1'b1;
        if (mul_count_q == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
          mul_run_q <= 1'b0;
          done      <= 1'b1;
        end
      end
    end
  end

endmodule
