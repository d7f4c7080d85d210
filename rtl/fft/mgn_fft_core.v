// Radix-2^2 single-path delay feedback pipeline, 256 to 8192 points.
// Thirteen butterfly stages sit in groups (11, 10) down to (1, 0) with
// stage 12 alone, and a frame of 2^L points enters at stage L - 1. For odd L
// the entry stage runs as a plain radix-2 stage with a full twiddle after
// it. Natural order in, bit-reversed order out, one sample per clock.
module mgn_fft_core (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire        [ 3:0] log2n,
    input  wire        [12:0] schedule_fwd,
    input  wire        [12:0] schedule_inv,
    input  wire               in_valid,
    input  wire        [12:0] in_pos,
    input  wire        [ 1:0] in_id,
    input  wire               in_inv,
    input  wire signed [15:0] in_re,
    input  wire signed [15:0] in_im,
    output wire               out_valid,
    output wire        [12:0] out_pos,
    output wire        [ 1:0] out_id,
    output wire               out_inv,
    output wire signed [15:0] out_re,
    output wire signed [15:0] out_im,
    output wire        [25:0] bf_sat_count,
    output wire        [25:0] bf_sat_id,
    output wire        [ 5:0] tw_sat,
    output wire        [11:0] tw_sat_id
);

  localparam integer STAGES = 13;

  wire        [ 3:0] entry = log2n - 1'b1;

  // butterfly outputs
  wire               bf_valid             [0:STAGES-1];
  wire        [12:0] bf_pos               [0:STAGES-1];
  wire        [ 1:0] bf_id                [0:STAGES-1];
  wire               bf_inv               [0:STAGES-1];
  wire signed [15:0] bf_re                [0:STAGES-1];
  wire signed [15:0] bf_im                [0:STAGES-1];

  // stage inputs after the entry choice
  wire               link_valid           [0:STAGES-1];
  wire        [12:0] link_pos             [0:STAGES-1];
  wire        [ 1:0] link_id              [0:STAGES-1];
  wire               link_inv             [0:STAGES-1];
  wire signed [15:0] link_re              [0:STAGES-1];
  wire signed [15:0] link_im              [0:STAGES-1];

  // twiddle outputs, indexed by the stage they follow
  wire               tw_valid             [0:STAGES-1];
  wire        [12:0] tw_pos               [0:STAGES-1];
  wire        [ 1:0] tw_id                [0:STAGES-1];
  wire               tw_inv               [0:STAGES-1];
  wire signed [15:0] tw_re                [0:STAGES-1];
  wire signed [15:0] tw_im                [0:STAGES-1];

  genvar stage;
  generate
    for (stage = STAGES - 1; stage >= 0; stage = stage - 1) begin : g_stage
      localparam integer TWIDDLE_BEFORE = (stage < STAGES - 1 && (stage + 1) % 2 == 0) ? 1 : 0;
      localparam [31:0] STAGE_ID = stage;
      wire is_entry = {28'd0, entry} == STAGE_ID;

      // entry choice
      if (stage == STAGES - 1) begin : g_top
        assign link_valid[stage] = in_valid & is_entry;
        assign link_pos[stage]   = in_pos;
        assign link_id[stage]    = in_id;
        assign link_inv[stage]   = in_inv;
        assign link_re[stage]    = in_re;
        assign link_im[stage]    = in_im;
      end else if (TWIDDLE_BEFORE != 0) begin : g_after_twiddle
        wire is_used = {28'd0, entry} > STAGE_ID;
        assign link_valid[stage] = is_entry ? in_valid : (is_used & tw_valid[stage+1]);
        assign link_pos[stage]   = is_entry ? in_pos : tw_pos[stage+1];
        assign link_id[stage]    = is_entry ? in_id : tw_id[stage+1];
        assign link_inv[stage]   = is_entry ? in_inv : tw_inv[stage+1];
        assign link_re[stage]    = is_entry ? in_re : tw_re[stage+1];
        assign link_im[stage]    = is_entry ? in_im : tw_im[stage+1];
      end else begin : g_after_butterfly
        wire is_used = {28'd0, entry} > STAGE_ID;
        assign link_valid[stage] = is_entry ? in_valid : (is_used & bf_valid[stage+1]);
        assign link_pos[stage]   = is_entry ? in_pos : bf_pos[stage+1];
        assign link_id[stage]    = is_entry ? in_id : bf_id[stage+1];
        assign link_inv[stage]   = is_entry ? in_inv : bf_inv[stage+1];
        assign link_re[stage]    = is_entry ? in_re : bf_re[stage+1];
        assign link_im[stage]    = is_entry ? in_im : bf_im[stage+1];
      end

      mgn_fft_bf #(
          .STAGE(stage)
      ) u_bf (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .log2n    (log2n),
          .shift_fwd(schedule_fwd[stage]),
          .shift_inv(schedule_inv[stage]),
          .in_valid (link_valid[stage]),
          .in_pos   (link_pos[stage]),
          .in_id    (link_id[stage]),
          .in_inv   (link_inv[stage]),
          .in_re    (link_re[stage]),
          .in_im    (link_im[stage]),
          .out_valid(bf_valid[stage]),
          .out_pos  (bf_pos[stage]),
          .out_id   (bf_id[stage]),
          .out_inv  (bf_inv[stage]),
          .out_re   (bf_re[stage]),
          .out_im   (bf_im[stage]),
          .sat_count(bf_sat_count[2*stage+:2]),
          .sat_id   (bf_sat_id[2*stage+:2])
      );

      // twiddle after even stages from 2 up
      if ((stage % 2) == 0 && stage >= 2) begin : g_twiddle
        mgn_fft_twiddle #(
            .STAGE(stage)
        ) u_twiddle (
            .clk      (clk),
            .rst_n    (rst_n),
            .clear    (clear),
            .plain    (is_entry),
            .in_valid (bf_valid[stage]),
            .in_pos   (bf_pos[stage]),
            .in_id    (bf_id[stage]),
            .in_inv   (bf_inv[stage]),
            .in_re    (bf_re[stage]),
            .in_im    (bf_im[stage]),
            .out_valid(tw_valid[stage]),
            .out_pos  (tw_pos[stage]),
            .out_id   (tw_id[stage]),
            .out_inv  (tw_inv[stage]),
            .out_re   (tw_re[stage]),
            .out_im   (tw_im[stage]),
            .sat      (tw_sat[stage/2-1]),
            .sat_id   (tw_sat_id[2*(stage/2-1)+:2])
        );
      end else begin : g_no_twiddle
        assign tw_valid[stage] = 1'b0;
        assign tw_pos[stage]   = 13'd0;
        assign tw_id[stage]    = 2'd0;
        assign tw_inv[stage]   = 1'b0;
        assign tw_re[stage]    = 16'sd0;
        assign tw_im[stage]    = 16'sd0;
      end
    end
  endgenerate

  assign out_valid = bf_valid[0];
  assign out_pos   = bf_pos[0];
  assign out_id    = bf_id[0];
  assign out_inv   = bf_inv[0];
  assign out_re    = bf_re[0];
  assign out_im    = bf_im[0];

endmodule
