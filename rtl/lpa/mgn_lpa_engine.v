// Loop-assist engine. We take one dump at a time from the queue, drop it if
// its generation is stale, and read the channel's state word. A fixed sequence
// then steps the discriminators, the loop filters and NCO write, the lock
// detectors and the bit-sync update before the state word is written back.
// One 16x16 multiplier with registered operands and product serves the FLL
// products and the filters.
module mgn_lpa_engine (
    input  wire         clk,
    input  wire         rst_n,
    // queue head
    input  wire         head_valid,
    input  wire [409:0] head_data,
    output wire         head_pop,
    input  wire [ 95:0] trk_gen,
    input  wire         bump_valid,
    input  wire [  4:0] bump_ch,
    input  wire         taken_valid,
    input  wire [  4:0] taken_ch,
    // configuration
    input  wire         cfg_hold,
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
    output wire         event_aligned,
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

  // sequence
  reg        [               4:0] eng_state_q;
  reg        [LPA_SEQ_STEP_W-1:0] eng_step_q;

  // dump fields
  reg        [      MGN_CH_W-1:0] eng_ch_q;
  reg        [     MGN_GEN_W-1:0] eng_gen_q;
  reg        [      LPA_MS_W-1:0] eng_ms_q;
  reg        [   LPA_FLAGS_W-1:0] eng_flags_q;
  reg        [   LPA_EPOCH_W-1:0] eng_epoch_q;
  reg                             eng_lost_q;
  reg        [    MGN_CORR_W-1:0] eng_ei_q;
  reg        [    MGN_CORR_W-1:0] eng_eq_q;
  reg        [    MGN_CORR_W-1:0] eng_pi_q;
  reg        [    MGN_CORR_W-1:0] eng_pq_q;
  reg        [    MGN_CORR_W-1:0] eng_li_q;
  reg        [    MGN_CORR_W-1:0] eng_lq_q;
  reg        [     MGN_NCO_W-1:0] eng_carr_q;
  reg        [     MGN_NCO_W-1:0] eng_code_q;

  // channel state word
  reg        [     LPA_INT_W-1:0] eng_wc_q;
  reg        [     LPA_INT_W-1:0] eng_wd_q;
  reg        [    LPA_NORM_W-1:0] eng_prev_i_q;
  reg        [    LPA_NORM_W-1:0] eng_prev_q_q;
  reg                             eng_prev_valid_q;
  reg        [      LPA_MS_W-1:0] eng_prev_ms_q;
  reg                             eng_prev_sign_q;
  reg        [    LPA_CN_N_W-1:0] eng_cn_n_q;
  reg        [   LPA_SHIFT_W-1:0] eng_cn_shift_q;
  reg        [   LPA_CN_S1_W-1:0] eng_cn_s1_q;
  reg        [   LPA_CN_S2_W-1:0] eng_cn_s2_q;
  reg        [   LPA_CN_S3_W-1:0] eng_cn_s3_q;

  // discriminators
  wire       [    LPA_COEF_W-1:0] disc_mul_a;
  wire       [    LPA_COEF_W-1:0] disc_mul_b;
  wire                            disc_cordic_done;
  wire                            disc_div_done;
  wire                            disc_fll_ok;
  wire                            disc_dll_zero;
  wire       [    LPA_NORM_W-1:0] disc_prompt_i_norm;
  wire       [    LPA_NORM_W-1:0] disc_prompt_q_norm;
  wire       [   LPA_SHIFT_W-1:0] disc_prompt_shift;
  wire       [   LPA_ANGLE_W-1:0] disc_phase_error;
  wire       [   LPA_ANGLE_W-1:0] disc_freq_error;
  wire       [   LPA_ANGLE_W-1:0] disc_code_error;

  // shared multiplier
  reg signed [    LPA_COEF_W-1:0] eng_mul_a_q;
  reg signed [    LPA_COEF_W-1:0] eng_mul_b_q;
  reg signed [  2*LPA_COEF_W-1:0] eng_mul_p_q;

  // lock detectors and bit sync
  reg                             eng_bs_clear_q;
  reg                             eng_lock_clear_q;
  wire                            lock_done;
  wire       [    LPA_CN_N_W-1:0] lock_window_n;
  wire       [   LPA_SHIFT_W-1:0] lock_window_shift;
  wire       [   LPA_CN_S1_W-1:0] lock_window_s1;
  wire       [   LPA_CN_S2_W-1:0] lock_window_s2;
  wire       [   LPA_CN_S3_W-1:0] lock_window_s3;
  reg                             eng_bs_update_q;
  reg                             eng_bs_align_q;

  wire                            chan_reseed;
  wire                            chan_carry;

  wire       [      MGN_CH_W-1:0] head_ch;
  wire       [     MGN_GEN_W-1:0] head_gen;
  wire                            head_stale;
  wire                            eng_pop;

  wire       [      LPA_ST_W-1:0] eng_ram_rdata;
  wire       [      LPA_ST_W-1:0] eng_ram_wdata;
  wire                            eng_ram_en;
  wire                            eng_ram_we;
  wire       [      MGN_CH_W-1:0] eng_ram_addr;

  wire       [              31:0] eng_carr_k;
  wire       [              31:0] eng_carr_f;
  wire       [              31:0] eng_code_k;
  wire                            eng_override;
  wire       [    LPA_GAIN_W-1:0] eng_cg;
  wire       [    LPA_GAIN_W-1:0] eng_dg;
  wire       [     LPA_INT_W-1:0] eng_term_c;
  wire       [     LPA_INT_W-1:0] eng_term_d;
  wire       [     LPA_INT_W-1:0] eng_round;
  wire       [     LPA_INT_W-1:0] carr_word;
  wire       [     LPA_INT_W-1:0] code_word;

  wire                            bs_counts;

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
  assign eng_pop = (eng_state_q == LPA_SEQ_IDLE) & head_valid & ~cfg_hold;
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

  // state RAM
  assign eng_ram_en = eng_pop | (eng_state_q == LPA_SEQ_WRITE);
  assign eng_ram_we = (eng_state_q == LPA_SEQ_WRITE);
  assign eng_ram_addr = eng_pop ? head_ch : eng_ch_q;
  assign eng_ram_wdata = {
    eng_cn_s3_q,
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
      .rst_n(rst_n),
      .en   (eng_ram_en),
      .we   (eng_ram_we),
      .addr (eng_ram_addr),
      .wdata(eng_ram_wdata),
      .rdata(eng_ram_rdata)
  );

  // discriminators
  mgn_lpa_disc u_disc (
      .clk          (clk),
      .rst_n        (rst_n),
      .seq_state    (eng_state_q),
      .seq_step     (eng_step_q),
      .early_i      (eng_ei_q),
      .early_q      (eng_eq_q),
      .prompt_i     (eng_pi_q),
      .prompt_q     (eng_pq_q),
      .late_i       (eng_li_q),
      .late_q       (eng_lq_q),
      .dump_ms      (eng_ms_q),
      .prev_i       (eng_prev_i_q),
      .prev_q       (eng_prev_q_q),
      .prev_valid   (eng_prev_valid_q),
      .prev_ms      (eng_prev_ms_q),
      .mul_a        (disc_mul_a),
      .mul_b        (disc_mul_b),
      .mul_product  (eng_mul_p_q),
      .cordic_done  (disc_cordic_done),
      .div_done     (disc_div_done),
      .fll_ok       (disc_fll_ok),
      .dll_zero     (disc_dll_zero),
      .prompt_i_norm(disc_prompt_i_norm),
      .prompt_q_norm(disc_prompt_q_norm),
      .prompt_shift (disc_prompt_shift),
      .phase_error  (disc_phase_error),
      .freq_error   (disc_freq_error),
      .code_error   (disc_code_error)
  );

  // lock detectors
  mgn_lpa_lock u_lock (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (eng_lock_clear_q),
      .start          (eng_state_q == LPA_SEQ_LOCK),
      .channel        (eng_ch_q),
      .phase_error    (disc_phase_error),
      .prompt_i       (eng_pi_q),
      .prompt_q       (eng_pq_q),
      .prompt_shift   (disc_prompt_shift),
      .dump_ms        (eng_ms_q),
      .window_n_in    (eng_cn_n_q),
      .window_shift_in(eng_cn_shift_q),
      .window_s1_in   (eng_cn_s1_q),
      .window_s2_in   (eng_cn_s2_q),
      .window_s3_in   (eng_cn_s3_q),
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
      .window_s3      (lock_window_s3),
      .event_lock     (event_lock),
      .event_loss     (event_loss),
      .event_cn_loss  (event_cn_loss),
      .status_plock   (status_plock),
      .status_clock   (status_clock),
      .status_cn0     (status_cn0),
      .status_lock_avg(status_lock_avg)
  );

  // channel bookkeeping
  mgn_lpa_chan u_chan (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (eng_state_q == LPA_SEQ_LOAD),
      .dump_ch    (eng_ch_q),
      .dump_gen   (eng_gen_q),
      .reseed     (chan_reseed),
      .carry      (chan_carry),
      .trk_gen    (trk_gen),
      .bump_valid (bump_valid),
      .bump_ch    (bump_ch),
      .taken_valid(taken_valid),
      .taken_ch   (taken_ch),
      .status_seen(status_seen),
      .status_gen (status_gen)
  );

  // bit sync applies to unaligned 1 ms dumps that follow a 1 ms dump
  assign bs_counts = (eng_ms_q == 5'd1) & ~eng_flags_q[LPA_FLAG_ALIGNED] & eng_prev_valid_q
      & (eng_prev_ms_q == 5'd1) & (eng_pi_q[MGN_CORR_W-1] != eng_prev_sign_q);

  mgn_lpa_bitsync u_bitsync (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (eng_bs_clear_q),
      .update   (eng_bs_update_q),
      .align    (eng_bs_align_q),
      .channel  (eng_ch_q),
      .epoch    (eng_epoch_q),
      .count_min(cfg_bs_min),
      .decide   (lpa_bitsync_valid),
      .decide_ch(lpa_bitsync_ch),
      .decide_ms(lpa_bitsync_ms),
      .aligned  (event_aligned),
      .found    (status_bitsync),
      .found_ms (status_bs_ms)
  );

  assign event_ch = eng_ch_q;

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
      eng_state_q       <= LPA_SEQ_IDLE;
      eng_step_q        <= {LPA_SEQ_STEP_W{1'b0}};
      eng_ch_q          <= {MGN_CH_W{1'b0}};
      eng_gen_q         <= {MGN_GEN_W{1'b0}};
      eng_ms_q          <= {LPA_MS_W{1'b0}};
      eng_flags_q       <= {LPA_FLAGS_W{1'b0}};
      eng_epoch_q       <= {LPA_EPOCH_W{1'b0}};
      eng_lost_q        <= 1'b0;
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
      eng_cn_n_q        <= {LPA_CN_N_W{1'b0}};
      eng_cn_shift_q    <= {LPA_SHIFT_W{1'b0}};
      eng_cn_s1_q       <= {LPA_CN_S1_W{1'b0}};
      eng_cn_s2_q       <= {LPA_CN_S2_W{1'b0}};
      eng_cn_s3_q       <= {LPA_CN_S3_W{1'b0}};
      eng_mul_a_q       <= {LPA_COEF_W{1'b0}};
      eng_mul_b_q       <= {LPA_COEF_W{1'b0}};
      eng_bs_clear_q    <= 1'b0;
      eng_lock_clear_q  <= 1'b0;
      eng_bs_update_q   <= 1'b0;
      eng_bs_align_q    <= 1'b0;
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
      eng_bs_align_q   <= 1'b0;

      case (eng_state_q)
        LPA_SEQ_IDLE: begin
          if (eng_pop) begin
            event_pop   <= 1'b1;
            eng_ch_q    <= head_ch;
            eng_gen_q   <= head_gen;
            eng_ms_q    <= head_data[LPA_DUMP_MS_LSB+:LPA_MS_W];
            eng_flags_q <= head_data[LPA_DUMP_FLAGS_LSB+:LPA_FLAGS_W];
            eng_epoch_q <= head_data[LPA_DUMP_EPOCH_LSB+:LPA_EPOCH_W];
            eng_lost_q  <= head_data[LPA_DUMP_LOST];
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
            end else begin
              eng_state_q <= LPA_SEQ_READ;
            end
          end
        end

        LPA_SEQ_READ: eng_state_q <= LPA_SEQ_LOAD;

        LPA_SEQ_LOAD: begin
          if (chan_reseed) begin
            eng_wc_q <= {eng_carr_q, {LPA_INT_FRAC{1'b0}}};
            eng_wd_q <= {eng_code_q, {LPA_INT_FRAC{1'b0}}};
            eng_prev_i_q <= {LPA_NORM_W{1'b0}};
            eng_prev_q_q <= {LPA_NORM_W{1'b0}};
            eng_prev_valid_q <= 1'b0;
            eng_prev_ms_q <= {LPA_MS_W{1'b0}};
            eng_prev_sign_q <= 1'b0;
            eng_cn_n_q <= {LPA_CN_N_W{1'b0}};
            eng_cn_shift_q <= {LPA_SHIFT_W{1'b0}};
            eng_cn_s1_q <= {LPA_CN_S1_W{1'b0}};
            eng_cn_s2_q <= {LPA_CN_S2_W{1'b0}};
            eng_cn_s3_q <= {LPA_CN_S3_W{1'b0}};
            eng_bs_clear_q <= ~chan_carry;
            eng_lock_clear_q <= 1'b1;
          end else begin
            eng_wc_q         <= eng_ram_rdata[LPA_ST_WC_LSB+:LPA_INT_W];
            eng_wd_q         <= eng_ram_rdata[LPA_ST_WD_LSB+:LPA_INT_W];
            eng_prev_i_q     <= eng_ram_rdata[LPA_ST_PREV_I_LSB+:LPA_NORM_W];
            eng_prev_q_q     <= eng_ram_rdata[LPA_ST_PREV_Q_LSB+:LPA_NORM_W];
            eng_prev_valid_q <= eng_ram_rdata[LPA_ST_PREV_VALID];
            eng_prev_ms_q    <= eng_ram_rdata[LPA_ST_PREV_MS_LSB+:LPA_MS_W];
            eng_prev_sign_q  <= eng_ram_rdata[LPA_ST_PREV_SIGN];
            eng_cn_n_q       <= eng_ram_rdata[LPA_ST_CN_N_LSB+:LPA_CN_N_W];
            eng_cn_shift_q   <= eng_ram_rdata[LPA_ST_CN_SHIFT_LSB+:LPA_SHIFT_W];
            eng_cn_s1_q      <= eng_ram_rdata[LPA_ST_CN_S1_LSB+:LPA_CN_S1_W];
            eng_cn_s2_q      <= eng_ram_rdata[LPA_ST_CN_S2_LSB+:LPA_CN_S2_W];
            eng_cn_s3_q      <= eng_ram_rdata[LPA_ST_CN_S3_LSB+:LPA_CN_S3_W];
          end
          if (eng_lost_q) begin
            eng_prev_valid_q <= 1'b0;
          end
          if (eng_flags_q[LPA_FLAG_GAP]) begin
            event_gap        <= 1'b1;
            eng_prev_valid_q <= 1'b0;
            eng_state_q      <= LPA_SEQ_WRITE;
          end else begin
            eng_state_q <= LPA_SEQ_NORM;
          end
        end

        LPA_SEQ_NORM: eng_state_q <= LPA_SEQ_P_START;

        LPA_SEQ_P_START: eng_state_q <= LPA_SEQ_P_WAIT;

        LPA_SEQ_P_WAIT: begin
          eng_step_q <= {LPA_SEQ_STEP_W{1'b0}};
          if (disc_cordic_done) begin
            eng_state_q <= disc_fll_ok ? LPA_SEQ_FLL_MUL : LPA_SEQ_E_START;
          end
        end

        // four FLL products, the last arriving two steps after its operands
        LPA_SEQ_FLL_MUL: begin
          eng_step_q <= eng_step_q + 1'b1;
          if (eng_step_q <= 3'd3) begin
            eng_mul_a_q <= disc_mul_a;
            eng_mul_b_q <= disc_mul_b;
          end
          if (eng_step_q >= 3'd5) begin
            eng_state_q <= LPA_SEQ_FLL_NORM;
          end
        end

        LPA_SEQ_FLL_NORM: eng_state_q <= LPA_SEQ_F_START;

        LPA_SEQ_F_START: eng_state_q <= LPA_SEQ_F_WAIT;

        LPA_SEQ_F_WAIT: begin
          if (disc_cordic_done) begin
            eng_state_q <= LPA_SEQ_E_START;
          end
        end

        LPA_SEQ_E_START: eng_state_q <= LPA_SEQ_E_WAIT;

        LPA_SEQ_E_WAIT: begin
          if (disc_cordic_done) begin
            eng_state_q <= LPA_SEQ_L_START;
          end
        end

        LPA_SEQ_L_START: eng_state_q <= LPA_SEQ_L_WAIT;

        LPA_SEQ_L_WAIT: begin
          if (disc_cordic_done) begin
            eng_state_q <= LPA_SEQ_D_START;
          end
        end

        LPA_SEQ_D_START: begin
          eng_state_q <= disc_dll_zero ? LPA_SEQ_FILT : LPA_SEQ_D_WAIT;
          eng_step_q  <= {LPA_SEQ_STEP_W{1'b0}};
        end

        LPA_SEQ_D_WAIT: begin
          if (disc_div_done) begin
            eng_state_q <= LPA_SEQ_FILT;
          end
        end

        // carrier then code filter; the products arrive two steps after their operands
        LPA_SEQ_FILT: begin
          eng_step_q <= eng_step_q + 1'b1;
          if (eng_override) begin
            eng_step_q  <= {LPA_SEQ_STEP_W{1'b0}};
            eng_state_q <= LPA_SEQ_LOCK;
          end else begin
            case (eng_step_q)
              3'd0: begin
                eng_mul_a_q <= disc_phase_error;
                eng_mul_b_q <= eng_carr_k[31:16];
              end
              3'd1: begin
                eng_mul_a_q <= disc_freq_error;
                eng_mul_b_q <= eng_carr_f[15:0];
              end
              3'd2: begin
                eng_mul_a_q <= disc_phase_error;
                eng_mul_b_q <= eng_carr_k[15:0];
                eng_wc_q    <= eng_wc_q + eng_term_c;
              end
              3'd3: begin
                eng_mul_a_q <= disc_code_error;
                eng_mul_b_q <= eng_code_k[31:16];
                eng_wc_q    <= eng_wc_q + eng_term_c;
              end
              3'd4: begin
                eng_mul_a_q <= disc_code_error;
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
                eng_step_q        <= {LPA_SEQ_STEP_W{1'b0}};
                eng_state_q       <= LPA_SEQ_LOCK;
              end
            endcase
          end
        end

        LPA_SEQ_LOCK: eng_state_q <= LPA_SEQ_LOCK_WAIT;

        LPA_SEQ_LOCK_WAIT: begin
          if (lock_done) begin
            eng_cn_n_q     <= lock_window_n;
            eng_cn_shift_q <= lock_window_shift;
            eng_cn_s1_q    <= lock_window_s1;
            eng_cn_s2_q    <= lock_window_s2;
            eng_cn_s3_q    <= lock_window_s3;
            eng_state_q    <= LPA_SEQ_BITSYNC;
          end
        end

        LPA_SEQ_BITSYNC: begin
          eng_bs_update_q  <= bs_counts;
          eng_bs_align_q   <= eng_flags_q[LPA_FLAG_ALIGNED];
          eng_prev_i_q     <= disc_prompt_i_norm;
          eng_prev_q_q     <= disc_prompt_q_norm;
          eng_prev_valid_q <= 1'b1;
          eng_prev_ms_q    <= eng_ms_q;
          eng_prev_sign_q  <= eng_pi_q[MGN_CORR_W-1];
          eng_state_q      <= LPA_SEQ_WRITE;
        end

        LPA_SEQ_WRITE: eng_state_q <= LPA_SEQ_IDLE;

        default: begin
          eng_state_q <= LPA_SEQ_IDLE;
        end
      endcase
    end
  end

endmodule
