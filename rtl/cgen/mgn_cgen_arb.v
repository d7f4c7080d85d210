// Round-robin arbiter of the code memory. Every cycle it grants one of the
// waiting requesters, searching from the one after the last grant, so a
// request that is held until its grant waits at most REQS - 1 cycles.

module mgn_cgen_arb #(
    parameter integer REQS  = 10,
    parameter integer PTR_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [ REQS-1:0] req,
    output reg  [ REQS-1:0] gnt,
    output wire             gnt_any
);

  reg     [PTR_W-1:0] arb_next_q;
  reg     [  PTR_W:0] arb_sum;
  reg     [PTR_W-1:0] arb_pick;
  reg     [PTR_W-1:0] gnt_index;
  reg                 arb_found;
  integer             offset;

  // first requester at or after the pointer
  always @(*) begin
    gnt       = {REQS{1'b0}};
    gnt_index = {PTR_W{1'b0}};
    arb_found = 1'b0;
    for (offset = 0; offset < REQS; offset = offset + 1) begin
      arb_sum = {1'b0, arb_next_q} + offset[PTR_W:0];
      if (arb_sum >= REQS[PTR_W:0]) begin
        arb_sum = arb_sum - REQS[PTR_W:0];
      end
      arb_pick = arb_sum[PTR_W-1:0];
      if (!arb_found && req[arb_pick]) begin
        arb_found       = 1'b1;
        gnt_index     = arb_pick;
        gnt[arb_pick] = 1'b1;
      end
    end
  end

  assign gnt_any = arb_found;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_next_q <= {PTR_W{1'b0}};
    end else if (arb_found) begin
      arb_next_q <= (gnt_index == REQS[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : gnt_index + 1'b1;
    end
  end

endmodule
