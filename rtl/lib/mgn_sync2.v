// Two-flop synchronizer
module mgn_sync2 #(
    parameter integer WIDTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  reg [WIDTH-1:0] sync_meta_q;
  reg [WIDTH-1:0] sync_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q <= {WIDTH{1'b0}};
      sync_out_q  <= {WIDTH{1'b0}};
    end else begin
      sync_meta_q <= d;
      sync_out_q  <= sync_meta_q;
    end
  end

  assign q = sync_out_q;

endmodule
