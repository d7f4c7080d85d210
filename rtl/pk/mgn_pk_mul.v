// Unsigned shift-add multiplier, one bit of b per clock. The product
// shifts right past an adder only A_W + 1 bits wide, so the short operand
// belongs in a.
module mgn_pk_mul #(
    parameter integer A_W = 16,
    parameter integer B_W = 32
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output reg                busy,
    output wire [A_W+B_W-1:0] product
);

  localparam integer COUNT_W = $clog2(B_W + 1);

  reg [A_W-1:0] multiplicand_q;
  reg [A_W+B_W-1:0] partial_q;
  reg [COUNT_W-1:0] left_q;
  wire [      A_W:0] upper = {1'b0, partial_q[A_W+B_W-1:B_W]} +
      (partial_q[0] ? {1'b0, multiplicand_q} : {(A_W + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy           <= 1'b0;
      multiplicand_q <= {A_W{1'b0}};
      partial_q      <= {(A_W + B_W) {1'b0}};
      left_q         <= {COUNT_W{1'b0}};
    end else if (start) begin
      busy           <= 1'b1;
      multiplicand_q <= a;
      partial_q      <= {{A_W{1'b0}}, b};
      left_q         <= B_W[COUNT_W-1:0];
    end else if (busy) begin
      partial_q <= {upper, partial_q[B_W-1:1]};
      left_q    <= left_q - 1'b1;
      if (left_q == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
        busy <= 1'b0;
      end
    end
  end

  assign product = partial_q;

endmodule
