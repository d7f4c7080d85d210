// Lock detectors of the loop-assist engine. For each dump it updates the
// channel's phase-lock average and flag, adds the prompt to the C/N0 window
// and, when the window closes, forms the signal-to-noise ratio with two
// sequential multipliers and a divider. The window sums live in the engine's
// state word; the flags, averages and ratios of all channels live here.
module mgn_lpa_lock (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire         start,
    input  wire [  4:0] channel,
    input  wire [ 15:0] phase_error,
    input  wire [ 31:0] prompt_i,
    input  wire [ 31:0] prompt_q,
    input  wire [  4:0] prompt_shift,
    input  wire [  8:0] window_n_in,
    input  wire [  4:0] window_shift_in,
    input  wire [ 22:0] window_s1_in,
    input  wire [ 37:0] window_s2_in,
    input  wire [ 23:0] window_s3_in,
    input  wire [ 14:0] cfg_pl_on,
    input  wire [ 14:0] cfg_pl_off,
    input  wire [  2:0] cfg_pl_shift,
    input  wire [  3:0] cfg_cn_log2w,
    input  wire [ 15:0] cfg_cn_on,
    input  wire [ 15:0] cfg_cn_off,
    output reg          done,
    output reg  [  8:0] window_n,
    output reg  [  4:0] window_shift,
    output reg  [ 22:0] window_s1,
    output reg  [ 37:0] window_s2,
    output reg  [ 23:0] window_s3,
    output reg          event_lock,
    output reg          event_loss,
    output reg          event_cn_loss,
    output wire [ 23:0] status_plock,
    output wire [ 23:0] status_clock,
    output wire [383:0] status_cn0,
    output wire [359:0] status_lock_avg
);

  `include "mgn_defs.vh"
  `include "mgn_lpa_defs.vh"

  localparam [2:0] LK_IDLE = 3'd0;
  localparam [2:0] LK_PHASE = 3'd1;
  localparam [2:0] LK_SQUARE = 3'd2;
  localparam [2:0] LK_MUL = 3'd3;
  localparam [2:0] LK_DIV = 3'd4;
  localparam [2:0] LK_FLAGS = 3'd5;

  localparam integer PROD_W = 2 * LPA_CN_S1_W;
  localparam integer DEN_W = PROD_W;
  localparam integer NUM_W = PROD_W + LPA_CN_FRAC;
  localparam [LPA_LOCK_W-1:0] LOCK_START = LPA_LOCK_START[LPA_LOCK_W-1:0];

  reg         [                        2:0] lock_state_q;
  reg         [                        1:0] lock_step_q;
  reg         [               MGN_CH_W-1:0] lock_ch_q;
  reg         [            LPA_ANGLE_W-1:0] lock_err_q;
  reg         [             MGN_CORR_W-1:0] lock_pi_q;
  reg         [             MGN_CORR_W-1:0] lock_pq_q;
  reg         [             LPA_NORM_W-1:0] lock_iw_q;
  reg         [             LPA_NORM_W-1:0] lock_qw_q;
  reg         [           2*LPA_NORM_W-1:0] lock_square_q;
  reg         [               LPA_CN_W-1:0] lock_cn0_next_q;
  reg         [           MGN_CHANNELS-1:0] lock_plock_q;
  reg         [           MGN_CHANNELS-1:0] lock_clock_q;
  reg         [  MGN_CHANNELS*LPA_CN_W-1:0] lock_cn0_q;
  reg         [MGN_CHANNELS*LPA_LOCK_W-1:0] lock_avg_q;

  wire        [            LPA_ANGLE_W-1:0] lock_err_abs;
  wire        [             LPA_LOCK_W-1:0] lock_avg;
  wire        [             LPA_LOCK_W+1:0] lock_diff;
  wire        [             LPA_LOCK_W+1:0] lock_step;
  wire        [             LPA_LOCK_W-1:0] lock_avg_next;
  wire        [             LPA_NORM_W-1:0] lock_iw;
  wire        [             LPA_NORM_W-1:0] lock_qw;
  wire        [             LPA_NORM_W-1:0] lock_iw_abs;
  wire        [                        3:0] lock_log2w;
  wire        [             LPA_CN_N_W-1:0] lock_window;
  wire        [             LPA_CN_N_W-1:0] lock_n_next;
  wire                                      lock_closes;
  wire signed [           2*LPA_NORM_W-1:0] lock_square;
  wire        [            LPA_CN_S3_W-1:0] lock_qw_signed;
  wire        [            LPA_CN_S3_W-1:0] lock_s3_abs;

  wire                                      mul_start;
  wire                                      mul_done;
  wire        [                 PROD_W-1:0] mul_prod;
  wire                                      mul_q_done_unused;
  wire        [                 PROD_W-1:0] mul_q_prod;
  wire        [                  DEN_W+1:0] lock_den;
  wire                                      lock_den_nonpositive;
  wire                                      div_start;
  wire                                      div_done;
  wire        [                  NUM_W-1:0] div_quot;
  wire        [                  DEN_W-1:0] div_rem_unused;

  // shift with saturation to the 15-bit range
  function [LPA_NORM_W-1:0] saturate_shift;
    input [31:0] value;
    input [LPA_SHIFT_W-1:0] shift;
    reg signed [31:0] shifted;
    begin
      shifted = $signed(value) >>> shift;
      if (shifted > 32'sd16383) saturate_shift = 15'h3FFF;
      else if (shifted < -32'sd16384) saturate_shift = 15'h4000;
      else saturate_shift = shifted[LPA_NORM_W-1:0];
    end
  endfunction

  // phase-lock average
  assign lock_err_abs = lock_err_q[LPA_ANGLE_W-1] ? (~lock_err_q + 1'b1) : lock_err_q;
  assign lock_avg = lock_avg_q[lock_ch_q*LPA_LOCK_W+:LPA_LOCK_W];
  assign lock_diff = {1'b0, lock_err_abs} - {2'b00, lock_avg};
  assign lock_step = $signed(lock_diff) >>> cfg_pl_shift;
  assign lock_avg_next = lock_avg + lock_step[LPA_LOCK_W-1:0];

  // C/N0 window
  assign lock_log2w = (cfg_cn_log2w < LPA_CN_LOG2W_MIN[3:0]) ? LPA_CN_LOG2W_MIN[3:0]
      : (cfg_cn_log2w > LPA_CN_LOG2W_MAX[3:0]) ? LPA_CN_LOG2W_MAX[3:0] : cfg_cn_log2w;
  assign lock_window = {{(LPA_CN_N_W - 1) {1'b0}}, 1'b1} << lock_log2w;
  assign lock_iw = saturate_shift(lock_pi_q, window_shift);
  assign lock_qw = saturate_shift(lock_pq_q, window_shift);
  assign lock_iw_abs = lock_iw[LPA_NORM_W-1] ? (~lock_iw + 1'b1) : lock_iw;

  // quadrature sum with the sign of the in-phase value, so that data bits cancel
  assign lock_qw_signed = lock_iw[LPA_NORM_W-1]
      ? (~{{(LPA_CN_S3_W - LPA_NORM_W) {lock_qw[LPA_NORM_W-1]}}, lock_qw} + 1'b1)
      : {{(LPA_CN_S3_W - LPA_NORM_W) {lock_qw[LPA_NORM_W-1]}}, lock_qw};
  assign lock_s3_abs = window_s3[LPA_CN_S3_W-1] ? (~window_s3 + 1'b1) : window_s3;
  wire unused_s3_top = lock_s3_abs[LPA_CN_S3_W-1];
  assign lock_n_next = window_n + 1'b1;
  assign lock_closes = (lock_n_next >= lock_window);
  assign lock_square = (lock_step_q == 2'd0) ? ($signed(
      lock_iw_q
  ) * $signed(
      lock_iw_q
  )) : ($signed(
      lock_qw_q
  ) * $signed(
      lock_qw_q
  ));

  // den = S2 * W - S1^2 - S3^2, signed
  assign lock_den = ({{(DEN_W + 2 - LPA_CN_S2_W) {1'b0}}, window_s2} << lock_log2w)
      - {2'b00, mul_prod} - {2'b00, mul_q_prod};
  assign lock_den_nonpositive = lock_den[DEN_W+1] | (lock_den == {(DEN_W + 2) {1'b0}});

  assign mul_start = (lock_state_q == LK_SQUARE) & (lock_step_q == 2'd2) & lock_closes;
  assign div_start = (lock_state_q == LK_MUL) & mul_done & ~lock_den_nonpositive;

  mgn_lpa_mul #(
      .A_W(LPA_CN_S1_W),
      .B_W(LPA_CN_S1_W)
  ) u_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a_in   (window_s1),
      .b_in   (window_s1),
      .done   (mul_done),
      .product(mul_prod)
  );

  // |S3| is at most 2^22, so its square fits the same multiplier width
  mgn_lpa_mul #(
      .A_W(LPA_CN_S1_W),
      .B_W(LPA_CN_S1_W)
  ) u_mul_q (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a_in   (lock_s3_abs[LPA_CN_S1_W-1:0]),
      .b_in   (lock_s3_abs[LPA_CN_S1_W-1:0]),
      .done   (mul_q_done_unused),
      .product(mul_q_prod)
  );

  mgn_lpa_div #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W)
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (div_start),
      .numerator  ({mul_prod, {LPA_CN_FRAC{1'b0}}}),
      .denominator(lock_den[DEN_W-1:0]),
      .done       (div_done),
      .quotient   (div_quot),
      .remainder  (div_rem_unused)
  );

  assign status_plock = lock_plock_q;
  assign status_clock = lock_clock_q;
  assign status_cn0 = lock_cn0_q;
  assign status_lock_avg = lock_avg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_state_q    <= LK_IDLE;
      lock_step_q     <= 2'd0;
      lock_ch_q       <= {MGN_CH_W{1'b0}};
      lock_err_q      <= {LPA_ANGLE_W{1'b0}};
      lock_pi_q       <= {MGN_CORR_W{1'b0}};
      lock_pq_q       <= {MGN_CORR_W{1'b0}};
      lock_iw_q       <= {LPA_NORM_W{1'b0}};
      lock_qw_q       <= {LPA_NORM_W{1'b0}};
      lock_square_q   <= {(2 * LPA_NORM_W) {1'b0}};
      lock_cn0_next_q <= {LPA_CN_W{1'b0}};
      lock_plock_q    <= {MGN_CHANNELS{1'b0}};
      lock_clock_q    <= {MGN_CHANNELS{1'b0}};
      lock_cn0_q      <= {(MGN_CHANNELS * LPA_CN_W) {1'b0}};
      lock_avg_q      <= {(MGN_CHANNELS * LPA_LOCK_W) {1'b0}};
      window_n        <= {LPA_CN_N_W{1'b0}};
      window_shift    <= {LPA_SHIFT_W{1'b0}};
      window_s1       <= {LPA_CN_S1_W{1'b0}};
      window_s2       <= {LPA_CN_S2_W{1'b0}};
      window_s3       <= {LPA_CN_S3_W{1'b0}};
      done            <= 1'b0;
      event_lock      <= 1'b0;
      event_loss      <= 1'b0;
      event_cn_loss   <= 1'b0;
    end else begin
      done          <= 1'b0;
      event_lock    <= 1'b0;
      event_loss    <= 1'b0;
      event_cn_loss <= 1'b0;

      // a reseed restarts the channel's detectors
      if (clear) begin
        lock_plock_q[channel] <= 1'b0;
        lock_clock_q[channel] <= 1'b0;
        lock_cn0_q[channel*LPA_CN_W+:LPA_CN_W] <= {LPA_CN_W{1'b0}};
        lock_avg_q[channel*LPA_LOCK_W+:LPA_LOCK_W] <= LOCK_START;
      end

      case (lock_state_q)
        LK_IDLE: begin
          if (start) begin
            lock_ch_q    <= channel;
            lock_err_q   <= phase_error;
            lock_pi_q    <= prompt_i;
            lock_pq_q    <= prompt_q;
            window_n     <= window_n_in;
            window_shift <= (window_n_in == {LPA_CN_N_W{1'b0}}) ? prompt_shift : window_shift_in;
            window_s1    <= window_s1_in;
            window_s2    <= window_s2_in;
            window_s3    <= window_s3_in;
            lock_state_q <= LK_PHASE;
          end
        end

        // phase lock, and the window's share of the prompt
        LK_PHASE: begin
          lock_avg_q[lock_ch_q*LPA_LOCK_W+:LPA_LOCK_W] <= lock_avg_next;
          if (!lock_plock_q[lock_ch_q] && lock_avg_next < cfg_pl_on) begin
            lock_plock_q[lock_ch_q] <= 1'b1;
            event_lock              <= 1'b1;
          end else if (lock_plock_q[lock_ch_q] && lock_avg_next > cfg_pl_off) begin
            lock_plock_q[lock_ch_q] <= 1'b0;
            event_loss              <= 1'b1;
          end
          lock_iw_q    <= lock_iw;
          lock_qw_q    <= lock_qw;
          window_s1    <= window_s1 + {{(LPA_CN_S1_W - LPA_NORM_W) {1'b0}}, lock_iw_abs};
          window_s3    <= window_s3 + lock_qw_signed;
          lock_step_q  <= 2'd0;
          lock_state_q <= LK_SQUARE;
        end

        LK_SQUARE: begin
          lock_step_q   <= lock_step_q + 1'b1;
          lock_square_q <= lock_square;
          if (lock_step_q != 2'd0) begin
            window_s2 <= window_s2 + {{(LPA_CN_S2_W - 2 * LPA_NORM_W) {1'b0}}, lock_square_q};
          end
          if (lock_step_q == 2'd2) begin
            if (lock_closes) begin
              lock_state_q <= LK_MUL;
            end else begin
              window_n     <= lock_n_next;
              done         <= 1'b1;
              lock_state_q <= LK_IDLE;
            end
          end
        end

        // window closed: S1^2, then the ratio
        LK_MUL: begin
          if (mul_done) begin
            if (lock_den_nonpositive) begin
              lock_cn0_next_q <= {LPA_CN_W{1'b1}};
              lock_state_q    <= LK_FLAGS;
            end else begin
              lock_state_q <= LK_DIV;
            end
          end
        end

        LK_DIV: begin
          if (div_done) begin
            if (div_quot > {{(NUM_W - LPA_CN_W) {1'b0}}, {LPA_CN_W{1'b1}}}) begin
              lock_cn0_next_q <= {LPA_CN_W{1'b1}};
            end else begin
              lock_cn0_next_q <= div_quot[LPA_CN_W-1:0];
            end
            lock_state_q <= LK_FLAGS;
          end
        end

        LK_FLAGS: begin
          lock_cn0_q[lock_ch_q*LPA_CN_W+:LPA_CN_W] <= lock_cn0_next_q;
          if (lock_cn0_next_q >= cfg_cn_on) begin
            lock_clock_q[lock_ch_q] <= 1'b1;
          end else if (lock_cn0_next_q < cfg_cn_off) begin
            lock_clock_q[lock_ch_q] <= 1'b0;
            if (lock_clock_q[lock_ch_q]) begin
              event_cn_loss <= 1'b1;
            end
          end
          window_n     <= {LPA_CN_N_W{1'b0}};
          window_s1    <= {LPA_CN_S1_W{1'b0}};
          window_s2    <= {LPA_CN_S2_W{1'b0}};
          window_s3    <= {LPA_CN_S3_W{1'b0}};
          done         <= 1'b1;
          lock_state_q <= LK_IDLE;
        end

        default: begin
          lock_state_q <= LK_IDLE;
        end
      endcase
    end
  end

endmodule
