// Scale by 2^left or 2^-right with round half up, then clip to OUT_W bits.
// The caller clamps the amounts: left to OUT_W, right to IN_W + 1, one of
// them zero. With STAGED set, a register splits the shifters from the
// rounding add and the clip, and the result follows one clock later.
module mgn_det_shift #(
    parameter integer IN_W   = 34,
    parameter integer OUT_W  = 32,
    parameter integer STAGED = 0
) (
    input  wire                    clk,
    input  wire signed [ IN_W-1:0] value,
    input  wire        [      7:0] left_amount,
    input  wire        [      7:0] right_amount,
    input  wire                    out_unsigned,
    output reg         [OUT_W-1:0] result,
    output reg                     clipped
);

  localparam [7:0] LEFT_MAX = OUT_W[7:0];
  localparam integer WIDE_W = IN_W + OUT_W + 1;
  localparam integer ROUND_W = IN_W + 2;

  // shifters
  reg signed [ROUND_W-1:0] halved;
  reg signed [ WIDE_W-1:0] widened;
  reg signed [   IN_W-1:0] headroom;
  reg                      right_path;
  reg                      left_full;

  always @(*) begin
    // right: shift by one less, the rounding one is added after
    halved = {{(ROUND_W - IN_W) {value[IN_W-1]}}, value};
    halved = halved >>> (right_amount - 8'd1);

    // left: the value must fit in the bits the shift leaves
    widened = {{(WIDE_W - IN_W) {value[IN_W-1]}}, value};
    widened = widened <<< left_amount;
    headroom   = out_unsigned ? value >>> (OUT_W[7:0] - left_amount) :
        value >>> (OUT_W[7:0] - 8'd1 - left_amount);
    right_path = right_amount != 8'd0;
    left_full = left_amount == LEFT_MAX;
  end

  reg signed [ROUND_W-1:0] halved_q;
  reg signed [  OUT_W-1:0] widened_q;
  reg        [   IN_W-1:0] headroom_q;
  reg                      right_path_q;
  reg                      left_full_q;
  reg                      negative_q;
  reg                      nonzero_q;
  reg                      unsigned_q;

  generate
    if (STAGED != 0) begin : g_staged
      always @(posedge clk) begin
        halved_q     <= halved;
        widened_q    <= widened[OUT_W-1:0];
        headroom_q   <= headroom;
        right_path_q <= right_path;
        left_full_q  <= left_full;
        negative_q   <= value[IN_W-1];
        nonzero_q    <= value != {IN_W{1'b0}};
        unsigned_q   <= out_unsigned;
      end
    end else begin : g_direct
      wire unused_clock = clk;

      always @(*) begin
        halved_q     = halved;
        widened_q    = widened[OUT_W-1:0];
        headroom_q   = headroom;
        right_path_q = right_path;
        left_full_q  = left_full;
        negative_q   = value[IN_W-1];
        nonzero_q    = value != {IN_W{1'b0}};
        unsigned_q   = out_unsigned;
      end
    end
  endgenerate

  // rounding and clip
  reg signed [ROUND_W-1:0] rounded;
  reg                      too_high;
  reg                      too_low;

  always @(*) begin
    rounded  = (halved_q + 1) >>> 1;
    too_high = 1'b0;
    too_low  = 1'b0;
    if (right_path_q) begin
      if (unsigned_q) begin
        too_high = rounded[ROUND_W-1:OUT_W] != {(ROUND_W - OUT_W) {1'b0}};
      end else begin
        too_high = !rounded[ROUND_W-1] &&
            rounded[ROUND_W-1:OUT_W-1] != {(ROUND_W - OUT_W + 1) {1'b0}};
        too_low = rounded[ROUND_W-1] &&
            rounded[ROUND_W-1:OUT_W-1] != {(ROUND_W - OUT_W + 1) {1'b1}};
      end
      result = rounded[OUT_W-1:0];
    end else begin
      if (unsigned_q) begin
        too_high = !negative_q && headroom_q != {IN_W{1'b0}};
        too_low  = negative_q;
      end else begin
        too_high = !negative_q && (left_full_q ? nonzero_q : headroom_q != {IN_W{1'b0}});
        too_low  = negative_q && (left_full_q || headroom_q != {IN_W{1'b1}});
      end
      result = widened_q;
    end

    clipped = too_high || too_low;
    if (too_high) begin
      result = unsigned_q ? {OUT_W{1'b1}} : {1'b0, {(OUT_W - 1) {1'b1}}};
    end else if (too_low) begin
      result = unsigned_q ? {OUT_W{1'b0}} : {1'b1, {(OUT_W - 1) {1'b0}}};
    end
  end

endmodule
