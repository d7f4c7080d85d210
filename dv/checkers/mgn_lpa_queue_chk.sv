// Dump queue order, lost marks and carried JUMP flags, the concurrent twins of the lpa_queue proof

module mgn_lpa_queue_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         in_valid,
    input logic [409:0] in_data,
    input logic         head_valid,
    input logic [409:0] head_data,
    input logic         head_pop,
    input logic         drop,
    input logic [  5:0] level
);

  localparam int ChLsb = 0;
  localparam int LostBit = 409;
  localparam int JumpBit = 18;

  // every accepted dump, as it must leave the queue
  logic [409:0] expected_q[$];
  logic [23:0] dropped_q;
  logic [23:0] jump_dropped_q;
  logic [4:0] channel;
  logic [409:0] marked;

  assign channel = in_data[ChLsb+:5];

  always_comb begin
    marked = in_data;
    marked[LostBit] = in_data[LostBit] || dropped_q[channel];
    marked[JumpBit] = in_data[JumpBit] || jump_dropped_q[channel];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q.delete();
      dropped_q <= '0;
      jump_dropped_q <= '0;
    end else begin
      if (head_valid && head_pop && expected_q.size() != 0) expected_q.pop_front();
      if (in_valid && !drop) expected_q.push_back(marked);
      if (in_valid && drop) dropped_q[channel] <= 1'b1;
      else if (in_valid) dropped_q[channel] <= 1'b0;
      if (in_valid && drop && in_data[JumpBit]) jump_dropped_q[channel] <= 1'b1;
      else if (in_valid && !drop) jump_dropped_q[channel] <= 1'b0;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); offer_taken_or_dropped :
  assert property (drop |-> in_valid && level == 6'd32)
  else $error("mgn_lpa_queue: drop without a dump or below full");

  pop_in_order :
  assert property (head_valid && head_pop |-> expected_q.size() != 0 && head_data == expected_q[0])
  else
    $error(
        "mgn_lpa_queue: dump of channel %0d left out of order or with a wrong lost mark or JUMP flag",
        head_data[ChLsb+:5]
    );

  queue_holds_accepted :
  assert property (32'(level) == expected_q.size())
  else $error("mgn_lpa_queue: level %0d with %0d accepted dumps inside", level, expected_q.size());

endmodule

bind mgn_lpa_queue mgn_lpa_queue_chk u_mgn_lpa_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_data(in_data),
    .head_valid(head_valid),
    .head_data(head_data),
    .head_pop(head_pop),
    .drop(drop),
    .level(level)
);
