// Single-path delay feedback butterfly of stage STAGE (delay 2^STAGE).
// The first half of every 2D block is written into the delay line while
// the stage sends out the differences left by the block before. In the
// second half the stage sends the sums and writes the differences back.
// Frame control leaves the stage exactly D cycles after it came in.
module mgn_fft_bf #(
    parameter integer STAGE = 0
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire        [ 3:0] log2n,
    input  wire               shift_fwd,
    input  wire               shift_inv,
    input  wire               in_valid,
    input  wire        [12:0] in_pos,
    input  wire        [ 1:0] in_id,
    input  wire               in_inv,
    input  wire signed [15:0] in_re,
    input  wire signed [15:0] in_im,
    output reg                out_valid,
    output reg         [12:0] out_pos,
    output reg         [ 1:0] out_id,
    output reg                out_inv,
    output reg signed  [15:0] out_re,
    output reg signed  [15:0] out_im,
    output reg         [ 1:0] sat_count,
    output reg         [ 1:0] sat_id
);

  localparam integer DEPTH = 1 << STAGE;
  localparam integer POS_W = 13;
  localparam integer WIDE_W = 18;
  localparam integer HAS_ROTATION = ((STAGE % 2) == 0 && STAGE < 12) ? 1 : 0;
  localparam signed [WIDE_W-1:0] MAX_VALUE = 18'sd32767;
  localparam signed [WIDE_W-1:0] MIN_VALUE = -18'sd32768;

  localparam [31:0] STAGE_ID = STAGE;

  wire [POS_W-1:0] last_pos = (13'd1 << log2n) - 1'b1;

  // delay line
  wire [31:0] delay_out;
  wire [31:0] delay_in;
  wire signed [15:0] delayed_re = delay_out[15:0];
  wire signed [15:0] delayed_im = delay_out[31:16];

  mgn_fft_delay #(
      .DEPTH(DEPTH),
      .WIDTH(32)
  ) u_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (delay_in),
      .out_data(delay_out)
  );

  // -j or +j on the last quarter
  wire combine = in_valid & in_pos[STAGE];
  wire rotate;
  generate
    if (HAS_ROTATION != 0) begin : g_rotation
      // the entry stage of an odd size runs as a plain radix-2 stage
      wire plain = {28'd0, log2n - 1'b1} == STAGE_ID;
      assign rotate = combine & ~plain & in_pos[STAGE+1];
    end else begin : g_no_rotation
      assign rotate = 1'b0;
    end
  endgenerate

  wire signed [WIDE_W-1:0] wide_re = {{2{in_re[15]}}, in_re};
  wire signed [WIDE_W-1:0] wide_im = {{2{in_im[15]}}, in_im};
  wire signed [WIDE_W-1:0] operand_re = !rotate ? wide_re : in_inv ? -wide_im : wide_im;
  wire signed [WIDE_W-1:0] operand_im = !rotate ? wide_im : in_inv ? wide_re : -wide_re;

  // butterfly
  wire signed [WIDE_W-1:0] delayed_wide_re = {{2{delayed_re[15]}}, delayed_re};
  wire signed [WIDE_W-1:0] delayed_wide_im = {{2{delayed_im[15]}}, delayed_im};
  wire signed [WIDE_W-1:0] sum_re = delayed_wide_re + operand_re;
  wire signed [WIDE_W-1:0] sum_im = delayed_wide_im + operand_im;
  wire signed [WIDE_W-1:0] diff_re = delayed_wide_re - operand_re;
  wire signed [WIDE_W-1:0] diff_im = delayed_wide_im - operand_im;

  // scaling and saturation
  wire halve = in_inv ? shift_inv : shift_fwd;

  function [16:0] scale_saturate(input signed [WIDE_W-1:0] value, input halve_value);
    reg signed [WIDE_W-1:0] scaled;
    begin
      scaled = halve_value ? ((value + 18'sd1) >>> 1) : value;
      if (scaled > MAX_VALUE) scale_saturate = {1'b1, 16'h7fff};
      else if (scaled < MIN_VALUE) scale_saturate = {1'b1, 16'h8000};
      else scale_saturate = {1'b0, scaled[15:0]};
    end
  endfunction

  wire [16:0] sum_re_sat = scale_saturate(sum_re, halve);
  wire [16:0] sum_im_sat = scale_saturate(sum_im, halve);
  wire [16:0] diff_re_sat = scale_saturate(diff_re, halve);
  wire [16:0] diff_im_sat = scale_saturate(diff_im, halve);
  wire sum_clamped = sum_re_sat[16] | sum_im_sat[16];
  wire diff_clamped = diff_re_sat[16] | diff_im_sat[16];

  assign delay_in = combine ? {diff_im_sat[15:0], diff_re_sat[15:0]} : {in_im, in_re};

  // output frame control
  reg              pending;
  reg  [POS_W-1:0] pending_count;
  reg  [      1:0] pending_id;
  reg              pending_inv;
  reg              run_valid;
  reg  [POS_W-1:0] run_pos;
  reg  [      1:0] run_id;
  reg              run_inv;

  wire             input_sof = in_valid && (in_pos == {POS_W{1'b0}});
  wire             start_now = pending && (pending_count == {POS_W{1'b0}});
  wire             cur_valid = start_now | run_valid;
  wire [POS_W-1:0] cur_pos = start_now ? {POS_W{1'b0}} : run_pos;
  wire [      1:0] cur_id = start_now ? pending_id : run_id;
  wire             cur_inv = start_now ? pending_inv : run_inv;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending       <= 1'b0;
      pending_count <= {POS_W{1'b0}};
      pending_id    <= 2'd0;
      pending_inv   <= 1'b0;
      run_valid     <= 1'b0;
      run_pos       <= {POS_W{1'b0}};
      run_id        <= 2'd0;
      run_inv       <= 1'b0;
    end else if (clear) begin
      pending   <= 1'b0;
      run_valid <= 1'b0;
    end else begin
      if (input_sof) begin
        pending       <= 1'b1;
        pending_count <= DEPTH[POS_W-1:0] - 1'b1;
        pending_id    <= in_id;
        pending_inv   <= in_inv;
      end else if (start_now) begin
        pending <= 1'b0;
      end else if (pending) begin
        pending_count <= pending_count - 1'b1;
      end
      run_valid <= cur_valid && (cur_pos != last_pos);
      run_pos   <= cur_pos + 1'b1;
      run_id    <= cur_id;
      run_inv   <= cur_inv;
    end
  end

  // output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      sat_count <= 2'd0;
    end else begin
      out_valid <= cur_valid & ~clear;
      sat_count <= (combine & ~clear) ? {1'b0, sum_clamped} + {1'b0, diff_clamped} : 2'd0;
    end
  end

  always @(posedge clk) begin
    out_pos <= cur_pos;
    out_id  <= cur_id;
    out_inv <= cur_inv;
    sat_id  <= in_id;
    out_re  <= combine ? $signed(sum_re_sat[15:0]) : delayed_re;
    out_im  <= combine ? $signed(sum_im_sat[15:0]) : delayed_im;
  end

endmodule
