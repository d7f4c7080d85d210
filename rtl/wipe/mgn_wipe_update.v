// Word merge and store update of the wipe fill side. Slots that hit the
// same store word are summed exactly, and each finished word goes through a
// short queue to a read-add-write of its RAM bank, written alone in the first
// period. The queue head issues only in its own bank's parity, so a read
// never meets the write of an earlier word.
module mgn_wipe_update (
    input wire clk,
    input wire rst_n,
    input wire fill_clear,
    input wire fill_idle,
    input wire magnitude_clear,

    // stage 3 slots
    input wire               slot_valid_s3,
    input wire        [ 1:0] slot_kind_s3,
    input wire        [16:0] slot_key_s3,
    input wire        [11:0] slot_word_s3,
    input wire               slot_odd_s3,
    input wire               slot_first_s3,
    input wire signed [15:0] slot_re_s3,
    input wire signed [15:0] slot_im_s3,

    // queue room and activity
    output wire       queue_in_ready,
    output wire [3:0] queue_count,
    output wire       update_busy,

    // store RAMs of the half being filled, even words on bank 0
    output wire [ 1:0] ram_en,
    output wire [ 1:0] ram_we,
    output wire [10:0] ram_addr_0,
    output wire [10:0] ram_addr_1,
    output wire [63:0] ram_wdata,
    input  wire [63:0] ram_rdata_0,
    input  wire [63:0] ram_rdata_1,

    // block maximum and saturations
    output reg  [14:0] blk_magnitude_q,
    output wire [ 2:0] sat_inc
);

  localparam [1:0] SLOT_SAMPLE = 2'd0;
  localparam [1:0] SLOT_CODE = 2'd1;
  localparam [1:0] SLOT_FLUSH = 2'd3;

  localparam integer ACC_W = 35;
  localparam integer DELTA_W = 18;
  localparam integer KEY_W = 17;
  localparam integer WORD_W = 12;
  localparam integer QUEUE_ADDR_W = 3;
  localparam integer QUEUE_W = WORD_W + 1 + 4 * DELTA_W;
  localparam signed [18:0] STORE_MAX = 19'sd32767;
  localparam signed [ACC_W-1:0] DELTA_MAX = 35'sd131071;
  localparam signed [ACC_W-1:0] DELTA_MIN = -35'sd131072;

  reg                         merge_open_q;
  reg         [    KEY_W-1:0] merge_key_q;
  reg         [   WORD_W-1:0] merge_word_q;
  reg                         merge_first_q;
  reg signed  [    ACC_W-1:0] merge_even_re_q;
  reg signed  [    ACC_W-1:0] merge_even_im_q;
  reg signed  [    ACC_W-1:0] merge_odd_re_q;
  reg signed  [    ACC_W-1:0] merge_odd_im_q;
  reg                         upd_valid_s1;
  reg                         upd_first_s1;
  reg         [   WORD_W-1:0] upd_word_s1;
  reg         [4*DELTA_W-1:0] upd_delta_s1;
  reg                         upd_valid_s2;
  reg                         upd_first_s2;
  reg         [   WORD_W-1:0] upd_word_s2;
  reg         [4*DELTA_W-1:0] upd_delta_s2;
  reg                         upd_valid_s3;
  reg         [   WORD_W-1:0] upd_word_s3;
  reg         [         63:0] upd_data_s3;
  reg                         bank_slot_q;
  reg         [         14:0] upd_magnitude_s3;
  reg         [          2:0] upd_sat_s3;
  wire                        merge_match;
  wire                        merge_push;
  wire signed [    ACC_W-1:0] slot_re_wide;
  wire signed [    ACC_W-1:0] slot_im_wide;
  wire        [  QUEUE_W-1:0] queue_in;
  wire                        queue_valid;
  wire                        queue_ready;
  wire        [  QUEUE_W-1:0] queue_out;
  wire        [   WORD_W-1:0] head_word;
  wire                        head_first;
  wire                        head_bank;
  wire                        head_conflict;
  wire                        head_issue;
  wire                        head_read;
  wire        [         63:0] old_word;
  wire        [         63:0] new_word;
  wire        [          3:0] new_sat;
  wire        [         14:0] new_magnitude;

  // saturating clamp of a merged sum to the queue width
  function [DELTA_W-1:0] clamp_delta(input signed [ACC_W-1:0] value);
    begin
      if (value > DELTA_MAX) clamp_delta = DELTA_MAX[DELTA_W-1:0];
      else if (value < DELTA_MIN) clamp_delta = DELTA_MIN[DELTA_W-1:0];
      else clamp_delta = value[DELTA_W-1:0];
    end
  endfunction

  // merge of samples that hit the same word
  assign merge_match = merge_open_q && (merge_key_q == slot_key_s3) &&
      (slot_kind_s3 == SLOT_SAMPLE || slot_kind_s3 == SLOT_CODE);
  assign merge_push = slot_valid_s3 && merge_open_q && !merge_match;
  assign slot_re_wide = {{(ACC_W - 16) {slot_re_s3[15]}}, slot_re_s3};
  assign slot_im_wide = {{(ACC_W - 16) {slot_im_s3[15]}}, slot_im_s3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_open_q <= 1'b0;
    end else if (fill_clear) begin
      merge_open_q <= 1'b0;
    end else if (slot_valid_s3 && !merge_match) begin
      merge_open_q <= (slot_kind_s3 != SLOT_FLUSH);
    end
  end

  always @(posedge clk) begin
    if (slot_valid_s3) begin
      if (merge_match) begin
        if (slot_odd_s3) begin
          merge_odd_re_q <= merge_odd_re_q + slot_re_wide;
          merge_odd_im_q <= merge_odd_im_q + slot_im_wide;
        end else begin
          merge_even_re_q <= merge_even_re_q + slot_re_wide;
          merge_even_im_q <= merge_even_im_q + slot_im_wide;
        end
      end else begin
        merge_key_q     <= slot_key_s3;
        merge_word_q    <= slot_word_s3;
        merge_first_q   <= slot_first_s3;
        merge_even_re_q <= slot_odd_s3 ? {ACC_W{1'b0}} : slot_re_wide;
        merge_even_im_q <= slot_odd_s3 ? {ACC_W{1'b0}} : slot_im_wide;
        merge_odd_re_q  <= slot_odd_s3 ? slot_re_wide : {ACC_W{1'b0}};
        merge_odd_im_q  <= slot_odd_s3 ? slot_im_wide : {ACC_W{1'b0}};
      end
    end
  end

  // word queue
  assign queue_in = {
    merge_word_q,
    merge_first_q,
    clamp_delta(merge_even_re_q),
    clamp_delta(merge_even_im_q),
    clamp_delta(merge_odd_re_q),
    clamp_delta(merge_odd_im_q)
  };

  mgn_fifo_sync #(
      .WIDTH (QUEUE_W),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (merge_push),
      .in_ready (queue_in_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_ready),
      .out_data (queue_out),
      .count    (queue_count)
  );

  // word update
  assign head_word = queue_out[QUEUE_W-1-:WORD_W];
  assign head_first = queue_out[4*DELTA_W];
  assign head_bank = head_word[0];

  // A word issues only in the cycles of its own bank's parity. Its write comes
  // three cycles later, in the other parity, so a read never meets a write.
  // Waiting only on a real collision is not enough, because one wait shifts
  // the parity and every later word of that bank then collides.
  assign head_conflict = (head_bank != bank_slot_q);

  // After an abort the idle fill side empties the queue without touching the RAMs.
  assign queue_ready = !head_conflict || fill_idle;
  assign head_issue = queue_valid && queue_ready && !fill_idle;
  assign head_read = head_issue && !head_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_s1 <= 1'b0;
      upd_valid_s2 <= 1'b0;
      upd_valid_s3 <= 1'b0;
      bank_slot_q  <= 1'b0;
    end else begin
      upd_valid_s1 <= head_issue && !fill_clear;
      upd_valid_s2 <= upd_valid_s1 && !fill_clear;
      upd_valid_s3 <= upd_valid_s2 && !fill_clear;
      bank_slot_q  <= !bank_slot_q;
    end
  end

  always @(posedge clk) begin
    upd_first_s1 <= head_first;
    upd_word_s1  <= head_word;
    upd_delta_s1 <= queue_out[4*DELTA_W-1:0];
    upd_first_s2 <= upd_first_s1;
    upd_word_s2  <= upd_word_s1;
    upd_delta_s2 <= upd_delta_s1;
  end

  // add and saturate, the RAM word arrives two cycles after the read
  assign old_word = upd_first_s2 ? 64'd0 : (upd_word_s2[0] ? ram_rdata_1 : ram_rdata_0);

  genvar part;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_part
      // delta order in the queue: even re, even im, odd re, odd im
      wire signed [DELTA_W-1:0] part_delta = upd_delta_s2[(3-part)*DELTA_W+:DELTA_W];
      wire signed [15:0] part_old = old_word[part*16+:16];
      wire signed [18:0] part_sum = {{3{part_old[15]}}, part_old} + {part_delta[17], part_delta};
      wire part_high = (part_sum > STORE_MAX);
      wire part_low = (part_sum < -STORE_MAX);
      wire [15:0] part_new = part_high ? 16'sd32767 : (part_low ? -16'sd32767 : part_sum[15:0]);

      assign new_word[part*16+:16] = part_new;
      assign new_sat[part] = part_high || part_low;
    end
  endgenerate

  assign new_magnitude = magnitude(
      new_word[15:0]
  ) | magnitude(
      new_word[31:16]
  ) | magnitude(
      new_word[47:32]
  ) | magnitude(
      new_word[63:48]
  );

  function [14:0] magnitude(input [15:0] value);
    begin
      magnitude = value[15] ? (~value[14:0] + 15'd1) : value[14:0];
    end
  endfunction

  always @(posedge clk) begin
    upd_word_s3 <= upd_word_s2;
    upd_data_s3 <= new_word;
    upd_magnitude_s3 <= new_magnitude;
    upd_sat_s3 <= {2'd0, new_sat[0]} + {2'd0, new_sat[1]} + {2'd0, new_sat[2]} + {2'd0, new_sat[3]};
  end

  // block maximum, as the OR of the written magnitudes
  always @(posedge clk) begin
    if (magnitude_clear) begin
      blk_magnitude_q <= 15'd0;
    end else if (upd_valid_s3) begin
      blk_magnitude_q <= blk_magnitude_q | upd_magnitude_s3;
    end
  end

  // RAM ports, a bank either reads the queue head or writes stage 3
  assign ram_en[0] = (head_read && !head_bank) || (upd_valid_s3 && !upd_word_s3[0]);
  assign ram_en[1] = (head_read && head_bank) || (upd_valid_s3 && upd_word_s3[0]);
  assign ram_we[0] = upd_valid_s3 && !upd_word_s3[0];
  assign ram_we[1] = upd_valid_s3 && upd_word_s3[0];
  assign ram_addr_0 = ram_we[0] ? upd_word_s3[WORD_W-1:1] : head_word[WORD_W-1:1];
  assign ram_addr_1 = ram_we[1] ? upd_word_s3[WORD_W-1:1] : head_word[WORD_W-1:1];
  assign ram_wdata = upd_data_s3;

  assign update_busy = merge_open_q || queue_valid || upd_valid_s1 || upd_valid_s2 || upd_valid_s3;
  assign sat_inc = upd_valid_s3 ? upd_sat_s3 : 3'd0;

endmodule
