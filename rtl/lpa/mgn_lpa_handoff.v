// Hand-off. The unit keeps the job fields of the last two jobs and the peaks
// of the last four reports from the report tap. A command names a report and
// a peak; a short sequence on one shift-add multiplier and one restoring
// divider then derives the start tick, code phase and NCO words, loads the
// channel through mgn_trk and waits for its answer.
module mgn_lpa_handoff (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  47:0] fe_tick,
    // job and report taps
    input  wire          ctl_job_start,
    input  wire [1023:0] ctl_job_desc,
    input  wire [  31:0] ctl_job_seq,
    input  wire          ctl_rpt_tap_valid,
    input  wire [   4:0] ctl_rpt_tap_idx,
    input  wire [  63:0] ctl_rpt_tap_word,
    // command
    input  wire          cmd_go,
    input  wire [   4:0] cmd_ch,
    input  wire [   2:0] cmd_peak,
    input  wire [  31:0] cmd_seq,
    input  wire [  23:0] cfg_margin,
    input  wire [  31:0] cfg_ratio,
    // load to tracking
    output reg           lpa_ho_valid,
    output reg  [   4:0] lpa_ho_ch,
    output reg  [  47:0] lpa_ho_tick,
    output reg  [  19:0] lpa_ho_chip,
    output reg  [  31:0] lpa_ho_code_phase,
    output reg  [  31:0] lpa_ho_code_freq,
    output reg  [  31:0] lpa_ho_carr_freq,
    output wire [  31:0] lpa_ho_carr_phase,
    input  wire          trk_ho_ack,
    input  wire [   2:0] trk_ho_err,
    // status
    output wire          busy,
    output reg  [   3:0] result,
    output reg           event_done,
    output reg           event_err,
    output reg           taken,
    output wire [   4:0] taken_ch,
    output wire [   3:0] kept_complete,
    output wire [   3:0] kept_job,
    output wire [ 127:0] kept_seq
);

  `include "mgn_defs.vh"
  `include "mgn_lpa_defs.vh"
  `include "mgn_tick.vh"

  localparam [4:0] HO_IDLE = 5'd0;
  localparam [4:0] HO_LOOKUP = 5'd1;
  localparam [4:0] HO_MOD10 = 5'd2;
  localparam [4:0] HO_SREF = 5'd3;
  localparam [4:0] HO_SFWD = 5'd4;
  localparam [4:0] HO_FREF = 5'd5;
  localparam [4:0] HO_FSTART = 5'd6;
  localparam [4:0] HO_CJOB = 5'd7;
  localparam [4:0] HO_CREF = 5'd8;
  localparam [4:0] HO_CSTART = 5'd9;
  localparam [4:0] HO_XMUL = 5'd10;
  localparam [4:0] HO_XMOD = 5'd11;
  localparam [4:0] HO_AMUL = 5'd12;
  localparam [4:0] HO_AMOD = 5'd13;
  localparam [4:0] HO_PHASE = 5'd14;
  localparam [4:0] HO_SEND = 5'd15;
  localparam [4:0] HO_WAIT = 5'd16;

  localparam integer DIV_NUM_W = MGN_TICK_W;
  localparam integer DIV_DEN_W = MGN_CHIP_W + 1;
  localparam integer PEAKS = MGN_RPT_PEAKS;
  localparam integer PHASE_W = DIV_DEN_W + 33;
  localparam integer WIN_START_W = MGN_WIN_LEN_LSB - MGN_WIN_START_LSB;
  localparam integer LOG2N_W = MGN_CTRL_SEGMENTS_LSB - MGN_CTRL_LOG2N_LSB;

  // code-phase point p below S x H, and X = (2p + 1) * CHIP_RATE * 8 above 2^32
  localparam integer CODE_POINT_W = MGN_SEG_W + MGN_LOG2N_MAX - 1;
  localparam integer XINT_W = CODE_POINT_W + 4;

  // job record kept per job and copied into each report
  localparam integer REC_START_LSB = 0;
  localparam integer REC_RATE_LSB = REC_START_LSB + MGN_TICK_W;
  localparam integer REC_CARR_LSB = REC_RATE_LSB + 2;
  localparam integer REC_CARR_RATE_LSB = REC_CARR_LSB + 32;
  localparam integer REC_POINT_RATE_LSB = REC_CARR_RATE_LSB + 32;
  localparam integer REC_CHIP_RATE_LSB = REC_POINT_RATE_LSB + 32;
  localparam integer REC_LEN_LSB = REC_CHIP_RATE_LSB + 32;
  localparam integer REC_SEGMENT_LSB = REC_LEN_LSB + MGN_CHIP_W;
  localparam integer REC_SEGMENTS_LSB = REC_SEGMENT_LSB + 1;
  localparam integer REC_LOG2N_LSB = REC_SEGMENTS_LSB + MGN_SEG_W;
  localparam integer REC_WIN_START_LSB = REC_LOG2N_LSB + LOG2N_W;
  localparam integer REC_W = REC_WIN_START_LSB + WIN_START_W;

  // kept jobs
  reg     [                 31:0] job_seq_q       [   0:LPA_KEPT_JOBS-1];
  reg     [            REC_W-1:0] job_rec_q       [   0:LPA_KEPT_JOBS-1];
  reg     [    LPA_KEPT_JOBS-1:0] job_valid_q;
  reg                             job_wp_q;

  // kept reports
  reg     [                 31:0] rpt_seq_q       [0:LPA_KEPT_REPORTS-1];
  reg     [       MGN_TICK_W-1:0] rpt_ref_q       [0:LPA_KEPT_REPORTS-1];
  reg     [PEAKS*MGN_POINT_W-1:0] rpt_point_q     [0:LPA_KEPT_REPORTS-1];
  reg     [            PEAKS-1:0] rpt_pvalid_q    [0:LPA_KEPT_REPORTS-1];
  reg     [         PEAKS*32-1:0] rpt_carr_q      [0:LPA_KEPT_REPORTS-1];
  reg     [            REC_W-1:0] rpt_rec_q       [0:LPA_KEPT_REPORTS-1];
  reg     [ LPA_KEPT_REPORTS-1:0] rpt_complete_q;
  reg     [ LPA_KEPT_REPORTS-1:0] rpt_job_q;
  reg     [                  1:0] rpt_wp_q;

  // command sequence
  reg     [                  4:0] ho_state_q;
  reg     [         MGN_CH_W-1:0] ho_ch_q;
  reg     [       LPA_PEAK_W-1:0] ho_peak_q;
  reg     [                 31:0] ho_seq_q;
  reg     [       MGN_TICK_W-1:0] ho_tick_q;
  reg     [       MGN_TICK_W-1:0] ho_ref_q;
  reg     [       MGN_TICK_W-1:0] ho_start_q;
  reg     [                  3:0] ho_ratio_r_q;
  reg     [                 31:0] ho_jcarr_q;
  reg     [                 31:0] ho_carr_rate_q;
  reg     [                 31:0] ho_point_rate_q;
  reg     [                 31:0] ho_chip_rate_q;
  reg     [        DIV_DEN_W-1:0] ho_len_q;
  reg     [      MGN_POINT_W-1:0] ho_point_q;
  reg                             ho_segment_q;
  reg     [        MGN_SEG_W-1:0] ho_segments_q;
  reg     [          LOG2N_W-1:0] ho_log2n_q;
  reg     [      WIN_START_W-1:0] ho_win_start_q;
  reg     [     CODE_POINT_W-1:0] ho_code_point_q;
  reg     [                 31:0] ho_fpk_q;
  reg     [                 31:0] ho_sref_q;
  reg     [                 31:0] ho_sfwd_q;
  reg     [                 31:0] ho_fref_q;
  reg     [                 31:0] ho_fstart_q;
  reg     [                 31:0] ho_cjob_q;
  reg     [                 31:0] ho_cref_q;
  reg     [                 31:0] ho_cstart_q;
  reg     [                 31:0] ho_xlo_q;
  reg     [           XINT_W-1:0] ho_xint_q;
  reg     [                 31:0] ho_alo_q;
  reg     [        DIV_DEN_W-1:0] ho_aint_q;
  reg                             ho_op_q;
  reg     [                 31:0] ho_ahi_q;
  reg     [         MGN_CH_W-1:0] ho_taken_ch_q;

  wire                            div_start;
  reg     [        DIV_NUM_W-1:0] div_num;
  reg     [        DIV_DEN_W-1:0] div_den;
  wire                            div_done;
  wire    [        DIV_NUM_W-1:0] div_quot;
  wire    [        DIV_DEN_W-1:0] div_rem;

  wire                            mul_start;
  reg     [                 31:0] mul_a;
  reg     [                 31:0] mul_b;
  wire                            mul_done;
  wire    [                 63:0] mul_prod;
  wire    [                 64:0] mul_signed;
  wire                            mul_negative;

  reg     [ LPA_KEPT_REPORTS-1:0] ho_match;
  reg     [                  1:0] ho_slot;
  reg                             ho_found;

  wire    [       MGN_TICK_W-1:0] ho_target;
  wire    [     CODE_POINT_W-1:0] ho_period;
  wire    [       CODE_POINT_W:0] ho_window_sum;
  wire    [       CODE_POINT_W:0] ho_window_wrap;
  wire    [                 32:0] ho_cmid_sum;
  wire    [          PHASE_W-1:0] ho_phase_diff;
  wire    [          PHASE_W-1:0] ho_phase;
  wire    [                 31:0] ho_fdiff;
  wire                            ho_job_match0;
  wire                            ho_job_match1;
  wire                            ho_job_sel;
  wire    [            REC_W-1:0] job_new_rec;
  wire    [            REC_W-1:0] ho_rec;

  integer                         index;

  function [31:0] magnitude32;
    input [31:0] value;
    begin
      magnitude32 = value[31] ? (~value + 1'b1) : value;
    end
  endfunction

  function [3:0] rate_ticks;
    input [1:0] rate;
    begin
      case (rate)
        MGN_RATE_2M: rate_ticks = 4'd10;
        MGN_RATE_4M: rate_ticks = 4'd5;
        default: rate_ticks = 4'd1;
      endcase
    end
  endfunction

  assign busy = (ho_state_q != HO_IDLE);
  assign taken_ch = ho_taken_ch_q;
  assign lpa_ho_carr_phase = {MGN_NCO_W{1'b0}};
  assign kept_complete = rpt_complete_q;
  assign kept_job = rpt_job_q;

  genvar slot;
  generate
    for (slot = 0; slot < LPA_KEPT_REPORTS; slot = slot + 1) begin : g_kept
      assign kept_seq[slot*32+:32] = rpt_seq_q[slot];
    end
  endgenerate

  // report lookup
  always @(*) begin
    ho_found = 1'b0;
    ho_slot  = 2'd0;
    for (index = 0; index < LPA_KEPT_REPORTS; index = index + 1) begin
      ho_match[index] = rpt_complete_q[index] & (rpt_seq_q[index] == ho_seq_q);
    end
    for (index = LPA_KEPT_REPORTS - 1; index >= 0; index = index - 1) begin
      if (ho_match[index]) begin
        ho_found = 1'b1;
        ho_slot  = index[1:0];
      end
    end
  end

  // job entry that a report's word 0 belongs to
  assign ho_job_match0 = job_valid_q[0] & (job_seq_q[0] == ctl_rpt_tap_word[31:0]);
  assign ho_job_match1 = job_valid_q[1] & (job_seq_q[1] == ctl_rpt_tap_word[31:0]);
  assign ho_job_sel = ~ho_job_match0 & ho_job_match1;

  // job and report capture
  assign job_new_rec = {
    ctl_job_desc[MGN_DW_WINDOW*32+MGN_WIN_START_LSB+:WIN_START_W],
    ctl_job_desc[MGN_DW_CTRL*32+MGN_CTRL_LOG2N_LSB+:LOG2N_W],
    ctl_job_desc[MGN_DW_CTRL*32+MGN_CTRL_SEGMENTS_LSB+:MGN_SEG_W],
    ctl_job_desc[MGN_DW_CTRL*32+MGN_CTRL_SEGMENT],
    ctl_job_desc[MGN_DW_GEN_LEN*32+:MGN_CHIP_W],
    ctl_job_desc[MGN_DW_CHIP_RATE*32+:32],
    ctl_job_desc[MGN_DW_POINT_RATE*32+:32],
    ctl_job_desc[MGN_DW_CARR_RATE*32+:32],
    ctl_job_desc[MGN_DW_CARR_FREQ*32+:32],
    ctl_job_desc[MGN_DW_CTRL*32+MGN_CTRL_RATE_LSB+:2],
    ctl_job_desc[MGN_DW_TICK_HI*32+:16],
    ctl_job_desc[MGN_DW_TICK_LO*32+:32]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < LPA_KEPT_JOBS; index = index + 1) begin
        job_seq_q[index] <= 32'd0;
        job_rec_q[index] <= {REC_W{1'b0}};
      end
      job_valid_q <= {LPA_KEPT_JOBS{1'b0}};
      job_wp_q    <= 1'b0;
      for (index = 0; index < LPA_KEPT_REPORTS; index = index + 1) begin
        rpt_seq_q[index]    <= 32'd0;
        rpt_ref_q[index]    <= {MGN_TICK_W{1'b0}};
        rpt_point_q[index]  <= {(PEAKS * MGN_POINT_W) {1'b0}};
        rpt_pvalid_q[index] <= {PEAKS{1'b0}};
        rpt_carr_q[index]   <= {(PEAKS * 32) {1'b0}};
        rpt_rec_q[index]    <= {REC_W{1'b0}};
      end
      rpt_complete_q <= {LPA_KEPT_REPORTS{1'b0}};
      rpt_job_q      <= {LPA_KEPT_REPORTS{1'b0}};
      rpt_wp_q       <= 2'd0;
    end else begin
      if (ctl_job_start) begin
        job_seq_q[job_wp_q] <= ctl_job_seq;
        job_rec_q[job_wp_q] <= job_new_rec;
        job_valid_q[job_wp_q] <= 1'b1;
        job_wp_q <= ~job_wp_q;
      end

      if (ctl_rpt_tap_valid) begin
        if (ctl_rpt_tap_idx == 5'd0) begin
          rpt_complete_q[rpt_wp_q] <= 1'b0;
          rpt_seq_q[rpt_wp_q] <= ctl_rpt_tap_word[31:0];
          rpt_job_q[rpt_wp_q] <= ho_job_match0 | ho_job_match1;
          rpt_rec_q[rpt_wp_q] <= job_rec_q[ho_job_sel];
        end
        if (ctl_rpt_tap_idx == 5'd1) begin
          rpt_ref_q[rpt_wp_q] <= ctl_rpt_tap_word[MGN_TICK_W-1:0];
        end
        if (ctl_rpt_tap_idx >= 5'd8 && ctl_rpt_tap_idx <= 5'd15) begin
          rpt_point_q[rpt_wp_q][ctl_rpt_tap_idx[2:0]*MGN_POINT_W+:MGN_POINT_W] <=
              ctl_rpt_tap_word[32+:MGN_POINT_W];
          rpt_pvalid_q[rpt_wp_q][ctl_rpt_tap_idx[2:0]] <= ctl_rpt_tap_word[63];
        end
        if (ctl_rpt_tap_idx >= 5'd16 && ctl_rpt_tap_idx <= 5'd23) begin
          rpt_carr_q[rpt_wp_q][ctl_rpt_tap_idx[2:0]*32+:32] <= ctl_rpt_tap_word[31:0];
        end
        if (ctl_rpt_tap_idx == 5'd31) begin
          rpt_complete_q[rpt_wp_q] <= 1'b1;
          rpt_wp_q <= rpt_wp_q + 1'b1;
        end
      end
    end
  end

  // arithmetic
  assign ho_rec = rpt_rec_q[ho_slot];
  assign ho_target = fe_tick + {{(MGN_TICK_W - LPA_MARGIN_W) {1'b0}}, cfg_margin};
  assign mul_negative = ((ho_state_q == HO_FREF) | (ho_state_q == HO_FSTART)) ? ho_carr_rate_q[31]
      : ((ho_state_q == HO_CREF) | (ho_state_q == HO_CSTART)) ? ho_fdiff[31] : 1'b0;
  assign mul_signed = mul_negative ? (~{1'b0, mul_prod} + 1'b1) : {1'b0, mul_prod};
  assign ho_cmid_sum = {1'b0, ho_cref_q} + {1'b0, ho_cstart_q};
  assign ho_fdiff = ((ho_state_q == HO_CREF) ? ho_fref_q : ho_fstart_q) - ho_jcarr_q;
  assign ho_phase_diff = {1'b0, ho_aint_q, ho_alo_q} - {1'b0, ho_xint_q[DIV_DEN_W-1:0], ho_xlo_q};
  assign ho_phase = ho_phase_diff[PHASE_W-1] ? (ho_phase_diff + {1'b0, ho_len_q, 32'd0})
                                             : ho_phase_diff;

  // segmented job: p = (WIN_START + c) mod (S x H)
  assign ho_period = {{(CODE_POINT_W - MGN_SEG_W) {1'b0}}, ho_segments_q} << (ho_log2n_q - 1'b1);
  assign ho_window_sum = {{(CODE_POINT_W + 1 - WIN_START_W) {1'b0}}, ho_win_start_q}
      + {{(CODE_POINT_W + 1 - MGN_POINT_W) {1'b0}}, ho_point_q};
  assign ho_window_wrap = ho_window_sum - {1'b0, ho_period};

  // operands of the step in hand; ho_op_q marks its first cycle
  assign div_start = ho_op_q & ((ho_state_q == HO_MOD10) | (ho_state_q == HO_SREF)
      | (ho_state_q == HO_SFWD) | (ho_state_q == HO_XMOD) | (ho_state_q == HO_AMOD));
  assign mul_start = ho_op_q & ((ho_state_q == HO_FREF) | (ho_state_q == HO_FSTART)
      | (ho_state_q == HO_CJOB) | (ho_state_q == HO_CREF) | (ho_state_q == HO_CSTART)
      | (ho_state_q == HO_XMUL) | (ho_state_q == HO_AMUL));

  always @(*) begin
    div_num = {DIV_NUM_W{1'b0}};
    div_den = {DIV_DEN_W{1'b0}};
    mul_a   = 32'd0;
    mul_b   = 32'd0;
    case (ho_state_q)
      HO_MOD10: begin
        div_num = ho_tick_q;
        div_den = LPA_EPOCH_MOD[DIV_DEN_W-1:0];
      end
      HO_SREF: begin
        div_num = ho_ref_q - ho_start_q;
        div_den = {{(DIV_DEN_W - 4) {1'b0}}, ho_ratio_r_q};
      end
      HO_SFWD: begin
        div_num = ho_tick_q - ho_ref_q;
        div_den = {{(DIV_DEN_W - 4) {1'b0}}, ho_ratio_r_q};
      end
      HO_XMOD: begin
        div_num = {{(DIV_NUM_W - XINT_W) {1'b0}}, ho_xint_q};
        div_den = ho_len_q;
      end
      HO_AMOD: begin
        div_num = {{(DIV_NUM_W - 32) {1'b0}}, ho_ahi_q};
        div_den = ho_len_q;
      end
      HO_FREF: begin
        mul_a = magnitude32(ho_carr_rate_q);
        mul_b = ho_sref_q;
      end
      HO_FSTART: begin
        mul_a = magnitude32(ho_carr_rate_q);
        mul_b = ho_sfwd_q;
      end
      HO_CJOB: begin
        mul_a = ho_point_rate_q;
        mul_b = ho_chip_rate_q;
      end
      HO_CREF, HO_CSTART: begin
        mul_a = cfg_ratio;
        mul_b = magnitude32(ho_fdiff);
      end
      HO_XMUL: begin
        mul_a = ho_chip_rate_q;
        mul_b = {{(32 - CODE_POINT_W - 1) {1'b0}}, ho_code_point_q, 1'b1};
      end
      HO_AMUL: begin
        mul_a = ho_cmid_sum[32:1];
        mul_b = ho_sfwd_q;
      end
      default: begin
      end
    endcase
  end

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
      .remainder  (div_rem)
  );

  mgn_lpa_mul #(
      .A_W(32),
      .B_W(32)
  ) u_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a_in   (mul_a),
      .b_in   (mul_b),
      .done   (mul_done),
      .product(mul_prod)
  );

  // command sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ho_state_q        <= HO_IDLE;
      ho_ch_q           <= {MGN_CH_W{1'b0}};
      ho_peak_q         <= {LPA_PEAK_W{1'b0}};
      ho_seq_q          <= 32'd0;
      ho_tick_q         <= {MGN_TICK_W{1'b0}};
      ho_ref_q          <= {MGN_TICK_W{1'b0}};
      ho_start_q        <= {MGN_TICK_W{1'b0}};
      ho_ratio_r_q      <= 4'd1;
      ho_jcarr_q        <= 32'd0;
      ho_carr_rate_q    <= 32'd0;
      ho_point_rate_q   <= 32'd0;
      ho_chip_rate_q    <= 32'd0;
      ho_len_q          <= {DIV_DEN_W{1'b0}};
      ho_point_q        <= {MGN_POINT_W{1'b0}};
      ho_segment_q      <= 1'b0;
      ho_segments_q     <= {MGN_SEG_W{1'b0}};
      ho_log2n_q        <= {LOG2N_W{1'b0}};
      ho_win_start_q    <= {WIN_START_W{1'b0}};
      ho_code_point_q   <= {CODE_POINT_W{1'b0}};
      ho_fpk_q          <= 32'd0;
      ho_sref_q         <= 32'd0;
      ho_sfwd_q         <= 32'd0;
      ho_fref_q         <= 32'd0;
      ho_fstart_q       <= 32'd0;
      ho_cjob_q         <= 32'd0;
      ho_cref_q         <= 32'd0;
      ho_cstart_q       <= 32'd0;
      ho_xlo_q          <= 32'd0;
      ho_xint_q         <= {XINT_W{1'b0}};
      ho_alo_q          <= 32'd0;
      ho_aint_q         <= {DIV_DEN_W{1'b0}};
      ho_op_q           <= 1'b0;
      ho_ahi_q          <= 32'd0;
      ho_taken_ch_q     <= {MGN_CH_W{1'b0}};
      result            <= LPA_HO_NONE;
      event_done        <= 1'b0;
      event_err         <= 1'b0;
      taken             <= 1'b0;
      lpa_ho_valid      <= 1'b0;
      lpa_ho_ch         <= {MGN_CH_W{1'b0}};
      lpa_ho_tick       <= {MGN_TICK_W{1'b0}};
      lpa_ho_chip       <= {MGN_CHIP_W{1'b0}};
      lpa_ho_code_phase <= {MGN_NCO_W{1'b0}};
      lpa_ho_code_freq  <= {MGN_NCO_W{1'b0}};
      lpa_ho_carr_freq  <= {MGN_NCO_W{1'b0}};
    end else begin
      event_done   <= 1'b0;
      event_err    <= 1'b0;
      taken        <= 1'b0;
      lpa_ho_valid <= 1'b0;
      ho_op_q      <= 1'b0;

      case (ho_state_q)
        HO_IDLE: begin
          if (cmd_go) begin
            ho_ch_q    <= cmd_ch;
            ho_peak_q  <= cmd_peak;
            ho_seq_q   <= cmd_seq;
            ho_tick_q  <= ho_target;
            ho_state_q <= HO_LOOKUP;
          end
        end

        HO_LOOKUP: begin
          ho_ref_q        <= rpt_ref_q[ho_slot];
          ho_start_q      <= ho_rec[REC_START_LSB+:MGN_TICK_W];
          ho_ratio_r_q    <= rate_ticks(ho_rec[REC_RATE_LSB+:2]);
          ho_jcarr_q      <= ho_rec[REC_CARR_LSB+:32];
          ho_carr_rate_q  <= ho_rec[REC_CARR_RATE_LSB+:32];
          ho_point_rate_q <= ho_rec[REC_POINT_RATE_LSB+:32];
          ho_chip_rate_q  <= ho_rec[REC_CHIP_RATE_LSB+:32];
          ho_len_q        <= {1'b0, ho_rec[REC_LEN_LSB+:MGN_CHIP_W]} + 1'b1;
          ho_point_q      <= rpt_point_q[ho_slot][ho_peak_q*MGN_POINT_W+:MGN_POINT_W];
          ho_segment_q    <= ho_rec[REC_SEGMENT_LSB];
          ho_segments_q   <= ho_rec[REC_SEGMENTS_LSB+:MGN_SEG_W];
          ho_log2n_q      <= ho_rec[REC_LOG2N_LSB+:LOG2N_W];
          ho_win_start_q  <= ho_rec[REC_WIN_START_LSB+:WIN_START_W];
          ho_fpk_q        <= rpt_carr_q[ho_slot][ho_peak_q*32+:32];
          if (!ho_found || !rpt_job_q[ho_slot]) begin
            result     <= LPA_HO_NO_REPORT;
            event_err  <= 1'b1;
            ho_state_q <= HO_IDLE;
          end else if (!rpt_pvalid_q[ho_slot][ho_peak_q]) begin
            result     <= LPA_HO_NO_PEAK;
            event_err  <= 1'b1;
            ho_state_q <= HO_IDLE;
          end else begin
            ho_op_q    <= 1'b1;
            ho_state_q <= HO_MOD10;
          end
        end

        // start tick: first tick at or after the target that is 9 modulo 10, in tick order
        HO_MOD10: begin
          if (div_done) begin
            if (!ho_segment_q) begin
              ho_code_point_q <= {{(CODE_POINT_W - MGN_POINT_W) {1'b0}}, ho_point_q};
            end else if (ho_window_wrap[CODE_POINT_W]) begin
              ho_code_point_q <= ho_window_sum[CODE_POINT_W-1:0];
            end else begin
              ho_code_point_q <= ho_window_wrap[CODE_POINT_W-1:0];
            end
            ho_tick_q  <= mgn_tick_grid_add(ho_tick_q,
                                            {{(MGN_TICK_W - 4) {1'b0}}, 4'd9 - div_rem[3:0]});
            ho_op_q    <= 1'b1;
            ho_state_q <= HO_SREF;
          end
        end

        // sample counts from the job start to the reference tick and on to the start tick
        HO_SREF, HO_SFWD: begin
          if (div_done) begin
            if (ho_state_q == HO_SREF) begin
              ho_sref_q <= div_quot[31:0];
            end else begin
              ho_sfwd_q <= div_quot[31:0];
            end
            if (div_quot[DIV_NUM_W-1:32] != {(DIV_NUM_W - 32) {1'b0}}) begin
              result     <= LPA_HO_RANGE;
              event_err  <= 1'b1;
              ho_state_q <= HO_IDLE;
            end else begin
              ho_op_q    <= 1'b1;
              ho_state_q <= (ho_state_q == HO_SREF) ? HO_SFWD : HO_FREF;
            end
          end
        end

        // carrier at the reference tick, then carried on to the start tick
        HO_FREF, HO_FSTART: begin
          if (mul_done) begin
            if (ho_state_q == HO_FREF) begin
              ho_fref_q <= ho_fpk_q + mul_signed[16+:32];
            end else begin
              ho_fstart_q <= ho_fref_q + mul_signed[16+:32];
            end
            ho_op_q    <= 1'b1;
            ho_state_q <= (ho_state_q == HO_FREF) ? HO_FSTART : HO_CJOB;
          end
        end

        HO_CJOB: begin
          if (mul_done) begin
            ho_cjob_q  <= mul_prod[24+:32];
            ho_op_q    <= 1'b1;
            ho_state_q <= HO_CREF;
          end
        end

        // code rate with the carrier aiding at both ticks
        HO_CREF, HO_CSTART: begin
          if (mul_done) begin
            if (ho_state_q == HO_CREF) begin
              ho_cref_q <= ho_cjob_q + mul_signed[32+:32];
            end else begin
              ho_cstart_q <= ho_cjob_q + mul_signed[32+:32];
            end
            ho_op_q    <= 1'b1;
            ho_state_q <= (ho_state_q == HO_CREF) ? HO_CSTART : HO_XMUL;
          end
        end

        // X = (2p + 1) * CHIP_RATE * 8, in 2^-32 chip
        HO_XMUL: begin
          if (mul_done) begin
            ho_xlo_q   <= {mul_prod[28:0], 3'b000};
            ho_xint_q  <= mul_prod[29+:XINT_W];
            ho_op_q    <= 1'b1;
            ho_state_q <= HO_XMOD;
          end
        end

        HO_XMOD: begin
          if (div_done) begin
            ho_xint_q  <= {{(XINT_W - DIV_DEN_W) {1'b0}}, div_rem};
            ho_op_q    <= 1'b1;
            ho_state_q <= HO_AMUL;
          end
        end

        HO_AMUL: begin
          if (mul_done) begin
            ho_alo_q   <= mul_prod[31:0];
            ho_ahi_q   <= mul_prod[63:32];
            ho_op_q    <= 1'b1;
            ho_state_q <= HO_AMOD;
          end
        end

        HO_AMOD: begin
          if (div_done) begin
            ho_aint_q  <= div_rem;
            ho_state_q <= HO_PHASE;
          end
        end

        HO_PHASE: begin
          lpa_ho_ch         <= ho_ch_q;
          lpa_ho_tick       <= ho_tick_q;
          lpa_ho_chip       <= ho_phase[32+:MGN_CHIP_W];
          lpa_ho_code_phase <= ho_phase[31:0];
          lpa_ho_code_freq  <= ho_cstart_q;
          lpa_ho_carr_freq  <= ho_fstart_q;
          ho_state_q        <= HO_SEND;
        end

        HO_SEND: begin
          lpa_ho_valid <= 1'b1;
          ho_state_q   <= HO_WAIT;
        end

        HO_WAIT: begin
          if (trk_ho_ack) begin
            ho_state_q    <= HO_IDLE;
            event_done    <= (trk_ho_err == LPA_HO_ERR_OK);
            event_err     <= (trk_ho_err != LPA_HO_ERR_OK);
            taken         <= (trk_ho_err == LPA_HO_ERR_OK);
            ho_taken_ch_q <= ho_ch_q;
            case (trk_ho_err)
              LPA_HO_ERR_OK:   result <= LPA_HO_TAKEN;
              LPA_HO_ERR_BUSY: result <= LPA_HO_BUSY_CH;
              LPA_HO_ERR_LATE: result <= LPA_HO_LATE;
              LPA_HO_ERR_MODE: result <= LPA_HO_MODE;
              default:         result <= LPA_HO_CH_CONFIG;
            endcase
          end
        end

        default: begin
          ho_state_q <= HO_IDLE;
        end
      endcase
    end
  end

endmodule
