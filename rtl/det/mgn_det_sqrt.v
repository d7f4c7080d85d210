// Pipelined integer square root, floor(sqrt(x)) of a 64-bit value
module mgn_det_sqrt #(
    parameter integer TAG_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush,
    input  wire             in_valid,
    input  wire [     63:0] in_value,
    input  wire [TAG_W-1:0] in_tag,
    output wire             out_valid,
    output wire [     31:0] out_root,
    output wire [TAG_W-1:0] out_tag
);

  // One result bit per stage. The remainder never exceeds twice the root,
  // so 34 bits carry it and the trial subtract stays short.
  localparam integer STAGES = 32;

  reg [      33:0] rem_q     [0:STAGES-1];
  reg [      31:0] root_q    [0:STAGES-1];
  reg [      63:0] radicand_q[0:STAGES-1];
  reg [ TAG_W-1:0] tag_q     [0:STAGES-1];
  reg [STAGES-1:0] valid_q;

  // {root, remainder} after taking the next two radicand bits
  function [65:0] step(input [31:0] rem, input [31:0] root, input [1:0] pair);
    reg [33:0] widened;
    reg [33:0] trial;
    begin
      widened = {rem, pair};
      trial   = {root, 2'b01};
      if (widened >= trial) begin
        step = {root[30:0], 1'b1, widened - trial};
      end else begin
        step = {root[30:0], 1'b0, widened};
      end
    end
  endfunction

  reg [65:0] next_step[0:STAGES-1];

  integer stage;
  always @(*) begin
    next_step[0] = step(32'd0, 32'd0, in_value[63:62]);
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      next_step[stage] = step(rem_q[stage-1][31:0], root_q[stage-1], radicand_q[stage-1][63:62]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {STAGES{1'b0}};
    end else begin
      valid_q <= flush ? {STAGES{1'b0}} : {valid_q[STAGES-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    rem_q[0]      <= next_step[0][33:0];
    root_q[0]     <= next_step[0][65:34];
    radicand_q[0] <= {in_value[61:0], 2'b00};
    tag_q[0]      <= in_tag;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      rem_q[stage]      <= next_step[stage][33:0];
      root_q[stage]     <= next_step[stage][65:34];
      radicand_q[stage] <= {radicand_q[stage-1][61:0], 2'b00};
      tag_q[stage]      <= tag_q[stage-1];
    end
  end

  wire unused_remainder = ^{rem_q[STAGES-1], radicand_q[STAGES-1]};

  assign out_valid = valid_q[STAGES-1];
  assign out_root  = root_q[STAGES-1];
  assign out_tag   = tag_q[STAGES-1];

endmodule
