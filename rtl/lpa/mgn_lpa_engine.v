// Loop-assist engine. It takes one dump at a time from the queue, drops it if
// its generation is stale, reads the channel's state word, and then runs the
// discriminators (CORDIC and divider), the loop filters and NCO write, the
// lock detectors and the bit-sync update in a fixed sequence before writing
// the state word back. One 16x16 multiplier with registered operands and
// product serves every short product.
module mgn_lpa_engine (
    input  wire         clk,
    input  wire         rst_n,
    // queue head
    input  wire         head_valid,
    input  wire [273:0] head_data,
    output wire         head_pop,
    input  wire [ 95:0] trk_gen,
    input  wire         bump_valid,
    input  wire [  4:0] bump_ch,
    input  wire         taken_valid,
    input  wire [  4:0] taken_ch,
    // configuration
    input  wire [ 23:0] cfg_override,
    input  wire [767:0] cfg_carr_k,
    input  wire [767:0] cfg_carr_f,
    input  wire [767:0] cfg_code_k,
    input  wire [ 14:0] cfg_pl_on,
    input  wire [ 14:0] cfg_pl_off,
    input  wire [  2:0] cfg_pl_shift,
    input  wire [  3:0] cfg_cn_log2w,
    input  wire [ 15:0] cfg_cn_on,
    input  wire [ 15:0] cfg_cn_off,
    input  wire [  7:0] cfg_bs_min,
    // NCO updates
    output reg          lpa_nco_valid,
    output reg  [  4:0] lpa_nco_ch,
    output reg  [  3:0] lpa_nco_gen,
    output reg  [ 31:0] lpa_nco_carr_freq,
    output reg  [ 31:0] lpa_nco_code_freq,
    // bit sync
    output wire         lpa_bitsync_valid,
    output wire [  4:0] lpa_bitsync_ch,
    output wire [  4:0] lpa_bitsync_ms,
    // events
    output reg          event_pop,
    output reg          event_stale,
    output reg          event_gap,
    output wire         event_lock,
    output wire         event_loss,
    output wire         event_cn_loss,
    output wire [  4:0] event_ch,
    // channel status
    output wire [ 23:0] status_seen,
    output wire [ 95:0] status_gen,
    output wire [ 23:0] status_plock,
    output wire [ 23:0] status_clock,
    output wire [ 23:0] status_bitsync,
    output wire [119:0] status_bs_ms,
    output wire [383:0] status_cn0,
    output wire [359:0] status_lock_avg
);

  `include "mgn_defs.vh"
  `include "mgn_lpa_defs.vh"

  // sequence states
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_READ = 5'd1;
  localparam [4:0] ST_LOAD = 5'd2;
  localparam [4:0] ST_NORM = 5'd3;
  localparam [4:0] ST_P_START = 5'd4;
  localparam [4:0] ST_P_WAIT = 5'd5;
  localparam [4:0] ST_FLL_MUL = 5'd6;
  localparam [4:0] ST_FLL_NORM = 5'd7;
  localparam [4:0] ST_F_START = 5'd8;
  localparam [4:0] ST_F_WAIT = 5'd9;
  localparam [4:0] ST_E_START = 5'd10;
  localparam [4:0] ST_E_WAIT = 5'd11;
  localparam [4:0] ST_L_START = 5'd12;
  localparam [4:0] ST_L_WAIT = 5'd13;
  localparam [4:0] ST_D_START = 5'd14;
  localparam [4:0] ST_D_WAIT = 5'd15;
  localparam [4:0] ST_FILT = 5'd16;
  localparam [4:0] ST_LOCK = 5'd17;
  localparam [4:0] ST_LOCK_WAIT = 5'd18;
  localparam [4:0] ST_BITSYNC = 5'd21;
  localparam [4:0] ST_WRITE = 5'd22;

  localparam integer DIV_NUM_W = LPA_MAG_W + LPA_DLL_FRAC;
  localparam integer DIV_DEN_W = LPA_MAG_W + 1;
  localparam integer STEP_W = 3;

  // sequence
  reg        [                         4:0] eng_state_q;
  reg        [                  STEP_W-1:0] eng_step_q;

  // dump fields
  reg        [                MGN_CH_W-1:0] eng_ch_q;
  reg        [               MGN_GEN_W-1:0] eng_gen_q;
  reg        [                LPA_MS_W-1:0] eng_ms_q;
  reg        [             LPA_FLAGS_W-1:0] eng_flags_q;
  reg        [              MGN_CORR_W-1:0] eng_ei_q;
  reg        [              MGN_CORR_W-1:0] eng_eq_q;
  reg        [              MGN_CORR_W-1:0] eng_pi_q;
  reg        [              MGN_CORR_W-1:0] eng_pq_q;
  reg        [              MGN_CORR_W-1:0] eng_li_q;
  reg        [              MGN_CORR_W-1:0] eng_lq_q;
  reg        [               MGN_NCO_W-1:0] eng_carr_q;
  reg        [               MGN_NCO_W-1:0] eng_code_q;

  // channel state word
  reg        [               LPA_INT_W-1:0] eng_wc_q;
  reg        [               LPA_INT_W-1:0] eng_wd_q;
  reg        [              LPA_NORM_W-1:0] eng_prev_i_q;
  reg        [              LPA_NORM_W-1:0] eng_prev_q_q;
  reg                                       eng_prev_valid_q;
  reg        [                LPA_MS_W-1:0] eng_prev_ms_q;
  reg                                       eng_prev_sign_q;
  reg        [             LPA_EPOCH_W-1:0] eng_epoch_q;
  reg        [MGN_CHANNELS*LPA_EPOCH_W-1:0] eng_chan_epoch_q;
  reg        [  MGN_CHANNELS*MGN_GEN_W-1:0] eng_ovr_gen_q;
  reg        [            MGN_CHANNELS-1:0] eng_ovr_valid_q;
  reg        [              LPA_CN_N_W-1:0] eng_cn_n_q;
  reg        [             LPA_SHIFT_W-1:0] eng_cn_shift_q;
  reg        [             LPA_CN_S1_W-1:0] eng_cn_s1_q;
  reg        [             LPA_CN_S2_W-1:0] eng_cn_s2_q;

  // discriminator values
  reg        [             LPA_SHIFT_W-1:0] eng_shift_p_q;
  reg        [             LPA_SHIFT_W-1:0] eng_shift_el_q;
  reg        [              LPA_NORM_W-1:0] eng_in_q;
  reg        [              LPA_NORM_W-1:0] eng_qn_q;
  reg        [              LPA_NORM_W-1:0] eng_ein_q;
  reg        [              LPA_NORM_W-1:0] eng_eqn_q;
  reg        [              LPA_NORM_W-1:0] eng_lin_q;
  reg        [              LPA_NORM_W-1:0] eng_lqn_q;
  reg        [                        31:0] eng_cross_q;
  reg        [                        31:0] eng_dot_q;
  reg        [              LPA_NORM_W-1:0] eng_cross_n_q;
  reg        [              LPA_NORM_W-1:0] eng_dot_n_q;
  reg        [             LPA_ANGLE_W-1:0] eng_ep_q;
  reg        [             LPA_ANGLE_W-1:0] eng_ef_q;
  reg        [               LPA_MAG_W-1:0] eng_me_q;
  reg        [               LPA_MAG_W-1:0] eng_ml_q;
  reg        [             LPA_ANGLE_W-1:0] eng_ed_q;
  reg                                       eng_fll_ok_q;

  // shared multiplier
  reg signed [              LPA_COEF_W-1:0] eng_mul_a_q;
  reg signed [              LPA_COEF_W-1:0] eng_mul_b_q;
  reg signed [            2*LPA_COEF_W-1:0] eng_mul_p_q;

  // channel flops
  reg        [            MGN_CHANNELS-1:0] eng_seen_q;
  reg        [  MGN_CHANNELS*MGN_GEN_W-1:0] eng_chan_gen_q;

  reg                                       eng_bs_clear_q;
  reg                                       eng_lock_clear_q;
  wire                                      lock_done;
  wire       [              LPA_CN_N_W-1:0] lock_window_n;
  wire       [             LPA_SHIFT_W-1:0] lock_window_shift;
  wire       [             LPA_CN_S1_W-1:0] lock_window_s1;
  wire       [             LPA_CN_S2_W-1:0] lock_window_s2;
  reg                                       eng_bs_update_q;

  wire       [                MGN_CH_W-1:0] head_ch;
  wire       [               MGN_GEN_W-1:0] head_gen;
  wire                                      head_stale;
  wire                                      eng_pop;

  wire       [                LPA_ST_W-1:0] eng_ram_rdata;
  wire       [                LPA_ST_W-1:0] eng_ram_wdata;
  wire                                      eng_ram_en;
  wire                                      eng_ram_we;
  wire       [                MGN_CH_W-1:0] eng_ram_addr;
  wire                                      eng_reseed;

  wire       [                        31:0] eng_carr_k;
  wire       [                        31:0] eng_carr_f;
  wire       [                        31:0] eng_code_k;
  wire                                      eng_override;
  wire       [              LPA_GAIN_W-1:0] eng_cg;
  wire       [              LPA_GAIN_W-1:0] eng_dg;
  wire       [               LPA_INT_W-1:0] eng_term_c;
  wire       [               LPA_INT_W-1:0] eng_term_d;
  wire       [               LPA_INT_W-1:0] eng_round;
  wire       [               LPA_INT_W-1:0] carr_word;
  wire       [               LPA_INT_W-1:0] code_word;

  wire                                      cordic_start;
  wire       [              LPA_NORM_W-1:0] cordic_x;
  wire       [              LPA_NORM_W-1:0] cordic_y;
  wire                                      cordic_done;
  wire       [             LPA_ANGLE_W-1:0] cordic_angle;
  wire       [               LPA_MAG_W-1:0] cordic_mag;

  wire                                      div_start;
  wire       [               DIV_NUM_W-1:0] div_num;
  wire       [               DIV_DEN_W-1:0] div_den;
  wire                                      div_done;
  wire       [               DIV_NUM_W-1:0] div_quot;
  wire       [               DIV_DEN_W-1:0] div_rem_unused;


  wire       [                 LPA_MAG_W:0] dll_sum;
  wire       [               LPA_MAG_W-1:0] dll_diff;
  wire       [             LPA_SHIFT_W-1:0] fll_shift;
  wire       [             LPA_EPOCH_W-1:0] epoch_next;
  wire       [             LPA_EPOCH_W-1:0] epoch_stale_next;
  wire                                      head_same_gen;
  wire                                      eng_carry;
  wire       [               MGN_GEN_W-1:0] bump_gen_next;
  wire                                      bs_counts;

  // epoch count after a dump of the given length, modulo 20
  function [LPA_EPOCH_W-1:0] epoch_add;
    input [LPA_EPOCH_W-1:0] epoch;
    input [LPA_MS_W-1:0] length;
    reg [LPA_EPOCH_W+1:0] sum;
    begin
      sum = {2'b00, epoch} + {2'b00, length};
      if (sum >= 7'd40) sum = sum - 7'd40;
      else if (sum >= 7'd20) sum = sum - 7'd20;
      epoch_add = sum[LPA_EPOCH_W-1:0];
    end
  endfunction

  // normalization shift: smallest s with v >>> s inside the 15-bit range
  function [LPA_SHIFT_W-1:0] norm_shift;
    input [31:0] value;
    integer shift;
    reg signed [31:0] shifted;
    begin
      norm_shift = LPA_SHIFT_MAX[LPA_SHIFT_W-1:0];
      for (shift = LPA_SHIFT_MAX; shift >= 0; shift = shift - 1) begin
        shifted = $signed(value) >>> shift;
        if (shifted >= -32'sd16384 && shifted <= 32'sd16383) begin
          norm_shift = shift[LPA_SHIFT_W-1:0];
        end
      end
    end
  endfunction

  function [LPA_SHIFT_W-1:0] max_shift;
    input [LPA_SHIFT_W-1:0] first;
    input [LPA_SHIFT_W-1:0] second;
    begin
      max_shift = (first > second) ? first : second;
    end
  endfunction

  function [LPA_NORM_W-1:0] apply_shift;
    input [31:0] value;
    input [LPA_SHIFT_W-1:0] shift;
    reg signed [31:0] shifted;
    begin
      shifted = $signed(value) >>> shift;
      apply_shift = shifted[LPA_NORM_W-1:0];
    end
  endfunction

  // product sign-extended to the integrator and shifted by the filter gain
  function [LPA_INT_W-1:0] filter_term;
    input [2*LPA_COEF_W-1:0] product;
    input [LPA_GAIN_W-1:0] gain;
    reg [LPA_INT_W-1:0] wide;
    begin
      wide = {{(LPA_INT_W - 2 * LPA_COEF_W) {product[2*LPA_COEF_W-1]}}, product};
      filter_term = wide << gain;
    end
  endfunction

  // queue head
  assign head_ch = head_data[LPA_DUMP_CH_LSB+:MGN_CH_W];
  assign head_gen = head_data[LPA_DUMP_GEN_LSB+:MGN_GEN_W];
  assign head_stale = (trk_gen[head_ch*MGN_GEN_W+:MGN_GEN_W] != head_gen);
  assign eng_pop = (eng_state_q == ST_IDLE) & head_valid;
  assign head_pop = eng_pop;

  // configuration of the channel in hand
  assign eng_carr_k = cfg_carr_k[eng_ch_q*32+:32];
  assign eng_carr_f = cfg_carr_f[eng_ch_q*32+:32];
  assign eng_code_k = cfg_code_k[eng_ch_q*32+:32];
  assign eng_override = cfg_override[eng_ch_q];
  assign eng_cg = eng_carr_f[19:16];
  assign eng_dg = eng_carr_f[27:24];
  assign eng_term_c = filter_term(eng_mul_p_q, eng_cg);
  assign eng_term_d = filter_term(eng_mul_p_q, eng_dg);
  assign eng_round = {{(LPA_INT_W - LPA_INT_FRAC) {1'b0}}, 1'b1, {(LPA_INT_FRAC - 1) {1'b0}}};
  assign carr_word = eng_wc_q + eng_term_c + eng_round;
  assign code_word = eng_wd_q + eng_term_d + eng_round;
  assign eng_reseed = ~eng_seen_q[eng_ch_q]
      | (eng_chan_gen_q[eng_ch_q*MGN_GEN_W+:MGN_GEN_W] != eng_gen_q);

  // state RAM
  assign eng_ram_en = eng_pop | (eng_state_q == ST_WRITE);
  assign eng_ram_we = (eng_state_q == ST_WRITE);
  assign eng_ram_addr = eng_pop ? head_ch : eng_ch_q;
  assign eng_ram_wdata = {
    eng_cn_s2_q,
    eng_cn_s1_q,
    eng_cn_shift_q,
    eng_cn_n_q,
    eng_prev_sign_q,
    eng_prev_ms_q,
    eng_prev_valid_q,
    eng_prev_q_q,
    eng_prev_i_q,
    eng_wd_q,
    eng_wc_q
  };

  mgn_ram_1p #(
      .WIDTH (LPA_ST_W),
      .DEPTH (MGN_CHANNELS),
      .ADDR_W(MGN_CH_W)
  ) u_state (
      .clk  (clk),
      .en   (eng_ram_en),
      .we   (eng_ram_we),
      .addr (eng_ram_addr),
      .wdata(eng_ram_wdata),
      .rdata(eng_ram_rdata)
  );

  // CORDIC operands by state
  assign cordic_start = (eng_state_q == ST_P_START) | (eng_state_q == ST_F_START)
      | (eng_state_q == ST_E_START) | (eng_state_q == ST_L_START);
  assign cordic_x = (eng_state_q == ST_P_START) ? eng_in_q
      : (eng_state_q == ST_F_START) ? eng_dot_n_q
      : (eng_state_q == ST_E_START) ? eng_ein_q : eng_lin_q;
  assign cordic_y = (eng_state_q == ST_P_START) ? eng_qn_q
      : (eng_state_q == ST_F_START) ? eng_cross_n_q
      : (eng_state_q == ST_E_START) ? eng_eqn_q : eng_lqn_q;

  mgn_lpa_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (cordic_start),
      .x_in     (cordic_x),
      .y_in     (cordic_y),
      .done     (cordic_done),
      .angle    (cordic_angle),
      .magnitude(cordic_mag)
  );

  // DLL and C/N0 divisions
  assign dll_sum   = {1'b0, eng_me_q} + {1'b0, eng_ml_q};
  assign dll_diff  = (eng_me_q >= eng_ml_q) ? (eng_me_q - eng_ml_q) : (eng_ml_q - eng_me_q);
  assign div_start = (eng_state_q == ST_D_START) & (dll_sum != {(LPA_MAG_W + 1) {1'b0}});
  assign div_num   = {dll_diff, {LPA_DLL_FRAC{1'b0}}};
  assign div_den   = dll_sum;

  mgn_lpa_div #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(DIV_DEN_W)
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (div_start),
      .numerator  (div_num),
      .denominator(div_den),
      .done       (div_done),
      .quotient   (div_quot),
      .remainder  (div_rem_unused)
  );

  // lock detectors
  mgn_lpa_lock u_lock (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (eng_lock_clear_q),
      .start          (eng_state_q == ST_LOCK),
      .channel        (eng_ch_q),
      .phase_error    (eng_ep_q),
      .prompt_i       (eng_pi_q),
      .prompt_q       (eng_pq_q),
      .prompt_shift   (eng_shift_p_q),
      .window_n_in    (eng_cn_n_q),
      .window_shift_in(eng_cn_shift_q),
      .window_s1_in   (eng_cn_s1_q),
      .window_s2_in   (eng_cn_s2_q),
      .cfg_pl_on      (cfg_pl_on),
      .cfg_pl_off     (cfg_pl_off),
      .cfg_pl_shift   (cfg_pl_shift),
      .cfg_cn_log2w   (cfg_cn_log2w),
      .cfg_cn_on      (cfg_cn_on),
      .cfg_cn_off     (cfg_cn_off),
      .done           (lock_done),
      .window_n       (lock_window_n),
      .window_shift   (lock_window_shift),
      .window_s1      (lock_window_s1),
      .window_s2      (lock_window_s2),
      .event_lock     (event_lock),
      .event_loss     (event_loss),
      .event_cn_loss  (event_cn_loss),
      .status_plock   (status_plock),
      .status_clock   (status_clock),
      .status_cn0     (status_cn0),
      .status_lock_avg(status_lock_avg)
  );

  // FLL normalization of (dot, cross)
  assign fll_shift = max_shift(norm_shift(eng_dot_q), norm_shift(eng_cross_q));

  // epoch count after this dump
  assign epoch_next = epoch_add(eng_epoch_q, eng_ms_q);
  assign epoch_stale_next = epoch_add(
      eng_chan_epoch_q[head_ch*LPA_EPOCH_W+:LPA_EPOCH_W], head_data[LPA_DUMP_MS_LSB+:LPA_MS_W]
  );
  assign head_same_gen = eng_seen_q[head_ch]
      & (eng_chan_gen_q[head_ch*MGN_GEN_W+:MGN_GEN_W] == head_gen);

  // a generation that only an OVERRIDE change started keeps its epoch count and bit sync
  assign eng_carry = eng_ovr_valid_q[eng_ch_q] & eng_seen_q[eng_ch_q]
      & (eng_ovr_gen_q[eng_ch_q*MGN_GEN_W+:MGN_GEN_W] == eng_gen_q);
  assign bump_gen_next = (eng_ovr_valid_q[bump_ch]
      ? eng_ovr_gen_q[bump_ch*MGN_GEN_W+:MGN_GEN_W]
      : trk_gen[bump_ch*MGN_GEN_W+:MGN_GEN_W]) + 1'b1;

  // bit sync applies to unaligned 1 ms dumps that follow a 1 ms dump
  assign bs_counts = (eng_ms_q == 5'd1) & ~eng_flags_q[LPA_FLAG_ALIGNED] & eng_prev_valid_q
      & (eng_prev_ms_q == 5'd1) & (eng_pi_q[MGN_CORR_W-1] != eng_prev_sign_q);

  mgn_lpa_bitsync u_bitsync (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (eng_bs_clear_q),
      .update   (eng_bs_update_q),
      .channel  (eng_ch_q),
      .epoch    (eng_epoch_q),
      .count_min(cfg_bs_min),
      .decide   (lpa_bitsync_valid),
      .decide_ch(lpa_bitsync_ch),
      .decide_ms(lpa_bitsync_ms),
      .found    (status_bitsync),
      .found_ms (status_bs_ms)
  );

  assign event_ch = eng_ch_q;
  assign status_seen = eng_seen_q;
  assign status_gen = eng_chan_gen_q;

  // shared multiplier pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_mul_p_q <= {(2 * LPA_COEF_W) {1'b0}};
    end else begin
      eng_mul_p_q <= eng_mul_a_q * eng_mul_b_q;
    end
  end

  // sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state_q       <= ST_IDLE;
      eng_step_q        <= {STEP_W{1'b0}};
      eng_ch_q          <= {MGN_CH_W{1'b0}};
      eng_gen_q         <= {MGN_GEN_W{1'b0}};
      eng_ms_q          <= {LPA_MS_W{1'b0}};
      eng_flags_q       <= {LPA_FLAGS_W{1'b0}};
      eng_ei_q          <= {MGN_CORR_W{1'b0}};
      eng_eq_q          <= {MGN_CORR_W{1'b0}};
      eng_pi_q          <= {MGN_CORR_W{1'b0}};
      eng_pq_q          <= {MGN_CORR_W{1'b0}};
      eng_li_q          <= {MGN_CORR_W{1'b0}};
      eng_lq_q          <= {MGN_CORR_W{1'b0}};
      eng_carr_q        <= {MGN_NCO_W{1'b0}};
      eng_code_q        <= {MGN_NCO_W{1'b0}};
      eng_wc_q          <= {LPA_INT_W{1'b0}};
      eng_wd_q          <= {LPA_INT_W{1'b0}};
      eng_prev_i_q      <= {LPA_NORM_W{1'b0}};
      eng_prev_q_q      <= {LPA_NORM_W{1'b0}};
      eng_prev_valid_q  <= 1'b0;
      eng_prev_ms_q     <= {LPA_MS_W{1'b0}};
      eng_prev_sign_q   <= 1'b0;
      eng_epoch_q       <= {LPA_EPOCH_W{1'b0}};
      eng_chan_epoch_q  <= {(MGN_CHANNELS * LPA_EPOCH_W) {1'b0}};
      eng_ovr_gen_q     <= {(MGN_CHANNELS * MGN_GEN_W) {1'b0}};
      eng_ovr_valid_q   <= {MGN_CHANNELS{1'b0}};
      eng_cn_n_q        <= {LPA_CN_N_W{1'b0}};
      eng_cn_shift_q    <= {LPA_SHIFT_W{1'b0}};
      eng_cn_s1_q       <= {LPA_CN_S1_W{1'b0}};
      eng_cn_s2_q       <= {LPA_CN_S2_W{1'b0}};
      eng_shift_p_q     <= {LPA_SHIFT_W{1'b0}};
      eng_shift_el_q    <= {LPA_SHIFT_W{1'b0}};
      eng_in_q          <= {LPA_NORM_W{1'b0}};
      eng_qn_q          <= {LPA_NORM_W{1'b0}};
      eng_ein_q         <= {LPA_NORM_W{1'b0}};
      eng_eqn_q         <= {LPA_NORM_W{1'b0}};
      eng_lin_q         <= {LPA_NORM_W{1'b0}};
      eng_lqn_q         <= {LPA_NORM_W{1'b0}};
      eng_cross_q       <= 32'd0;
      eng_dot_q         <= 32'd0;
      eng_cross_n_q     <= {LPA_NORM_W{1'b0}};
      eng_dot_n_q       <= {LPA_NORM_W{1'b0}};
      eng_ep_q          <= {LPA_ANGLE_W{1'b0}};
      eng_ef_q          <= {LPA_ANGLE_W{1'b0}};
      eng_me_q          <= {LPA_MAG_W{1'b0}};
      eng_ml_q          <= {LPA_MAG_W{1'b0}};
      eng_ed_q          <= {LPA_ANGLE_W{1'b0}};
      eng_fll_ok_q      <= 1'b0;
      eng_mul_a_q       <= {LPA_COEF_W{1'b0}};
      eng_mul_b_q       <= {LPA_COEF_W{1'b0}};
      eng_seen_q        <= {MGN_CHANNELS{1'b0}};
      eng_chan_gen_q    <= {(MGN_CHANNELS * MGN_GEN_W) {1'b0}};
      eng_bs_clear_q    <= 1'b0;
      eng_lock_clear_q  <= 1'b0;
      eng_bs_update_q   <= 1'b0;
      lpa_nco_valid     <= 1'b0;
      lpa_nco_ch        <= {MGN_CH_W{1'b0}};
      lpa_nco_gen       <= {MGN_GEN_W{1'b0}};
      lpa_nco_carr_freq <= {MGN_NCO_W{1'b0}};
      lpa_nco_code_freq <= {MGN_NCO_W{1'b0}};
      event_pop         <= 1'b0;
      event_stale       <= 1'b0;
      event_gap         <= 1'b0;
    end else begin
      lpa_nco_valid    <= 1'b0;
      event_pop        <= 1'b0;
      event_stale      <= 1'b0;
      event_gap        <= 1'b0;
      eng_bs_clear_q   <= 1'b0;
      eng_lock_clear_q <= 1'b0;
      eng_bs_update_q  <= 1'b0;

      case (eng_state_q)
        ST_IDLE: begin
          if (head_valid) begin
            event_pop   <= 1'b1;
            eng_ch_q    <= head_ch;
            eng_gen_q   <= head_gen;
            eng_ms_q    <= head_data[LPA_DUMP_MS_LSB+:LPA_MS_W];
            eng_flags_q <= head_data[LPA_DUMP_FLAGS_LSB+:LPA_FLAGS_W];
            eng_ei_q    <= head_data[LPA_DUMP_EI_LSB+:MGN_CORR_W];
            eng_eq_q    <= head_data[LPA_DUMP_EQ_LSB+:MGN_CORR_W];
            eng_pi_q    <= head_data[LPA_DUMP_PI_LSB+:MGN_CORR_W];
            eng_pq_q    <= head_data[LPA_DUMP_PQ_LSB+:MGN_CORR_W];
            eng_li_q    <= head_data[LPA_DUMP_LI_LSB+:MGN_CORR_W];
            eng_lq_q    <= head_data[LPA_DUMP_LQ_LSB+:MGN_CORR_W];
            eng_carr_q  <= head_data[LPA_DUMP_CARR_LSB+:MGN_NCO_W];
            eng_code_q  <= head_data[LPA_DUMP_CODE_LSB+:MGN_NCO_W];
            if (head_stale) begin
              event_stale <= 1'b1;
              if (head_same_gen) begin
                eng_chan_epoch_q[head_ch*LPA_EPOCH_W+:LPA_EPOCH_W] <= epoch_stale_next;
              end
            end else begin
              eng_state_q <= ST_READ;
            end
          end
        end

        ST_READ: begin
          eng_shift_p_q <= max_shift(norm_shift(eng_pi_q), norm_shift(eng_pq_q));
          eng_shift_el_q <= max_shift(
              max_shift(
                  norm_shift(eng_ei_q), norm_shift(eng_eq_q)
              ),
              max_shift(
                  norm_shift(eng_li_q), norm_shift(eng_lq_q))
          );
          eng_state_q <= ST_LOAD;
        end

        ST_LOAD: begin
          if (eng_reseed) begin
            eng_wc_q <= {eng_carr_q, {LPA_INT_FRAC{1'b0}}};
            eng_wd_q <= {eng_code_q, {LPA_INT_FRAC{1'b0}}};
            eng_prev_i_q <= {LPA_NORM_W{1'b0}};
            eng_prev_q_q <= {LPA_NORM_W{1'b0}};
            eng_prev_valid_q <= 1'b0;
            eng_prev_ms_q <= {LPA_MS_W{1'b0}};
            eng_prev_sign_q <= 1'b0;
            eng_epoch_q <= eng_carry ? eng_chan_epoch_q[eng_ch_q*LPA_EPOCH_W+:LPA_EPOCH_W]
                                     : LPA_EPOCH_FIRST[LPA_EPOCH_W-1:0];
            eng_ovr_valid_q[eng_ch_q] <= 1'b0;
            eng_cn_n_q <= {LPA_CN_N_W{1'b0}};
            eng_cn_shift_q <= {LPA_SHIFT_W{1'b0}};
            eng_cn_s1_q <= {LPA_CN_S1_W{1'b0}};
            eng_cn_s2_q <= {LPA_CN_S2_W{1'b0}};
            eng_seen_q[eng_ch_q] <= 1'b1;
            eng_chan_gen_q[eng_ch_q*MGN_GEN_W+:MGN_GEN_W] <= eng_gen_q;
            eng_bs_clear_q <= ~eng_carry;
            eng_lock_clear_q <= 1'b1;
          end else begin
            eng_wc_q         <= eng_ram_rdata[LPA_ST_WC_LSB+:LPA_INT_W];
            eng_wd_q         <= eng_ram_rdata[LPA_ST_WD_LSB+:LPA_INT_W];
            eng_prev_i_q     <= eng_ram_rdata[LPA_ST_PREV_I_LSB+:LPA_NORM_W];
            eng_prev_q_q     <= eng_ram_rdata[LPA_ST_PREV_Q_LSB+:LPA_NORM_W];
            eng_prev_valid_q <= eng_ram_rdata[LPA_ST_PREV_VALID];
            eng_prev_ms_q    <= eng_ram_rdata[LPA_ST_PREV_MS_LSB+:LPA_MS_W];
            eng_prev_sign_q  <= eng_ram_rdata[LPA_ST_PREV_SIGN];
            eng_epoch_q      <= eng_chan_epoch_q[eng_ch_q*LPA_EPOCH_W+:LPA_EPOCH_W];
            eng_cn_n_q       <= eng_ram_rdata[LPA_ST_CN_N_LSB+:LPA_CN_N_W];
            eng_cn_shift_q   <= eng_ram_rdata[LPA_ST_CN_SHIFT_LSB+:LPA_SHIFT_W];
            eng_cn_s1_q      <= eng_ram_rdata[LPA_ST_CN_S1_LSB+:LPA_CN_S1_W];
            eng_cn_s2_q      <= eng_ram_rdata[LPA_ST_CN_S2_LSB+:LPA_CN_S2_W];
          end
          if (eng_flags_q[LPA_FLAG_GAP]) begin
            event_gap        <= 1'b1;
            eng_prev_valid_q <= 1'b0;
            eng_state_q      <= ST_WRITE;
          end else begin
            eng_state_q <= ST_NORM;
          end
        end

        ST_NORM: begin
          eng_in_q     <= apply_shift(eng_pi_q, eng_shift_p_q);
          eng_qn_q     <= apply_shift(eng_pq_q, eng_shift_p_q);
          eng_ein_q    <= apply_shift(eng_ei_q, eng_shift_el_q);
          eng_eqn_q    <= apply_shift(eng_eq_q, eng_shift_el_q);
          eng_lin_q    <= apply_shift(eng_li_q, eng_shift_el_q);
          eng_lqn_q    <= apply_shift(eng_lq_q, eng_shift_el_q);
          eng_fll_ok_q <= eng_prev_valid_q & (eng_prev_ms_q == eng_ms_q);
          eng_state_q  <= ST_P_START;
        end

        ST_P_START: begin
          eng_state_q <= ST_P_WAIT;
        end

        ST_P_WAIT: begin
          eng_step_q <= {STEP_W{1'b0}};
          if (cordic_done) begin
            eng_ep_q <= cordic_angle;
            if (eng_fll_ok_q) begin
              eng_state_q <= ST_FLL_MUL;
            end else begin
              eng_ef_q    <= {LPA_ANGLE_W{1'b0}};
              eng_state_q <= ST_E_START;
            end
          end
        end

        // cross = Ip*Qn - Qp*In, dot = Ip*In + Qp*Qn
        ST_FLL_MUL: begin
          eng_step_q <= eng_step_q + 1'b1;
          case (eng_step_q)
            3'd0: begin
              eng_mul_a_q <= {eng_prev_i_q[LPA_NORM_W-1], eng_prev_i_q};
              eng_mul_b_q <= {eng_qn_q[LPA_NORM_W-1], eng_qn_q};
            end
            3'd1: begin
              eng_mul_a_q <= {eng_prev_q_q[LPA_NORM_W-1], eng_prev_q_q};
              eng_mul_b_q <= {eng_in_q[LPA_NORM_W-1], eng_in_q};
            end
            3'd2: begin
              eng_mul_a_q <= {eng_prev_i_q[LPA_NORM_W-1], eng_prev_i_q};
              eng_mul_b_q <= {eng_in_q[LPA_NORM_W-1], eng_in_q};
              eng_cross_q <= eng_mul_p_q;
            end
            3'd3: begin
              eng_mul_a_q <= {eng_prev_q_q[LPA_NORM_W-1], eng_prev_q_q};
              eng_mul_b_q <= {eng_qn_q[LPA_NORM_W-1], eng_qn_q};
              eng_cross_q <= eng_cross_q - eng_mul_p_q;
            end
            3'd4: begin
              eng_dot_q <= eng_mul_p_q;
            end
            default: begin
              eng_dot_q   <= eng_dot_q + eng_mul_p_q;
              eng_state_q <= ST_FLL_NORM;
            end
          endcase
        end

        ST_FLL_NORM: begin
          eng_dot_n_q   <= apply_shift(eng_dot_q, fll_shift);
          eng_cross_n_q <= apply_shift(eng_cross_q, fll_shift);
          eng_state_q   <= ST_F_START;
        end

        ST_F_START: begin
          eng_state_q <= ST_F_WAIT;
        end

        ST_F_WAIT: begin
          if (cordic_done) begin
            eng_ef_q    <= cordic_angle;
            eng_state_q <= ST_E_START;
          end
        end

        ST_E_START: begin
          eng_state_q <= ST_E_WAIT;
        end

        ST_E_WAIT: begin
          if (cordic_done) begin
            eng_me_q    <= cordic_mag;
            eng_state_q <= ST_L_START;
          end
        end

        ST_L_START: begin
          eng_state_q <= ST_L_WAIT;
        end

        ST_L_WAIT: begin
          if (cordic_done) begin
            eng_ml_q    <= cordic_mag;
            eng_state_q <= ST_D_START;
          end
        end

        ST_D_START: begin
          if (dll_sum == {(LPA_MAG_W + 1) {1'b0}}) begin
            eng_ed_q    <= {LPA_ANGLE_W{1'b0}};
            eng_state_q <= ST_FILT;
          end else begin
            eng_state_q <= ST_D_WAIT;
          end
          eng_step_q <= {STEP_W{1'b0}};
        end

        ST_D_WAIT: begin
          if (div_done) begin
            if (div_quot > {{(DIV_NUM_W - 15) {1'b0}}, 15'h7FFF}) begin
              eng_ed_q <= (eng_me_q >= eng_ml_q) ? LPA_DLL_MAX[LPA_ANGLE_W-1:0]
                                                 : -LPA_DLL_MAX[LPA_ANGLE_W-1:0];
            end else if (eng_me_q >= eng_ml_q) begin
              eng_ed_q <= div_quot[LPA_ANGLE_W-1:0];
            end else begin
              eng_ed_q <= ~div_quot[LPA_ANGLE_W-1:0] + 1'b1;
            end
            eng_state_q <= ST_FILT;
          end
        end

        // carrier then code filter; the products arrive two steps after their operands
        ST_FILT: begin
          eng_step_q <= eng_step_q + 1'b1;
          if (eng_override) begin
            eng_step_q  <= {STEP_W{1'b0}};
            eng_state_q <= ST_LOCK;
          end else begin
            case (eng_step_q)
              3'd0: begin
                eng_mul_a_q <= eng_ep_q;
                eng_mul_b_q <= eng_carr_k[31:16];
              end
              3'd1: begin
                eng_mul_a_q <= eng_ef_q;
                eng_mul_b_q <= eng_carr_f[15:0];
              end
              3'd2: begin
                eng_mul_a_q <= eng_ep_q;
                eng_mul_b_q <= eng_carr_k[15:0];
                eng_wc_q    <= eng_wc_q + eng_term_c;
              end
              3'd3: begin
                eng_mul_a_q <= eng_ed_q;
                eng_mul_b_q <= eng_code_k[31:16];
                eng_wc_q    <= eng_wc_q + eng_term_c;
              end
              3'd4: begin
                eng_mul_a_q <= eng_ed_q;
                eng_mul_b_q <= eng_code_k[15:0];
                lpa_nco_carr_freq <= carr_word[LPA_INT_FRAC+:MGN_NCO_W];
              end
              3'd5: begin
                eng_wd_q <= eng_wd_q + eng_term_d;
              end
              default: begin
                lpa_nco_valid     <= 1'b1;
                lpa_nco_ch        <= eng_ch_q;
                lpa_nco_gen       <= eng_gen_q;
                lpa_nco_code_freq <= code_word[LPA_INT_FRAC+:MGN_NCO_W];
                eng_step_q        <= {STEP_W{1'b0}};
                eng_state_q       <= ST_LOCK;
              end
            endcase
          end
        end

        ST_LOCK: begin
          eng_state_q <= ST_LOCK_WAIT;
        end

        ST_LOCK_WAIT: begin
          if (lock_done) begin
            eng_cn_n_q     <= lock_window_n;
            eng_cn_shift_q <= lock_window_shift;
            eng_cn_s1_q    <= lock_window_s1;
            eng_cn_s2_q    <= lock_window_s2;
            eng_state_q    <= ST_BITSYNC;
          end
        end

        ST_BITSYNC: begin
          eng_bs_update_q  <= bs_counts;
          eng_prev_i_q     <= eng_in_q;
          eng_prev_q_q     <= eng_qn_q;
          eng_prev_valid_q <= 1'b1;
          eng_prev_ms_q    <= eng_ms_q;
          eng_prev_sign_q  <= eng_pi_q[MGN_CORR_W-1];
          eng_state_q      <= ST_WRITE;
        end

        ST_WRITE: begin
          eng_epoch_q <= epoch_next;
          eng_chan_epoch_q[eng_ch_q*LPA_EPOCH_W+:LPA_EPOCH_W] <= epoch_next;
          eng_state_q <= ST_IDLE;
        end

        default: begin
          eng_state_q <= ST_IDLE;
        end
      endcase

      // generations started by OVERRIDE changes
      if (taken_valid) begin
        eng_ovr_valid_q[taken_ch] <= 1'b0;
      end
      if (bump_valid) begin
        eng_ovr_gen_q[bump_ch*MGN_GEN_W+:MGN_GEN_W] <= bump_gen_next;
        eng_ovr_valid_q[bump_ch] <= 1'b1;
      end
    end
  end

endmodule
