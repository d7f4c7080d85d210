// Lock detectors of the loop-assist engine. For each dump it updates the
// channel's phase-lock average and flag and adds the prompt to the C/N0
// window. When the window closes, two sequential multipliers form num and den,
// and a short pipeline takes both to log2 by leading-one detection and a table,
// scales their difference to dB and adds the dump-length term. The window sums
// live in the engine's state word; the flags, averages and C/N0 values of all
// channels live here.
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
    input  wire [  4:0] dump_ms,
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

  localparam [3:0] LK_IDLE = 4'd0;
  localparam [3:0] LK_PHASE = 4'd1;
  localparam [3:0] LK_SQUARE = 4'd2;
  localparam [3:0] LK_MUL = 4'd3;
  localparam [3:0] LK_LEAD = 4'd4;
  localparam [3:0] LK_LOG = 4'd5;
  localparam [3:0] LK_DIFF = 4'd6;
  localparam [3:0] LK_SCALE = 4'd7;
  localparam [3:0] LK_SUM = 4'd8;
  localparam [3:0] LK_FLAGS = 4'd9;

  localparam integer PROD_W = 2 * LPA_CN_S1_W;
  localparam integer DEN_W = PROD_W;
  localparam integer LEAD_W = 6;
  localparam integer LOG_W = LEAD_W + LPA_CN_LOG_FRAC;
  localparam integer DIFF_W = LOG_W + 1;
  localparam integer SCALED_W = DIFF_W + LPA_CN_DB_SCALE_W;
  localparam integer SUM_W = SCALED_W - LPA_CN_DB_SHIFT + 1;
  localparam integer TOP_INDEX = PROD_W - 1;
  localparam [LEAD_W-1:0] TOP_BIT = TOP_INDEX[LEAD_W-1:0];
  localparam [SCALED_W-1:0] SCALE_ROUND = 1 << (LPA_CN_DB_SHIFT - 1);
  localparam signed [LPA_CN_DB_SCALE_W-1:0] DB_SCALE = LPA_CN_DB_SCALE[LPA_CN_DB_SCALE_W-1:0];
  localparam [LPA_LOCK_W-1:0] LOCK_START = LPA_LOCK_START[LPA_LOCK_W-1:0];

  reg         [                        3:0] lock_state_q;
  reg         [                        1:0] lock_step_q;
  reg         [               MGN_CH_W-1:0] lock_ch_q;
  reg         [            LPA_ANGLE_W-1:0] lock_err_q;
  reg         [             MGN_CORR_W-1:0] lock_pi_q;
  reg         [             MGN_CORR_W-1:0] lock_pq_q;
  reg         [             LPA_NORM_W-1:0] lock_iw_q;
  reg         [             LPA_NORM_W-1:0] lock_qw_q;
  reg         [           2*LPA_NORM_W-1:0] lock_square_q;
  reg         [               LPA_CN_W-1:0] lock_cn0_next_q;
  reg         [               LPA_MS_W-1:0] lock_ms_q;
  reg         [                 PROD_W-1:0] lock_num_q;
  reg         [                  DEN_W+1:0] lock_den_q;
  reg                                       lock_num_zero_q;
  reg                                       lock_den_nonpositive_q;
  reg         [                 LEAD_W-1:0] lock_lead_num_q;
  reg         [                 LEAD_W-1:0] lock_lead_den_q;
  reg         [                  LOG_W-1:0] lock_log_num_q;
  reg         [                  LOG_W-1:0] lock_log_den_q;
  reg signed  [                 DIFF_W-1:0] lock_diff_q;
  reg signed  [               SCALED_W-1:0] lock_scaled_q;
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
  wire        [                  DEN_W-1:0] lock_den_low;
  wire        [                 PROD_W-1:0] lock_num_norm;
  wire        [                  DEN_W-1:0] lock_den_norm;
  wire        [                  LOG_W-1:0] lock_log_num;
  wire        [                  LOG_W-1:0] lock_log_den;
  wire signed [               SCALED_W-1:0] lock_scaled_db;
  wire signed [                  SUM_W-1:0] lock_sum;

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

  // position of the leading one, 0 for a zero value
  function [LEAD_W-1:0] leading_one;
    input [PROD_W-1:0] value;
    integer i;
    begin
      leading_one = {LEAD_W{1'b0}};
      for (i = 0; i < PROD_W; i = i + 1) begin
        if (value[i]) leading_one = i[LEAD_W-1:0];
      end
    end
  endfunction

  // C/N0 tables: generated by rtl/lpa/gen_lpa_cn0_tables.py, do not edit

  // log2(1 + (index + 0.5) / 64) in units of 2^-12
  function [11:0] log2_fraction;
    input [5:0] index;
    begin
      case (index)
        6'd0: log2_fraction = 12'd46;
        6'd1: log2_fraction = 12'd137;
        6'd2: log2_fraction = 12'd226;
        6'd3: log2_fraction = 12'd315;
        6'd4: log2_fraction = 12'd402;
        6'd5: log2_fraction = 12'd487;
        6'd6: log2_fraction = 12'd572;
        6'd7: log2_fraction = 12'd655;
        6'd8: log2_fraction = 12'd737;
        6'd9: log2_fraction = 12'd818;
        6'd10: log2_fraction = 12'd898;
        6'd11: log2_fraction = 12'd977;
        6'd12: log2_fraction = 12'd1054;
        6'd13: log2_fraction = 12'd1131;
        6'd14: log2_fraction = 12'd1207;
        6'd15: log2_fraction = 12'd1282;
        6'd16: log2_fraction = 12'd1355;
        6'd17: log2_fraction = 12'd1428;
        6'd18: log2_fraction = 12'd1500;
        6'd19: log2_fraction = 12'd1572;
        6'd20: log2_fraction = 12'd1642;
        6'd21: log2_fraction = 12'd1712;
        6'd22: log2_fraction = 12'd1780;
        6'd23: log2_fraction = 12'd1848;
        6'd24: log2_fraction = 12'd1915;
        6'd25: log2_fraction = 12'd1982;
        6'd26: log2_fraction = 12'd2047;
        6'd27: log2_fraction = 12'd2112;
        6'd28: log2_fraction = 12'd2177;
        6'd29: log2_fraction = 12'd2240;
        6'd30: log2_fraction = 12'd2303;
        6'd31: log2_fraction = 12'd2365;
        6'd32: log2_fraction = 12'd2427;
        6'd33: log2_fraction = 12'd2488;
        6'd34: log2_fraction = 12'd2548;
        6'd35: log2_fraction = 12'd2608;
        6'd36: log2_fraction = 12'd2667;
        6'd37: log2_fraction = 12'd2725;
        6'd38: log2_fraction = 12'd2783;
        6'd39: log2_fraction = 12'd2841;
        6'd40: log2_fraction = 12'd2897;
        6'd41: log2_fraction = 12'd2954;
        6'd42: log2_fraction = 12'd3009;
        6'd43: log2_fraction = 12'd3065;
        6'd44: log2_fraction = 12'd3119;
        6'd45: log2_fraction = 12'd3174;
        6'd46: log2_fraction = 12'd3227;
        6'd47: log2_fraction = 12'd3280;
        6'd48: log2_fraction = 12'd3333;
        6'd49: log2_fraction = 12'd3386;
        6'd50: log2_fraction = 12'd3437;
        6'd51: log2_fraction = 12'd3489;
        6'd52: log2_fraction = 12'd3540;
        6'd53: log2_fraction = 12'd3590;
        6'd54: log2_fraction = 12'd3640;
        6'd55: log2_fraction = 12'd3690;
        6'd56: log2_fraction = 12'd3739;
        6'd57: log2_fraction = 12'd3788;
        6'd58: log2_fraction = 12'd3836;
        6'd59: log2_fraction = 12'd3885;
        6'd60: log2_fraction = 12'd3932;
        6'd61: log2_fraction = 12'd3979;
        6'd62: log2_fraction = 12'd4026;
        6'd63: log2_fraction = 12'd4073;
        default: log2_fraction = 12'd0;
      endcase
    end
  endfunction

  // 10 log10(1000 / T) in units of 1/256 dB; 0 and above 20 ms read as 20 ms
  function [12:0] length_term;
    input [4:0] index;
    begin
      case (index)
        5'd1: length_term = 13'd7680;
        5'd2: length_term = 13'd6909;
        5'd3: length_term = 13'd6459;
        5'd4: length_term = 13'd6139;
        5'd5: length_term = 13'd5891;
        5'd6: length_term = 13'd5688;
        5'd7: length_term = 13'd5517;
        5'd8: length_term = 13'd5368;
        5'd9: length_term = 13'd5237;
        5'd10: length_term = 13'd5120;
        5'd11: length_term = 13'd5014;
        5'd12: length_term = 13'd4917;
        5'd13: length_term = 13'd4828;
        5'd14: length_term = 13'd4746;
        5'd15: length_term = 13'd4669;
        5'd16: length_term = 13'd4597;
        5'd17: length_term = 13'd4530;
        5'd18: length_term = 13'd4467;
        5'd19: length_term = 13'd4406;
        5'd20: length_term = 13'd4349;
        default: length_term = 13'd4349;
      endcase
    end
  endfunction

  // end of generated C/N0 tables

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
  assign mul_start = (lock_state_q == LK_SQUARE) & (lock_step_q == 2'd2) & lock_closes;

  // log2 as {leading one, table entry of the six bits after it}
  assign lock_den_low = lock_den_q[DEN_W-1:0];
  assign lock_num_norm = lock_num_q << (TOP_BIT - lock_lead_num_q);
  assign lock_den_norm = lock_den_low << (TOP_BIT - lock_lead_den_q);
  assign lock_log_num = {lock_lead_num_q, log2_fraction(lock_num_norm[PROD_W-2-:LEAD_W])};
  assign lock_log_den = {lock_lead_den_q, log2_fraction(lock_den_norm[DEN_W-2-:LEAD_W])};
  wire unused_norm = &{
    1'b0,
    lock_num_norm[PROD_W-1],
    lock_num_norm[PROD_W-LEAD_W-2:0],
    lock_den_norm[DEN_W-1],
    lock_den_norm[DEN_W-LEAD_W-2:0]
  };

  // dB of the ratio, rounded by the shift, plus the dump-length term
  assign lock_scaled_db = lock_scaled_q >>> LPA_CN_DB_SHIFT;
  assign lock_sum = $signed(
      lock_scaled_db[SUM_W-1:0]
  ) + $signed(
      {{(SUM_W - LPA_CN_T_W) {1'b0}}, length_term(lock_ms_q)}
  );
  wire unused_scaled_top = &{1'b0, lock_scaled_db[SCALED_W-1:SUM_W]};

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

  assign status_plock = lock_plock_q;
  assign status_clock = lock_clock_q;
  assign status_cn0 = lock_cn0_q;
  assign status_lock_avg = lock_avg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_state_q           <= LK_IDLE;
      lock_step_q            <= 2'd0;
      lock_ch_q              <= {MGN_CH_W{1'b0}};
      lock_err_q             <= {LPA_ANGLE_W{1'b0}};
      lock_pi_q              <= {MGN_CORR_W{1'b0}};
      lock_pq_q              <= {MGN_CORR_W{1'b0}};
      lock_iw_q              <= {LPA_NORM_W{1'b0}};
      lock_qw_q              <= {LPA_NORM_W{1'b0}};
      lock_square_q          <= {(2 * LPA_NORM_W) {1'b0}};
      lock_cn0_next_q        <= {LPA_CN_W{1'b0}};
      lock_ms_q              <= {LPA_MS_W{1'b0}};
      lock_num_q             <= {PROD_W{1'b0}};
      lock_den_q             <= {(DEN_W + 2) {1'b0}};
      lock_num_zero_q        <= 1'b0;
      lock_den_nonpositive_q <= 1'b0;
      lock_lead_num_q        <= {LEAD_W{1'b0}};
      lock_lead_den_q        <= {LEAD_W{1'b0}};
      lock_log_num_q         <= {LOG_W{1'b0}};
      lock_log_den_q         <= {LOG_W{1'b0}};
      lock_diff_q            <= {DIFF_W{1'b0}};
      lock_scaled_q          <= {SCALED_W{1'b0}};
      lock_plock_q           <= {MGN_CHANNELS{1'b0}};
      lock_clock_q           <= {MGN_CHANNELS{1'b0}};
      lock_cn0_q             <= {(MGN_CHANNELS * LPA_CN_W) {1'b0}};
      lock_avg_q             <= {(MGN_CHANNELS * LPA_LOCK_W) {1'b0}};
      window_n               <= {LPA_CN_N_W{1'b0}};
      window_shift           <= {LPA_SHIFT_W{1'b0}};
      window_s1              <= {LPA_CN_S1_W{1'b0}};
      window_s2              <= {LPA_CN_S2_W{1'b0}};
      window_s3              <= {LPA_CN_S3_W{1'b0}};
      done                   <= 1'b0;
      event_lock             <= 1'b0;
      event_loss             <= 1'b0;
      event_cn_loss          <= 1'b0;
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
            lock_ms_q    <= dump_ms;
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

        // window closed: num and den, then one step per cycle to CN0
        LK_MUL: begin
          if (mul_done) begin
            lock_num_q   <= mul_prod;
            lock_den_q   <= lock_den;
            lock_state_q <= LK_LEAD;
          end
        end

        LK_LEAD: begin
          lock_num_zero_q <= (lock_num_q == {PROD_W{1'b0}});
          lock_den_nonpositive_q <= lock_den_q[DEN_W+1] | (lock_den_q == {(DEN_W + 2) {1'b0}});
          lock_lead_num_q <= leading_one(lock_num_q);
          lock_lead_den_q <= leading_one(lock_den_low);
          lock_state_q <= LK_LOG;
        end

        LK_LOG: begin
          lock_log_num_q <= lock_log_num;
          lock_log_den_q <= lock_log_den;
          lock_state_q   <= LK_DIFF;
        end

        LK_DIFF: begin
          lock_diff_q  <= $signed({1'b0, lock_log_num_q}) - $signed({1'b0, lock_log_den_q});
          lock_state_q <= LK_SCALE;
        end

        LK_SCALE: begin
          lock_scaled_q <= lock_diff_q * DB_SCALE + $signed(SCALE_ROUND);
          lock_state_q  <= LK_SUM;
        end

        LK_SUM: begin
          if (lock_den_nonpositive_q) begin
            lock_cn0_next_q <= {LPA_CN_W{1'b1}};
          end else if (lock_num_zero_q || lock_sum < 0) begin
            lock_cn0_next_q <= {LPA_CN_W{1'b0}};
          end else if (lock_sum[SUM_W-2:LPA_CN_W] != {(SUM_W - 1 - LPA_CN_W) {1'b0}}) begin
            lock_cn0_next_q <= {LPA_CN_W{1'b1}};
          end else begin
            lock_cn0_next_q <= lock_sum[LPA_CN_W-1:0];
          end
          lock_state_q <= LK_FLAGS;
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
