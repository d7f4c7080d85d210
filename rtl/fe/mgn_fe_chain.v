// Notch chain of one stream: four notches in cascade after the tap and the
// 8-bit output register. A settings restart drops the samples inside the
// chain at the output, but the notches still take them, so the notch state
// sees every tap sample.
module mgn_fe_chain (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         flush,
    // tap
    input  wire         tap_valid,
    input  wire [  7:0] tap_i,
    input  wire [  7:0] tap_q,
    input  wire [ 47:0] tap_tick,
    input  wire         tap_gap,
    // notch control
    input  wire [  3:0] notch_engage,
    input  wire [  3:0] notch_seed,
    input  wire [127:0] notch_seed_freq,
    input  wire         notch_freeze,
    input  wire [  3:0] notch_shift,
    input  wire [  4:0] notch_step,
    output wire [127:0] notch_freq,
    // stream output
    output reg          out_valid,
    output reg  [  7:0] out_i,
    output reg  [  7:0] out_q,
    output reg  [ 47:0] out_tick,
    output reg          out_gap
);

  `include "mgn_defs.vh"

  localparam integer SIDE_W = MGN_TICK_W + 1;
  localparam integer DATA_W = 16;
  localparam integer INPUT_SHIFT = 6;

  wire [MGN_NOTCHES:0] link_valid;
  wire [MGN_NOTCHES:0] link_keep;
  wire [   SIDE_W-1:0] link_side  [0:MGN_NOTCHES];
  wire [   DATA_W-1:0] link_i     [0:MGN_NOTCHES];
  wire [   DATA_W-1:0] link_q     [0:MGN_NOTCHES];

  // chain input, 64 times the tap sample
  assign link_valid[0] = tap_valid;
  assign link_keep[0]  = 1'b1;
  assign link_side[0]  = {tap_gap, tap_tick};
  assign link_i[0]     = {{(DATA_W - 8 - INPUT_SHIFT) {tap_i[7]}}, tap_i, {INPUT_SHIFT{1'b0}}};
  assign link_q[0]     = {{(DATA_W - 8 - INPUT_SHIFT) {tap_q[7]}}, tap_q, {INPUT_SHIFT{1'b0}}};

  genvar notch;
  generate
    for (notch = 0; notch < MGN_NOTCHES; notch = notch + 1) begin : g_notch
      mgn_fe_notch #(
          .SIDE_W(SIDE_W)
      ) u_notch (
          .clk      (clk),
          .rst_n    (rst_n),
          .engage   (notch_engage[notch]),
          .seed     (notch_seed[notch]),
          .seed_freq(notch_seed_freq[32*notch+:32]),
          .freeze   (notch_freeze),
          .shift    (notch_shift),
          .step     (notch_step),
          .flush    (flush),
          .freq     (notch_freq[32*notch+:32]),
          .in_valid (link_valid[notch]),
          .in_keep  (link_keep[notch]),
          .in_gap   (link_side[notch][SIDE_W-1]),
          .in_side  (link_side[notch]),
          .in_i     (link_i[notch]),
          .in_q     (link_q[notch]),
          .out_valid(link_valid[notch+1]),
          .out_keep (link_keep[notch+1]),
          .out_side (link_side[notch+1]),
          .out_i    (link_i[notch+1]),
          .out_q    (link_q[notch+1])
      );
    end
  endgenerate

  // output rounding
  function [7:0] round_sat8(input [DATA_W-1:0] value);
    reg signed [DATA_W:0] rounded;
    begin
      rounded = ($signed({value[DATA_W-1], value}) + 17'sd32) >>> INPUT_SHIFT;
      if (rounded > 17'sd127) round_sat8 = 8'h7f;
      else if (rounded < -17'sd128) round_sat8 = 8'h80;
      else round_sat8 = rounded[7:0];
    end
  endfunction

  wire chain_take = link_valid[MGN_NOTCHES] && link_keep[MGN_NOTCHES] && !flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_gap   <= 1'b0;
      out_i     <= 8'd0;
      out_q     <= 8'd0;
      out_tick  <= {MGN_TICK_W{1'b0}};
    end else begin
      out_valid <= chain_take;
      out_gap   <= chain_take && link_side[MGN_NOTCHES][SIDE_W-1];
      if (chain_take) begin
        out_i    <= round_sat8(link_i[MGN_NOTCHES]);
        out_q    <= round_sat8(link_q[MGN_NOTCHES]);
        out_tick <= link_side[MGN_NOTCHES][MGN_TICK_W-1:0];
      end
    end
  end

endmodule
