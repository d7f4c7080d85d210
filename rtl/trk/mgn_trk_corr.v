// Correlators of one lane: tap selection from the replica window, and the
// double-banked sums of three channels. A dump closes by flipping the
// channel's bank, so the closed sums stay readable while the next dump is
// summed into the other bank; the close also stores the dump's fields and
// raises the channel's pending bit for the loop-assist port.

module mgn_trk_corr (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         corr_valid_s1,
    input  wire [  1:0] corr_slot_s1,
    input  wire [  7:0] corr_f8_s1,
    input  wire [  3:0] corr_boc_k_s1,
    input  wire         corr_boc_cos_s1,
    input  wire [  9:0] corr_hist_s1,
    input  wire [  8:0] corr_el_s1,
    input  wire [  8:0] corr_v_s1,
    input  wire         corr_negate_s1,
    input  wire         corr_fresh_s1,
    input  wire         corr_close_s1,
    input  wire [ 72:0] corr_meta_s1,
    input  wire [ 63:0] corr_freq_s1,
    input  wire [  9:0] corr_w_i_s4,
    input  wire [  9:0] corr_w_q_s4,
    input  wire [  1:0] view_slot,
    output wire [319:0] view_sums,
    output wire [ 72:0] view_meta,
    output wire [ 63:0] view_freq,
    input  wire [  1:0] rd_slot,
    input  wire [  4:0] rd_word,
    output reg  [ 31:0] rd_data,
    output wire [ 15:0] rd_ovr_count,
    input  wire         mark_read,
    input  wire [  1:0] mark_slot,
    input  wire         sent,
    input  wire [  1:0] sent_slot,
    output wire [  2:0] pend,
    output wire [  2:0] unread,
    output wire         ev_close,
    output wire         ev_overrun,
    output wire [  1:0] ev_slot
);

  `include "mgn_defs.vh"
  `include "mgn_trk_defs.vh"
  `include "mgn_boc.vh"

  localparam integer LANE_CH = 3;
  localparam integer BANKS = 2 * LANE_CH;
  localparam integer SUMS_W = TRK_SUMS * MGN_CORR_W;
  localparam integer META_W = TRK_META_W;

  // tap selection and subcarrier sign
  reg [2*TRK_TAPS-1:0] tap_rep_s1;
  reg signed [10:0] tap_offset;
  reg signed [10:0] tap_sum;
  reg signed [2:0] tap_step;
  reg [2:0] tap_index;
  reg tap_negative;
  integer tap;
  wire [15:0] tap_hist_wide = {6'd0, corr_hist_s1};

  always @(*) begin
    tap_rep_s1 = {2 * TRK_TAPS{1'b0}};
    for (tap = 0; tap < TRK_TAPS; tap = tap + 1) begin
      case (tap)
        TRK_TAP_VE: tap_offset = $signed({2'b00, corr_v_s1});
        TRK_TAP_E: tap_offset = $signed({2'b00, corr_el_s1});
        TRK_TAP_L: tap_offset = -$signed({2'b00, corr_el_s1});
        TRK_TAP_VL: tap_offset = -$signed({2'b00, corr_v_s1});
        default: tap_offset = 11'sd0;
      endcase
      tap_sum = $signed({3'b000, corr_f8_s1}) + tap_offset;
      tap_step = tap_sum[10:8];
      tap_index = 3'd2 - tap_step;
      tap_negative = mgn_boc_negative(tap_sum[7:0], corr_boc_k_s1, corr_boc_cos_s1);
      tap_rep_s1[2*tap+:2] = tap_hist_wide[2*tap_index+:2] ^ {1'b0, tap_negative};
    end
  end

  // sideband pipeline to the accumulate stage
  reg                  corr_valid_s2;
  reg                  corr_valid_s3;
  reg                  corr_valid_s4;
  reg [           1:0] corr_slot_s2;
  reg [           1:0] corr_slot_s3;
  reg [           1:0] corr_slot_s4;
  reg [2*TRK_TAPS-1:0] corr_rep_s2;
  reg [2*TRK_TAPS-1:0] corr_rep_s3;
  reg [2*TRK_TAPS-1:0] corr_rep_s4;
  reg                  corr_negate_s2;
  reg                  corr_negate_s3;
  reg                  corr_negate_s4;
  reg                  corr_fresh_s2;
  reg                  corr_fresh_s3;
  reg                  corr_fresh_s4;
  reg                  corr_close_s2;
  reg                  corr_close_s3;
  reg                  corr_close_s4;
  reg [    META_W-1:0] corr_meta_s2;
  reg [    META_W-1:0] corr_meta_s3;
  reg [    META_W-1:0] corr_meta_s4;
  reg [          63:0] corr_freq_s2;
  reg [          63:0] corr_freq_s3;
  reg [          63:0] corr_freq_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_s2  <= 1'b0;
      corr_valid_s3  <= 1'b0;
      corr_valid_s4  <= 1'b0;
      corr_slot_s2   <= 2'd0;
      corr_slot_s3   <= 2'd0;
      corr_slot_s4   <= 2'd0;
      corr_rep_s2    <= {2 * TRK_TAPS{1'b0}};
      corr_rep_s3    <= {2 * TRK_TAPS{1'b0}};
      corr_rep_s4    <= {2 * TRK_TAPS{1'b0}};
      corr_negate_s2 <= 1'b0;
      corr_negate_s3 <= 1'b0;
      corr_negate_s4 <= 1'b0;
      corr_fresh_s2  <= 1'b0;
      corr_fresh_s3  <= 1'b0;
      corr_fresh_s4  <= 1'b0;
      corr_close_s2  <= 1'b0;
      corr_close_s3  <= 1'b0;
      corr_close_s4  <= 1'b0;
      corr_meta_s2   <= {META_W{1'b0}};
      corr_meta_s3   <= {META_W{1'b0}};
      corr_meta_s4   <= {META_W{1'b0}};
      corr_freq_s2   <= 64'd0;
      corr_freq_s3   <= 64'd0;
      corr_freq_s4   <= 64'd0;
    end else begin
      corr_valid_s2  <= corr_valid_s1;
      corr_valid_s3  <= corr_valid_s2;
      corr_valid_s4  <= corr_valid_s3;
      corr_slot_s2   <= corr_slot_s1;
      corr_slot_s3   <= corr_slot_s2;
      corr_slot_s4   <= corr_slot_s3;
      corr_rep_s2    <= tap_rep_s1;
      corr_rep_s3    <= corr_rep_s2;
      corr_rep_s4    <= corr_rep_s3;
      corr_negate_s2 <= corr_negate_s1;
      corr_negate_s3 <= corr_negate_s2;
      corr_negate_s4 <= corr_negate_s3;
      corr_fresh_s2  <= corr_fresh_s1;
      corr_fresh_s3  <= corr_fresh_s2;
      corr_fresh_s4  <= corr_fresh_s3;
      corr_close_s2  <= corr_close_s1;
      corr_close_s3  <= corr_close_s2;
      corr_close_s4  <= corr_close_s3;
      corr_meta_s2   <= corr_meta_s1;
      corr_meta_s3   <= corr_meta_s2;
      corr_meta_s4   <= corr_meta_s3;
      corr_freq_s2   <= corr_freq_s1;
      corr_freq_s3   <= corr_freq_s2;
      corr_freq_s4   <= corr_freq_s3;
    end
  end

  // sums, fields and flags of three channels
  reg [SUMS_W-1:0] acc_q[0:BANKS-1];
  reg [META_W-1:0] meta_q[0:BANKS-1];
  reg [TRK_SEQ_W-1:0] seq_q[0:BANKS-1];
  reg [63:0] freq_q[0:LANE_CH-1];
  reg [TRK_OVR_W-1:0] ovr_q[0:LANE_CH-1];
  reg [LANE_CH-1:0] bank_q;
  reg [LANE_CH-1:0] unread_q;
  reg [LANE_CH-1:0] pend_q;
  reg [TRK_SEQ_W-1:0] count_q[0:LANE_CH-1];

  wire [3:0] bank_wide = {1'b0, bank_q};
  wire [3:0] unread_wide = {1'b0, unread_q};

  // accumulate
  wire acc_bank = bank_wide[corr_slot_s4];
  wire acc_target_bank = corr_close_s4 ? !acc_bank : acc_bank;
  wire [2:0] acc_target = {corr_slot_s4, 1'b0} + {2'b00, acc_target_bank};
  wire [2:0] acc_closed = {corr_slot_s4, 1'b0} + {2'b00, acc_bank};
  wire [SUMS_W-1:0] acc_old = `TRK_PICK6(acc_q, acc_target);
  wire acc_base_zero = corr_fresh_s4 || corr_close_s4;
  reg [SUMS_W-1:0] acc_new;
  reg signed [MGN_CORR_W-1:0] acc_add_i;
  reg signed [MGN_CORR_W-1:0] acc_add_q;
  reg signed [MGN_CORR_W-1:0] acc_base_i;
  reg signed [MGN_CORR_W-1:0] acc_base_q;
  reg acc_minus;
  integer sum_tap;

  always @(*) begin
    acc_new = {SUMS_W{1'b0}};
    for (sum_tap = 0; sum_tap < TRK_TAPS; sum_tap = sum_tap + 1) begin
      acc_minus = corr_rep_s4[2*sum_tap] ^ corr_negate_s4;
      if (corr_rep_s4[2*sum_tap+1]) begin
        acc_add_i = {MGN_CORR_W{1'b0}};
        acc_add_q = {MGN_CORR_W{1'b0}};
      end else if (acc_minus) begin
        acc_add_i = -{{(MGN_CORR_W - TRK_WIPED_W) {corr_w_i_s4[TRK_WIPED_W-1]}}, corr_w_i_s4};
        acc_add_q = -{{(MGN_CORR_W - TRK_WIPED_W) {corr_w_q_s4[TRK_WIPED_W-1]}}, corr_w_q_s4};
      end else begin
        acc_add_i = {{(MGN_CORR_W - TRK_WIPED_W) {corr_w_i_s4[TRK_WIPED_W-1]}}, corr_w_i_s4};
        acc_add_q = {{(MGN_CORR_W - TRK_WIPED_W) {corr_w_q_s4[TRK_WIPED_W-1]}}, corr_w_q_s4};
      end
      acc_base_i = acc_base_zero ? {MGN_CORR_W{1'b0}} : acc_old[2*sum_tap*MGN_CORR_W+:MGN_CORR_W];
      acc_base_q = acc_base_zero ? {MGN_CORR_W{1'b0}} :
          acc_old[(2*sum_tap+1)*MGN_CORR_W+:MGN_CORR_W];
      acc_new[2*sum_tap*MGN_CORR_W+:MGN_CORR_W] = acc_base_i + acc_add_i;
      acc_new[(2*sum_tap+1)*MGN_CORR_W+:MGN_CORR_W] = acc_base_q + acc_add_q;
    end
  end

  // close bookkeeping
  wire close_now = corr_valid_s4 && corr_close_s4;
  wire close_read = mark_read && (mark_slot == corr_slot_s4);
  wire close_overrun = close_now && unread_wide[corr_slot_s4] && !close_read;
  wire [TRK_SEQ_W-1:0] close_seq = `TRK_PICK3(count_q, corr_slot_s4) + 1'b1;

  integer ch;
  integer bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        acc_q[bank]  <= {SUMS_W{1'b0}};
        meta_q[bank] <= {META_W{1'b0}};
        seq_q[bank]  <= {TRK_SEQ_W{1'b0}};
      end
      for (ch = 0; ch < LANE_CH; ch = ch + 1) begin
        freq_q[ch]  <= 64'd0;
        ovr_q[ch]   <= {TRK_OVR_W{1'b0}};
        count_q[ch] <= {TRK_SEQ_W{1'b0}};
      end
      bank_q   <= {LANE_CH{1'b0}};
      unread_q <= {LANE_CH{1'b0}};
      pend_q   <= {LANE_CH{1'b0}};
    end else begin
      if (mark_read) begin
        unread_q[mark_slot] <= 1'b0;
      end
      if (sent) begin
        pend_q[sent_slot] <= 1'b0;
      end

      if (corr_valid_s4) begin
        acc_q[acc_target] <= acc_new;
      end

      if (close_now) begin
        bank_q[corr_slot_s4]   <= !acc_bank;
        meta_q[acc_closed]     <= corr_meta_s4;
        seq_q[acc_closed]      <= close_seq;
        count_q[corr_slot_s4]  <= close_seq;
        freq_q[corr_slot_s4]   <= corr_freq_s4;
        unread_q[corr_slot_s4] <= 1'b1;
        pend_q[corr_slot_s4]   <= 1'b1;
        if (close_overrun && `TRK_PICK3(ovr_q, corr_slot_s4) != {TRK_OVR_W{1'b1}}) begin
          ovr_q[corr_slot_s4] <= `TRK_PICK3(ovr_q, corr_slot_s4) + 1'b1;
        end
      end
    end
  end

  // views of the closed bank
  wire [2:0] view_bank = {view_slot, 1'b0} + {2'b00, !bank_wide[view_slot]};
  wire [2:0] rd_bank = {rd_slot, 1'b0} + {2'b00, !bank_wide[rd_slot]};
  wire [SUMS_W-1:0] rd_sums = `TRK_PICK6(acc_q, rd_bank);
  wire [META_W-1:0] rd_meta = `TRK_PICK6(meta_q, rd_bank);
  wire [4:0] rd_sum_index = rd_word - TRK_W_SUM_FIRST;
  wire [32*MGN_CORR_W-1:0] rd_sums_wide = {{(32 - TRK_SUMS) * MGN_CORR_W{1'b0}}, rd_sums};

  always @(*) begin
    case (rd_word)
      TRK_W_DUMP_SEQ: begin
        rd_data = {
          2'd0,
          rd_meta[TRK_META_FLAGS_LSB+TRK_FLAG_JUMP],
          rd_meta[TRK_META_MS_LSB+:5],
          rd_meta[TRK_META_FLAGS_LSB+:4],
          rd_meta[TRK_META_GEN_LSB+:4],
          `TRK_PICK6(seq_q, rd_bank)
        };
      end
      TRK_W_DUMP_TICK_LO: rd_data = rd_meta[TRK_META_TICK_LSB+:32];
      TRK_W_DUMP_TICK_HI: begin
        rd_data = {11'd0, rd_meta[TRK_META_EPOCH_LSB+:5], rd_meta[TRK_META_TICK_LSB+32+:16]};
      end
      default: begin
        if (rd_word >= TRK_W_SUM_FIRST && rd_word <= TRK_W_SUM_LAST) begin
          rd_data = rd_sums_wide[rd_sum_index*MGN_CORR_W+:MGN_CORR_W];
        end else begin
          rd_data = 32'd0;
        end
      end
    endcase
  end

  assign view_sums    = `TRK_PICK6(acc_q, view_bank);
  assign view_meta    = `TRK_PICK6(meta_q, view_bank);
  assign view_freq    = `TRK_PICK3(freq_q, view_slot);
  assign rd_ovr_count = `TRK_PICK3(ovr_q, rd_slot);
  assign pend         = pend_q;
  assign unread       = unread_q;
  assign ev_close     = close_now;
  assign ev_overrun   = close_overrun;
  assign ev_slot      = corr_slot_s4;

endmodule
