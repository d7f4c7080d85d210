// Carrier wipe of one lane: sample times exp(-j 2 pi theta), scaled back to
// ten bits. Three register stages: table, products, rounding.

module mgn_trk_wipe (
    input  wire              clk,
    input  wire              rst_n,
    input  wire signed [7:0] wipe_i_s1,
    input  wire signed [7:0] wipe_q_s1,
    input  wire        [5:0] wipe_index_s1,
    output wire signed [9:0] wipe_i_s4,
    output wire signed [9:0] wipe_q_s4
);

  `include "mgn_defs.vh"
  `include "mgn_trk_defs.vh"

  localparam integer QUARTER = 16;
  localparam integer ROUND_SHIFT = 7;

  // table
  wire signed [TRK_SIN_W-1:0] table_sin;
  wire signed [TRK_SIN_W-1:0] table_cos;
  wire [TRK_SIN_INDEX_W-1:0] cos_index = wipe_index_s1 + QUARTER[TRK_SIN_INDEX_W-1:0];

  mgn_trk_sin u_sin (
      .sin_index(wipe_index_s1),
      .sin_value(table_sin)
  );

  mgn_trk_sin u_cos (
      .sin_index(cos_index),
      .sin_value(table_cos)
  );

  reg signed [MGN_SAMPLE_W-1:0] wipe_i_s2;
  reg signed [MGN_SAMPLE_W-1:0] wipe_q_s2;
  reg signed [TRK_SIN_W-1:0] wipe_sin_s2;
  reg signed [TRK_SIN_W-1:0] wipe_cos_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_i_s2   <= {MGN_SAMPLE_W{1'b0}};
      wipe_q_s2   <= {MGN_SAMPLE_W{1'b0}};
      wipe_sin_s2 <= {TRK_SIN_W{1'b0}};
      wipe_cos_s2 <= {TRK_SIN_W{1'b0}};
    end else begin
      wipe_i_s2   <= wipe_i_s1;
      wipe_q_s2   <= wipe_q_s1;
      wipe_sin_s2 <= table_sin;
      wipe_cos_s2 <= table_cos;
    end
  end

  // products
  wire signed [TRK_PROD_W-1:0] prod_i_cos = wipe_i_s2 * wipe_cos_s2;
  wire signed [TRK_PROD_W-1:0] prod_q_sin = wipe_q_s2 * wipe_sin_s2;
  wire signed [TRK_PROD_W-1:0] prod_q_cos = wipe_q_s2 * wipe_cos_s2;
  wire signed [TRK_PROD_W-1:0] prod_i_sin = wipe_i_s2 * wipe_sin_s2;

  reg signed  [TRK_PROD_W-1:0] wipe_u_i_s3;
  reg signed  [TRK_PROD_W-1:0] wipe_u_q_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_u_i_s3 <= {TRK_PROD_W{1'b0}};
      wipe_u_q_s3 <= {TRK_PROD_W{1'b0}};
    end else begin
      wipe_u_i_s3 <= prod_i_cos + prod_q_sin;
      wipe_u_q_s3 <= prod_q_cos - prod_i_sin;
    end
  end

  // rounding
  wire signed [TRK_PROD_W:0] round_i = {wipe_u_i_s3[TRK_PROD_W-1], wipe_u_i_s3} + 17'sd64;
  wire signed [TRK_PROD_W:0] round_q = {wipe_u_q_s3[TRK_PROD_W-1], wipe_u_q_s3} + 17'sd64;

  wire unused_fraction = ^{round_i[ROUND_SHIFT-1:0], round_q[ROUND_SHIFT-1:0]};

  reg signed [TRK_WIPED_W-1:0] wipe_w_i_s4;
  reg signed [TRK_WIPED_W-1:0] wipe_w_q_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_w_i_s4 <= {TRK_WIPED_W{1'b0}};
      wipe_w_q_s4 <= {TRK_WIPED_W{1'b0}};
    end else begin
      wipe_w_i_s4 <= round_i[ROUND_SHIFT+TRK_WIPED_W-1:ROUND_SHIFT];
      wipe_w_q_s4 <= round_q[ROUND_SHIFT+TRK_WIPED_W-1:ROUND_SHIFT];
    end
  end

  assign wipe_i_s4 = wipe_w_i_s4;
  assign wipe_q_s4 = wipe_w_q_s4;

endmodule
