// Sequential vectoring CORDIC for the discriminators. A start folds the
// vector into the right half plane (so the angle ignores data bits), then
// runs one micro-rotation per cycle and pulses done with the angle in
// 2^-16 cycle and the magnitude scaled by the CORDIC gain.
module mgn_lpa_cordic (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [14:0] x_in,
    input  wire [14:0] y_in,
    output reg         done,
    output wire [15:0] angle,
    output wire [16:0] magnitude
);

  `include "mgn_defs.vh"
  `include "mgn_lpa_defs.vh"

  localparam integer ITER_W = 4;

  reg                            cordic_run_q;
  reg         [      ITER_W-1:0] cordic_iter_q;
  reg signed  [LPA_CORDIC_W-1:0] cordic_x_q;
  reg signed  [LPA_CORDIC_W-1:0] cordic_y_q;
  reg signed  [ LPA_ANGLE_W-1:0] cordic_z_q;

  wire signed [LPA_CORDIC_W-1:0] cordic_x_in;
  wire signed [LPA_CORDIC_W-1:0] cordic_y_in;
  wire signed [LPA_CORDIC_W-1:0] cordic_x_shift;
  wire signed [LPA_CORDIC_W-1:0] cordic_y_shift;
  wire signed [ LPA_ANGLE_W-1:0] cordic_step;
  wire                           cordic_last;

  // angle table, round(atan(2^-i) / 2pi * 65536)
  function [LPA_ANGLE_W-1:0] atan_entry;
    input [ITER_W-1:0] index;
    begin
      case (index)
        4'd0: atan_entry = 16'd8192;
        4'd1: atan_entry = 16'd4836;
        4'd2: atan_entry = 16'd2555;
        4'd3: atan_entry = 16'd1297;
        4'd4: atan_entry = 16'd651;
        4'd5: atan_entry = 16'd326;
        4'd6: atan_entry = 16'd163;
        4'd7: atan_entry = 16'd81;
        4'd8: atan_entry = 16'd41;
        4'd9: atan_entry = 16'd20;
        4'd10: atan_entry = 16'd10;
        4'd11: atan_entry = 16'd5;
        4'd12: atan_entry = 16'd3;
        4'd13: atan_entry = 16'd1;
        default: atan_entry = 16'd0;
      endcase
    end
  endfunction

  assign cordic_x_in = {{(LPA_CORDIC_W - LPA_NORM_W) {x_in[LPA_NORM_W-1]}}, x_in};
  assign cordic_y_in = {{(LPA_CORDIC_W - LPA_NORM_W) {y_in[LPA_NORM_W-1]}}, y_in};
  assign cordic_x_shift = cordic_x_q >>> cordic_iter_q;
  assign cordic_y_shift = cordic_y_q >>> cordic_iter_q;
  assign cordic_step = atan_entry(cordic_iter_q);
  assign cordic_last = (cordic_iter_q == LPA_CORDIC_ITERS[ITER_W-1:0] - 1'b1);

  assign angle = cordic_z_q;
  assign magnitude = cordic_x_q[LPA_MAG_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_run_q  <= 1'b0;
      cordic_iter_q <= {ITER_W{1'b0}};
      cordic_x_q    <= {LPA_CORDIC_W{1'b0}};
      cordic_y_q    <= {LPA_CORDIC_W{1'b0}};
      cordic_z_q    <= {LPA_ANGLE_W{1'b0}};
      done          <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        cordic_iter_q <= {ITER_W{1'b0}};
        cordic_z_q    <= {LPA_ANGLE_W{1'b0}};
        if (x_in == {LPA_NORM_W{1'b0}} && y_in == {LPA_NORM_W{1'b0}}) begin
          // zero vector: angle and magnitude zero
          cordic_x_q   <= {LPA_CORDIC_W{1'b0}};
          cordic_y_q   <= {LPA_CORDIC_W{1'b0}};
          cordic_run_q <= 1'b0;
          done         <= 1'b1;
        end else if (x_in[LPA_NORM_W-1]) begin
          cordic_x_q   <= -cordic_x_in;
          cordic_y_q   <= -cordic_y_in;
          cordic_run_q <= 1'b1;
        end else begin
          cordic_x_q   <= cordic_x_in;
          cordic_y_q   <= cordic_y_in;
          cordic_run_q <= 1'b1;
        end
      end else if (cordic_run_q) begin
        if (!cordic_y_q[LPA_CORDIC_W-1]) begin
          cordic_x_q <= cordic_x_q + cordic_y_shift;
          cordic_y_q <= cordic_y_q - cordic_x_shift;
          cordic_z_q <= cordic_z_q + cordic_step;
        end else begin
          cordic_x_q <= cordic_x_q - cordic_y_shift;
          cordic_y_q <= cordic_y_q + cordic_x_shift;
          cordic_z_q <= cordic_z_q - cordic_step;
        end
        cordic_iter_q <= cordic_iter_q + 1'b1;
        if (cordic_last) begin
          cordic_run_q <= 1'b0;
          done         <= 1'b1;
        end
      end
    end
  end

endmodule
