// Read-modify-write of the grid stores at one cell per clock.
// Cells are placed by offset and window, paired (k, k + N/2) into one store
// word and updated as one operation: the previous-output store is read on
// the op cycle R and written at R+3, the sum stores are read at R+4 and
// written at R+7, so every read lands on an even phase and every write on
// an odd one. An op that reads the word the op two cycles ahead of it is
// still writing takes that op's write data instead of the stale read.
module mgn_det_accum (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // job settings
    input wire [ 1:0] cfg_mode,
    input wire [ 7:0] cfg_ref_exp,
    input wire [ 5:0] cfg_prev_exp,
    input wire [12:0] cfg_point_mask,
    input wire [12:0] cfg_win_start,
    input wire [13:0] cfg_win_len,
    input wire [12:0] cfg_half_points,

    // cells, with the frame context valid on the first cell
    input wire        in_valid,
    input wire [15:0] in_re,
    input wire [15:0] in_im,
    input wire [12:0] in_index,
    input wire        in_sof,
    input wire        in_eof,
    input wire [12:0] in_offset,
    input wire [14:0] in_base,
    input wire [ 5:0] in_exp,
    input wire [10:0] in_pass,
    input wire [ 6:0] in_plane,
    input wire [ 6:0] in_bin,
    input wire        in_last_pass,
    input wire        in_last,

    // stores
    output reg         prev_en,
    output reg         prev_we,
    output reg  [13:0] prev_addr,
    output reg  [63:0] prev_wdata,
    input  wire [63:0] prev_rdata,
    output reg         sum_en,
    output reg         sum_we,
    output reg  [13:0] sum_addr,
    output reg  [63:0] sum_re_wdata,
    output reg  [63:0] sum_im_wdata,
    input  wire [63:0] sum_re_rdata,
    input  wire [63:0] sum_im_rdata,

    // updated cells, in arrival order
    output reg        out_valid,
    output reg        out_eof,
    output reg        out_last,
    output reg [31:0] out_sum_re,
    output reg [31:0] out_sum_im,
    output reg [12:0] out_point,
    output reg [ 6:0] out_bin,
    output reg [ 6:0] out_plane,
    output reg [10:0] out_pass,
    output reg        out_final,
    output reg [ 1:0] out_sat_count
);

  localparam [1:0] MODE_PCND = 2'd1;
  localparam [1:0] MODE_PCDD = 2'd2;

  // frame context fields
  localparam integer CTX_EXP = 0;
  localparam integer CTX_PASS = 6;
  localparam integer CTX_PLANE = 17;
  localparam integer CTX_BIN = 24;
  localparam integer CTX_FINAL = 31;
  localparam integer CTX_LAST = 32;
  localparam integer CTX_BASE = 33;
  localparam integer CTX_W = 48;

  // cell record fields after placement
  localparam integer CELL_RE = 0;
  localparam integer CELL_IM = 16;
  localparam integer CELL_VRE = 32;
  localparam integer CELL_VIM = 48;
  localparam integer CELL_VCLIP = 64;
  localparam integer CELL_POINT = 65;
  localparam integer CELL_KEPT = 78;
  localparam integer CELL_HALF = 79;
  localparam integer CELL_WORD = 80;
  localparam integer CELL_W = 94;

  // frame context
  reg  [CTX_W-1:0] ctx_q;
  wire [CTX_W-1:0] ctx_in = {in_base, in_last, in_last_pass, in_bin, in_plane, in_pass, in_exp};
  reg  [     12:0] offset_q;
  wire [CTX_W-1:0] ctx_now = (in_valid && in_sof) ? ctx_in : ctx_q;
  wire [     12:0] offset_now = (in_valid && in_sof) ? in_offset : offset_q;

  always @(posedge clk) begin
    if (in_valid && in_sof) begin
      ctx_q    <= ctx_in;
      offset_q <= in_offset;
    end
  end

  // x1: code-phase point
  reg             valid_x1;
  reg             sof_x1;
  reg             eof_x1;
  reg [     15:0] re_x1;
  reg [     15:0] im_x1;
  reg [     12:0] point_x1;
  reg [CTX_W-1:0] ctx_x1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_x1 <= 1'b0;
    end else begin
      valid_x1 <= in_valid && !flush;
    end
  end

  always @(posedge clk) begin
    sof_x1   <= in_sof;
    eof_x1   <= in_eof;
    re_x1    <= in_re;
    im_x1    <= in_im;
    point_x1 <= (in_index - offset_now) & cfg_point_mask;
    ctx_x1   <= ctx_now;
  end

  // x2: window test, previous output scaling
  wire signed [7:0] prev_shift_x1 = $signed(
      {{2{ctx_x1[CTX_EXP+5]}}, ctx_x1[CTX_EXP+:6]}
  ) - $signed(
      {{2{cfg_prev_exp[5]}}, cfg_prev_exp}
  );
  wire [15:0] vre_x1;
  wire [15:0] vim_x1;
  wire vre_clip_x1;
  wire vim_clip_x1;

  wire [15:0] prev_amounts_x1 = shift_amounts({{2{prev_shift_x1[7]}}, prev_shift_x1}, 8'd16, 8'd17);

  mgn_det_shift #(
      .IN_W (16),
      .OUT_W(16)
  ) u_prev_re (
      .clk         (clk),
      .value       (re_x1),
      .left_amount (prev_amounts_x1[15:8]),
      .right_amount(prev_amounts_x1[7:0]),
      .out_unsigned(1'b0),
      .result      (vre_x1),
      .clipped     (vre_clip_x1)
  );

  mgn_det_shift #(
      .IN_W (16),
      .OUT_W(16)
  ) u_prev_im (
      .clk         (clk),
      .value       (im_x1),
      .left_amount (prev_amounts_x1[15:8]),
      .right_amount(prev_amounts_x1[7:0]),
      .out_unsigned(1'b0),
      .result      (vim_x1),
      .clipped     (vim_clip_x1)
  );

  wire [     12:0] index_x1 = (point_x1 - cfg_win_start) & cfg_point_mask;

  reg              valid_x2;
  reg              sof_x2;
  reg              eof_x2;
  reg  [     15:0] re_x2;
  reg  [     15:0] im_x2;
  reg  [     15:0] vre_x2;
  reg  [     15:0] vim_x2;
  reg              vclip_x2;
  reg  [     12:0] point_x2;
  reg  [     12:0] index_x2;
  reg              kept_x2;
  reg  [CTX_W-1:0] ctx_x2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_x2 <= 1'b0;
    end else begin
      valid_x2 <= valid_x1 && !flush;
    end
  end

  always @(posedge clk) begin
    sof_x2   <= sof_x1;
    eof_x2   <= eof_x1;
    re_x2    <= re_x1;
    im_x2    <= im_x1;
    vre_x2   <= vre_x1;
    vim_x2   <= vim_x1;
    vclip_x2 <= vre_clip_x1 | vim_clip_x1;
    point_x2 <= point_x1;
    index_x2 <= index_x1;
    kept_x2  <= {1'b0, index_x1} < cfg_win_len;
    ctx_x2   <= ctx_x1;
  end

  // x3: store slot
  wire [13:0] word_x2;
  wire        half_x2;

  mgn_det_slot u_slot (
      .base       (ctx_x2[CTX_BASE+:15]),
      .index      (index_x2),
      .win_len    (cfg_win_len),
      .half_points(cfg_half_points),
      .word       (word_x2),
      .half       (half_x2)
  );

  reg              valid_x3;
  reg              sof_x3;
  reg              eof_x3;
  reg [CELL_W-1:0] cell_x3;
  reg [ CTX_W-1:0] ctx_x3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_x3 <= 1'b0;
    end else begin
      valid_x3 <= valid_x2 && !flush;
    end
  end

  always @(posedge clk) begin
    sof_x3  <= sof_x2;
    eof_x3  <= eof_x2;
    cell_x3 <= {word_x2, half_x2, kept_x2, point_x2, vclip_x2, vim_x2, vre_x2, im_x2, re_x2};
    ctx_x3  <= ctx_x2;
  end

  // Phase alignment. A frame that starts on the wrong phase is sent
  // through one extra register, so the reads of every op fall on the same
  // phase and never meet a write. The delay can only change at a frame
  // start after a gap, so no cell is lost or reordered.
  reg               phase;
  reg               delay_q;
  reg               valid_dl;
  reg               sof_dl;
  reg               eof_dl;
  reg  [CELL_W-1:0] cell_dl;
  reg  [ CTX_W-1:0] ctx_dl;

  wire              delay_now = (valid_x3 && sof_x3) ? phase : delay_q;
  wire              valid_pa = delay_now ? valid_dl : valid_x3;
  wire              sof_pa = delay_now ? sof_dl : sof_x3;
  wire              eof_pa = delay_now ? eof_dl : eof_x3;
  wire [CELL_W-1:0] cell_pa = delay_now ? cell_dl : cell_x3;
  wire [ CTX_W-1:0] ctx_pa = delay_now ? ctx_dl : ctx_x3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase    <= 1'b0;
      delay_q  <= 1'b0;
      valid_dl <= 1'b0;
    end else begin
      phase    <= ~phase;
      delay_q  <= delay_now;
      valid_dl <= valid_x3 && !flush;
    end
  end

  always @(posedge clk) begin
    sof_dl  <= sof_x3;
    eof_dl  <= eof_x3;
    cell_dl <= cell_x3;
    ctx_dl  <= ctx_x3;
  end

  // pair the cells k and k + N/2
  reg               second_q;
  reg  [CELL_W-1:0] first_cell_q;

  wire              is_second = valid_pa && !sof_pa && second_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
    end else if (flush) begin
      second_q <= 1'b0;
    end else if (valid_pa) begin
      second_q <= !is_second;
    end
  end

  always @(posedge clk) begin
    if (valid_pa && !is_second) begin
      first_cell_q <= cell_pa;
    end
  end

  // op at cycle R
  reg               op_live_r;
  reg               op_access_r;
  reg  [CELL_W-1:0] op_a_r;
  reg  [CELL_W-1:0] op_b_r;
  reg               op_eof_r;
  reg  [ CTX_W-1:0] op_ctx_r;

  wire              kept_a_pa = first_cell_q[CELL_KEPT];
  wire              kept_b_pa = cell_pa[CELL_KEPT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_live_r   <= 1'b0;
      op_access_r <= 1'b0;
    end else begin
      op_live_r   <= is_second && !flush;
      op_access_r <= is_second && !flush && (kept_a_pa || kept_b_pa);
    end
  end

  always @(posedge clk) begin
    op_a_r   <= first_cell_q;
    op_b_r   <= cell_pa;
    op_eof_r <= eof_pa;
    op_ctx_r <= ctx_pa;
  end

  wire [13:0] op_word_r = op_a_r[CELL_KEPT] ? op_a_r[CELL_WORD+:14] : op_b_r[CELL_WORD+:14];

  // ops two cycles apart: the later one forwards
  reg         access_1;
  reg         access_2;
  reg  [13:0] word_1;
  reg  [13:0] word_2;
  wire        hazard_r = op_access_r && access_2 && (word_2 == op_word_r);

  // {left, right} shift amounts, clamped where the result stops changing
  function [15:0] shift_amounts(input signed [9:0] shift, input [7:0] left_max,
                                input [7:0] right_max);
    reg signed [9:0] negated;
    begin
      negated = -shift;
      if (!shift[9]) begin
        shift_amounts = {(shift > $signed({2'b00, left_max})) ? left_max : shift[7:0], 8'd0};
      end else begin
        shift_amounts = {8'd0, (negated > $signed({2'b00, right_max})) ? right_max : negated[7:0]};
      end
    end
  endfunction

  // per-half view of an op
  function [CELL_W-1:0] half_cell(input [CELL_W-1:0] cell_a, input [CELL_W-1:0] cell_b,
                                  input half_sel);
    begin
      if (cell_a[CELL_KEPT] && cell_a[CELL_HALF] == half_sel) begin
        half_cell = cell_a;
      end else if (cell_b[CELL_KEPT] && cell_b[CELL_HALF] == half_sel) begin
        half_cell = cell_b;
      end else begin
        half_cell = {CELL_W{1'b0}};
      end
    end
  endfunction

  // pipeline from R to R+7
  reg live_1, live_2, live_3, live_4, live_5, live_6, live_7;
  reg access_3, access_4, access_5, access_6, access_7;
  reg hazard_1, hazard_2, hazard_3, hazard_4, hazard_5, hazard_6;
  reg [CELL_W-1:0] half0_1, half1_1, half0_2, half1_2, half0_3, half1_3;
  reg [CELL_W-1:0] half0_4, half1_4, half0_5, half1_5, half0_6, half1_6;
  reg [CELL_W-1:0] cell_a_1, cell_a_2, cell_a_3, cell_a_4, cell_a_5, cell_a_6, cell_a_7;
  reg [CELL_W-1:0] cell_b_1, cell_b_2, cell_b_3, cell_b_4, cell_b_5, cell_b_6, cell_b_7;
  reg eof_1, eof_2, eof_3, eof_4, eof_5, eof_6, eof_7;
  reg [CTX_W-1:0] ctx_1, ctx_2, ctx_3, ctx_4, ctx_5, ctx_6, ctx_7;
  reg [13:0] word_3, word_4, word_5, word_6, word_7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_1   <= 1'b0;
      live_2   <= 1'b0;
      live_3   <= 1'b0;
      live_4   <= 1'b0;
      live_5   <= 1'b0;
      live_6   <= 1'b0;
      live_7   <= 1'b0;
      access_1 <= 1'b0;
      access_2 <= 1'b0;
      access_3 <= 1'b0;
      access_4 <= 1'b0;
      access_5 <= 1'b0;
      access_6 <= 1'b0;
      access_7 <= 1'b0;
    end else begin
      live_1   <= op_live_r && !flush;
      live_2   <= live_1 && !flush;
      live_3   <= live_2 && !flush;
      live_4   <= live_3 && !flush;
      live_5   <= live_4 && !flush;
      live_6   <= live_5 && !flush;
      live_7   <= live_6 && !flush;
      access_1 <= op_access_r && !flush;
      access_2 <= access_1 && !flush;
      access_3 <= access_2 && !flush;
      access_4 <= access_3 && !flush;
      access_5 <= access_4 && !flush;
      access_6 <= access_5 && !flush;
      access_7 <= access_6 && !flush;
    end
  end

  always @(posedge clk) begin
    hazard_1 <= hazard_r;
    hazard_2 <= hazard_1;
    hazard_3 <= hazard_2;
    hazard_4 <= hazard_3;
    hazard_5 <= hazard_4;
    hazard_6 <= hazard_5;
    word_1   <= op_word_r;
    word_2   <= word_1;
    word_3   <= word_2;
    word_4   <= word_3;
    word_5   <= word_4;
    word_6   <= word_5;
    word_7   <= word_6;
    half0_1  <= half_cell(op_a_r, op_b_r, 1'b0);
    half1_1  <= half_cell(op_a_r, op_b_r, 1'b1);
    half0_2  <= half0_1;
    half1_2  <= half1_1;
    half0_3  <= half0_2;
    half1_3  <= half1_2;
    half0_4  <= half0_3;
    half1_4  <= half1_3;
    half0_5  <= half0_4;
    half1_5  <= half1_4;
    half0_6  <= half0_5;
    half1_6  <= half1_5;
    cell_a_1 <= op_a_r;
    cell_a_2 <= cell_a_1;
    cell_a_3 <= cell_a_2;
    cell_a_4 <= cell_a_3;
    cell_a_5 <= cell_a_4;
    cell_a_6 <= cell_a_5;
    cell_a_7 <= cell_a_6;
    cell_b_1 <= op_b_r;
    cell_b_2 <= cell_b_1;
    cell_b_3 <= cell_b_2;
    cell_b_4 <= cell_b_3;
    cell_b_5 <= cell_b_4;
    cell_b_6 <= cell_b_5;
    cell_b_7 <= cell_b_6;
    eof_1    <= op_eof_r;
    eof_2    <= eof_1;
    eof_3    <= eof_2;
    eof_4    <= eof_3;
    eof_5    <= eof_4;
    eof_6    <= eof_5;
    eof_7    <= eof_6;
    ctx_1    <= op_ctx_r;
    ctx_2    <= ctx_1;
    ctx_3    <= ctx_2;
    ctx_4    <= ctx_3;
    ctx_5    <= ctx_4;
    ctx_6    <= ctx_5;
    ctx_7    <= ctx_6;
  end

  // R+2: previous output word
  reg  [63:0] prev_last_wdata;
  reg  [63:0] sum_re_last_wdata;
  reg  [63:0] sum_im_last_wdata;
  wire [63:0] prev_word_2 = hazard_2 ? prev_last_wdata : prev_rdata;
  wire        is_pcdd = cfg_mode == MODE_PCDD;

  reg  [63:0] prev_word_3;

  always @(posedge clk) begin
    prev_word_3 <= prev_word_2;
  end

  // R+3 to R+6: detector terms, scaled to the reference exponent
  wire signed [9:0] exp_3 = $signed({{4{ctx_3[CTX_EXP+5]}}, ctx_3[CTX_EXP+:6]});
  wire signed [9:0] ref_exp = $signed({{2{cfg_ref_exp[7]}}, cfg_ref_exp});
  wire signed [9:0] prev_exp = $signed({{4{cfg_prev_exp[5]}}, cfg_prev_exp});
  reg signed  [9:0] term_shift_3;
  reg         [7:0] term_left_4;
  reg         [7:0] term_right_4;

  always @(*) begin
    case (cfg_mode)
      MODE_PCND: term_shift_3 = exp_3 + exp_3 - ref_exp;
      MODE_PCDD: term_shift_3 = exp_3 + prev_exp - ref_exp;
      default:   term_shift_3 = exp_3 - ref_exp;
    endcase
  end

  wire [15:0] term_amounts_3 = shift_amounts(term_shift_3, 8'd32, 8'd35);

  always @(posedge clk) begin
    term_left_4  <= term_amounts_3[15:8];
    term_right_4 <= term_amounts_3[7:0];
  end

  // R+3: previous output write
  always @(*) begin
    prev_en    = 1'b0;
    prev_we    = 1'b0;
    prev_addr  = op_word_r;
    prev_wdata = prev_word_3;
    if (access_3 && is_pcdd) begin
      prev_en   = 1'b1;
      prev_we   = 1'b1;
      prev_addr = word_3;
      if (half0_3[CELL_KEPT]) begin
        prev_wdata[31:0] = {half0_3[CELL_VIM+:16], half0_3[CELL_VRE+:16]};
      end
      if (half1_3[CELL_KEPT]) begin
        prev_wdata[63:32] = {half1_3[CELL_VIM+:16], half1_3[CELL_VRE+:16]};
      end
    end else if (op_access_r && is_pcdd) begin
      prev_en = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (prev_en && prev_we) begin
      prev_last_wdata <= prev_wdata;
    end
  end

  // R+6: sum update
  wire [63:0] sum_re_word_6 = hazard_6 ? sum_re_last_wdata : sum_re_rdata;
  wire [63:0] sum_im_word_6 = hazard_6 ? sum_im_last_wdata : sum_im_rdata;
  wire [10:0] pass_6 = ctx_6[CTX_PASS+:11];
  wire        write_zero_6 = is_pcdd && pass_6 == 11'd0;
  wire        write_first_6 = is_pcdd ? (pass_6 == 11'd1) : (pass_6 == 11'd0);
  wire [31:0] new_re0_6, new_im0_6, new_re1_6, new_im1_6;
  wire new_clip0_6, new_clip1_6;

  mgn_det_term u_term0 (
      .clk         (clk),
      .cfg_mode    (cfg_mode),
      .in_re       (half0_3[CELL_RE+:16]),
      .in_im       (half0_3[CELL_IM+:16]),
      .prev_re     (prev_word_3[15:0]),
      .prev_im     (prev_word_3[31:16]),
      .left_amount (term_left_4),
      .right_amount(term_right_4),
      .sum_re      (sum_re_word_6[31:0]),
      .sum_im      (sum_im_word_6[31:0]),
      .sum_zero    (write_zero_6),
      .sum_first   (write_first_6),
      .new_re      (new_re0_6),
      .new_im      (new_im0_6),
      .new_clip    (new_clip0_6)
  );

  mgn_det_term u_term1 (
      .clk         (clk),
      .cfg_mode    (cfg_mode),
      .in_re       (half1_3[CELL_RE+:16]),
      .in_im       (half1_3[CELL_IM+:16]),
      .prev_re     (prev_word_3[47:32]),
      .prev_im     (prev_word_3[63:48]),
      .left_amount (term_left_4),
      .right_amount(term_right_4),
      .sum_re      (sum_re_word_6[63:32]),
      .sum_im      (sum_im_word_6[63:32]),
      .sum_zero    (write_zero_6),
      .sum_first   (write_first_6),
      .new_re      (new_re1_6),
      .new_im      (new_im1_6),
      .new_clip    (new_clip1_6)
  );

  reg [63:0] new_re_7;
  reg [63:0] new_im_7;
  reg sat0_7;
  reg sat1_7;

  always @(posedge clk) begin
    new_re_7 <= {
      half1_6[CELL_KEPT] ? new_re1_6 : sum_re_word_6[63:32],
      half0_6[CELL_KEPT] ? new_re0_6 : sum_re_word_6[31:0]
    };
    new_im_7 <= {
      half1_6[CELL_KEPT] ? new_im1_6 : sum_im_word_6[63:32],
      half0_6[CELL_KEPT] ? new_im0_6 : sum_im_word_6[31:0]
    };
    sat0_7 <= half0_6[CELL_KEPT] && (new_clip0_6 || is_pcdd && half0_6[CELL_VCLIP]);
    sat1_7 <= half1_6[CELL_KEPT] && (new_clip1_6 || is_pcdd && half1_6[CELL_VCLIP]);
  end

  // R+4 read and R+7 write of the sum stores
  always @(*) begin
    sum_en       = 1'b0;
    sum_we       = 1'b0;
    sum_addr     = word_4;
    sum_re_wdata = new_re_7;
    sum_im_wdata = new_im_7;
    if (access_7) begin
      sum_en   = 1'b1;
      sum_we   = 1'b1;
      sum_addr = word_7;
    end else if (access_4) begin
      sum_en = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (sum_en && sum_we) begin
      sum_re_last_wdata <= sum_re_wdata;
      sum_im_last_wdata <= sum_im_wdata;
    end
  end

  // updated cells: A at R+7, B at R+8
  reg              b_pending_q;
  reg [CELL_W-1:0] b_cell_q;
  reg [      63:0] b_re_q;
  reg [      63:0] b_im_q;
  reg              b_eof_q;
  reg [ CTX_W-1:0] b_ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_pending_q <= 1'b0;
    end else begin
      b_pending_q <= live_7 && !flush;
    end
  end

  always @(posedge clk) begin
    b_cell_q <= cell_b_7;
    b_re_q   <= new_re_7;
    b_im_q   <= new_im_7;
    b_eof_q  <= eof_7;
    b_ctx_q  <= ctx_7;
  end

  reg              emit_valid;
  reg              emit_kept;
  reg              emit_eof;
  reg [CELL_W-1:0] emit_cell;
  reg [      63:0] emit_re;
  reg [      63:0] emit_im;
  reg [ CTX_W-1:0] emit_ctx;

  always @(*) begin
    emit_valid = 1'b0;
    emit_kept  = 1'b0;
    emit_eof   = 1'b0;
    emit_cell  = cell_a_7;
    emit_re    = new_re_7;
    emit_im    = new_im_7;
    emit_ctx   = ctx_7;
    if (live_7) begin
      emit_valid = 1'b1;
      emit_kept  = cell_a_7[CELL_KEPT];
    end else if (b_pending_q) begin
      emit_valid = 1'b1;
      emit_kept  = b_cell_q[CELL_KEPT];
      emit_eof   = b_eof_q;
      emit_cell  = b_cell_q;
      emit_re    = b_re_q;
      emit_im    = b_im_q;
      emit_ctx   = b_ctx_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid     <= 1'b0;
      out_eof       <= 1'b0;
      out_last      <= 1'b0;
      out_sat_count <= 2'd0;
    end else begin
      out_valid     <= emit_valid && emit_kept && !flush;
      out_eof       <= emit_valid && emit_eof && !flush;
      out_last      <= emit_valid && emit_eof && emit_ctx[CTX_LAST] && !flush;
      out_sat_count <= (live_7 && !flush) ? {1'b0, sat0_7} + {1'b0, sat1_7} : 2'd0;
    end
  end

  always @(posedge clk) begin
    out_sum_re <= emit_cell[CELL_HALF] ? emit_re[63:32] : emit_re[31:0];
    out_sum_im <= emit_cell[CELL_HALF] ? emit_im[63:32] : emit_im[31:0];
    out_point  <= emit_cell[CELL_POINT+:13];
    out_bin    <= emit_ctx[CTX_BIN+:7];
    out_plane  <= emit_ctx[CTX_PLANE+:7];
    out_pass   <= emit_ctx[CTX_PASS+:11];
    out_final  <= emit_ctx[CTX_FINAL];
  end

endmodule
