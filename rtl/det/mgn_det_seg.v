// Read-modify-write of the grid stores for segmented jobs.
// Every kept cell (index below N/2) owns one word in each store: the segment
// sum Z sits in the upper halves and the detector sums in the lower ones.
// Each kept cell adds its scaled value into Z, and the frame of the last
// segment of a code period also runs the job's detector on the whole-period
// sum. All three stores are read on the op cycle R and written at R+9, so
// with frames aligned to one phase reads and writes never meet. A cell is
// revisited only a whole frame later, so no forwarding is needed.
module mgn_det_seg (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // job settings
    input wire [ 1:0] cfg_mode,
    input wire [ 7:0] cfg_ref_exp,
    input wire [ 5:0] cfg_prev_exp,
    input wire [ 7:0] cfg_seg_exp,
    input wire [12:0] cfg_half_points,
    input wire [ 3:0] cfg_log2h,
    input wire [ 7:0] cfg_bins,
    input wire [ 7:0] cfg_segments,
    input wire [ 7:0] cfg_rows,
    input wire [ 7:0] cfg_row_first,

    // cells, with the frame context valid on the first cell
    input wire        in_valid,
    input wire [15:0] in_re,
    input wire [15:0] in_im,
    input wire [12:0] in_index,
    input wire        in_sof,
    input wire        in_eof,
    input wire [ 5:0] in_exp,
    input wire [10:0] in_pass,
    input wire [ 6:0] in_plane,
    input wire [ 6:0] in_bin,
    input wire [ 7:0] in_seg,
    input wire [ 7:0] in_row,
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

    // updated cells of complete code periods, in arrival order
    output reg        out_valid,
    output reg        out_eof,
    output reg        out_last,
    output reg        out_period,
    output reg [31:0] out_sum_re,
    output reg [31:0] out_sum_im,
    output reg [13:0] out_point,
    output reg [ 6:0] out_bin,
    output reg [ 6:0] out_plane,
    output reg [10:0] out_pass,
    output reg        out_final,
    output reg        out_sat
);

  localparam [1:0] MODE_PCND = 2'd1;
  localparam [1:0] MODE_PCDD = 2'd2;

  localparam integer WRITE_STAGE = 9;

  // frame context fields
  localparam integer CTX_EXP = 0;
  localparam integer CTX_PASS = 6;
  localparam integer CTX_PLANE = 17;
  localparam integer CTX_BIN = 24;
  localparam integer CTX_SEG = 31;
  localparam integer CTX_ROW = 39;
  localparam integer CTX_FINAL = 47;
  localparam integer CTX_LAST = 48;
  localparam integer CTX_W = 49;

  // cell record fields after placement
  localparam integer REC_URE = 0;
  localparam integer REC_UIM = 32;
  localparam integer REC_UCLIP = 64;
  localparam integer REC_KEPT = 65;
  localparam integer REC_SOF = 66;
  localparam integer REC_EOF = 67;
  localparam integer REC_TAU = 68;
  localparam integer REC_QROW = 81;
  localparam integer REC_GRID_ROW = 89;
  localparam integer REC_CTX = 103;
  localparam integer REC_W = REC_CTX + CTX_W;

  // op record fields from R on
  localparam integer OP_EXP = 0;
  localparam integer OP_PASS = 6;
  localparam integer OP_PLANE = 17;
  localparam integer OP_BIN = 24;
  localparam integer OP_FINAL = 31;
  localparam integer OP_LAST = 32;
  localparam integer OP_EOF = 33;
  localparam integer OP_FIRST_SEG = 34;
  localparam integer OP_PERIOD = 35;
  localparam integer OP_LAST_ROW = 36;
  localparam integer OP_UCLIP = 37;
  localparam integer OP_POINT = 38;
  localparam integer OP_W = 52;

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

  // {clip, value} of a signed 32-bit sum
  function [32:0] add_signed(input [31:0] left, input [31:0] right);
    reg signed [32:0] wide;
    begin
      wide = $signed({left[31], left}) + $signed({right[31], right});
      if (wide > $signed(33'h0_7FFF_FFFF)) begin
        add_signed = {1'b1, 32'h7FFF_FFFF};
      end else if (wide < $signed(33'h1_8000_0000)) begin
        add_signed = {1'b1, 32'h8000_0000};
      end else begin
        add_signed = {1'b0, wide[31:0]};
      end
    end
  endfunction

  // {clip, value} of a 32-bit value clipped to 16 bits
  function [16:0] clip16(input [31:0] value);
    reg signed [31:0] wide;
    begin
      wide = value;
      if (wide > 32'sd32767) begin
        clip16 = {1'b1, 16'h7FFF};
      end else if (wide < -32'sd32768) begin
        clip16 = {1'b1, 16'h8000};
      end else begin
        clip16 = {1'b0, value[15:0]};
      end
    end
  endfunction

  wire is_pcdd = cfg_mode == MODE_PCDD;
  wire signed [9:0] seg_exp = $signed({{2{cfg_seg_exp[7]}}, cfg_seg_exp});
  wire signed [9:0] ref_exp = $signed({{2{cfg_ref_exp[7]}}, cfg_ref_exp});
  wire signed [9:0] prev_exp = $signed({{4{cfg_prev_exp[5]}}, cfg_prev_exp});
  wire [7:0] seg_last = cfg_segments - 8'd1;
  wire [7:0] row_last = cfg_rows - 8'd1;

  // frame context
  reg [CTX_W-1:0] ctx_q;
  wire [CTX_W-1:0] ctx_in = {
    in_last, in_last_pass, in_row, in_seg, in_bin, in_plane, in_pass, in_exp
  };
  wire [CTX_W-1:0] ctx_now = (in_valid && in_sof) ? ctx_in : ctx_q;

  always @(posedge clk) begin
    if (in_valid && in_sof) begin
      ctx_q <= ctx_in;
    end
  end

  // x1: cell and context
  reg             valid_x1;
  reg             sof_x1;
  reg             eof_x1;
  reg             kept_x1;
  reg [     15:0] re_x1;
  reg [     15:0] im_x1;
  reg [     12:0] tau_x1;
  reg [CTX_W-1:0] ctx_x1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_x1 <= 1'b0;
    end else begin
      valid_x1 <= in_valid && !flush;
    end
  end

  always @(posedge clk) begin
    sof_x1  <= in_sof;
    eof_x1  <= in_eof;
    kept_x1 <= in_index < cfg_half_points;
    re_x1   <= in_re;
    im_x1   <= in_im;
    tau_x1  <= in_index;
    ctx_x1  <= ctx_now;
  end

  // x2: segment term u, plane-bin row, kept row q
  wire signed [9:0] frame_exp_x1 = $signed({{4{ctx_x1[CTX_EXP+5]}}, ctx_x1[CTX_EXP+:6]});
  wire [15:0] term_amounts_x1 = shift_amounts(frame_exp_x1 - seg_exp, 8'd32, 8'd35);
  wire [31:0] u_re_x1;
  wire [31:0] u_im_x1;
  wire u_re_clip_x1;
  wire u_im_clip_x1;

  mgn_det_shift u_seg_re (
      .clk         (clk),
      .value       ({{18{re_x1[15]}}, re_x1}),
      .left_amount (term_amounts_x1[15:8]),
      .right_amount(term_amounts_x1[7:0]),
      .out_unsigned(1'b0),
      .result      (u_re_x1),
      .clipped     (u_re_clip_x1)
  );

  mgn_det_shift u_seg_im (
      .clk         (clk),
      .value       ({{18{im_x1[15]}}, im_x1}),
      .left_amount (term_amounts_x1[15:8]),
      .right_amount(term_amounts_x1[7:0]),
      .out_unsigned(1'b0),
      .result      (u_im_x1),
      .clipped     (u_im_clip_x1)
  );

  wire [8:0] row_diff_x1 = {1'b0, ctx_x1[CTX_ROW+:8]} - {1'b0, cfg_row_first};
  wire [8:0] row_wrap_x1 = row_diff_x1 + {1'b0, cfg_segments};
  wire [7:0] q_row_x1 = row_diff_x1[8] ? row_wrap_x1[7:0] : row_diff_x1[7:0];

  reg valid_x2;
  reg [REC_W-1:0] rec_x2;
  reg [11:0] plane_bin_x2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_x2 <= 1'b0;
    end else begin
      valid_x2 <= valid_x1 && !flush;
    end
  end

  always @(posedge clk) begin
    rec_x2 <= {
      ctx_x1,
      14'd0,
      q_row_x1,
      tau_x1,
      eof_x1,
      sof_x1,
      kept_x1,
      u_re_clip_x1 | u_im_clip_x1,
      u_im_x1,
      u_re_x1
    };
    plane_bin_x2 <= ctx_x1[CTX_PLANE+:7] * cfg_bins + {5'd0, ctx_x1[CTX_BIN+:7]};
  end

  // x3: grid row of the cell, ((h x B + b) x R + q)
  wire [19:0] grid_row_x2 = plane_bin_x2 * cfg_rows + {12'd0, rec_x2[REC_QROW+:8]};

  reg valid_x3;
  reg [REC_W-1:0] rec_x3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_x3 <= 1'b0;
    end else begin
      valid_x3 <= valid_x2 && !flush;
    end
  end

  always @(posedge clk) begin
    rec_x3 <= rec_x2;
    rec_x3[REC_GRID_ROW+:14] <= grid_row_x2[13:0];
  end

  // Phase alignment. A frame that starts on the wrong phase is sent
  // through one extra register, so every read falls on the same phase and
  // every write at R+9 on the other.
  reg              phase;
  reg              delay_q;
  reg              valid_dl;
  reg  [REC_W-1:0] rec_dl;

  wire             delay_now = (valid_x3 && rec_x3[REC_SOF]) ? phase : delay_q;
  wire             valid_pa = delay_now ? valid_dl : valid_x3;
  wire [REC_W-1:0] rec_pa = delay_now ? rec_dl : rec_x3;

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
    rec_dl <= rec_x3;
  end

  // op at cycle R
  wire [CTX_W-1:0] ctx_pa = rec_pa[REC_CTX+:CTX_W];
  wire [     13:0] tau_pa = {1'b0, rec_pa[REC_TAU+:13]};
  wire [     27:0] word_pa = ({14'd0, rec_pa[REC_GRID_ROW+:14]} << cfg_log2h) | {14'd0, tau_pa};
  wire [     21:0] point_pa = ({14'd0, rec_pa[REC_QROW+:8]} << cfg_log2h) | {8'd0, tau_pa};

  reg              live_r;
  reg              access_r;
  reg  [     13:0] word_r;
  reg  [     31:0] u_re_r;
  reg  [     31:0] u_im_r;
  reg  [ OP_W-1:0] op_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_r   <= 1'b0;
      access_r <= 1'b0;
    end else begin
      live_r   <= valid_pa && !flush;
      access_r <= valid_pa && rec_pa[REC_KEPT] && !flush;
    end
  end

  always @(posedge clk) begin
    word_r <= word_pa[13:0];
    u_re_r <= rec_pa[REC_URE+:32];
    u_im_r <= rec_pa[REC_UIM+:32];
    op_r <= {
      point_pa[13:0],
      rec_pa[REC_UCLIP],
      rec_pa[REC_QROW+:8] == row_last,
      ctx_pa[CTX_SEG+:8] == seg_last,
      ctx_pa[CTX_SEG+:8] == 8'd0,
      rec_pa[REC_EOF],
      ctx_pa[CTX_LAST],
      ctx_pa[CTX_FINAL],
      ctx_pa[CTX_BIN+:7],
      ctx_pa[CTX_PLANE+:7],
      ctx_pa[CTX_PASS+:11],
      ctx_pa[CTX_EXP+:6]
    };
  end

  // pipeline from R to R+9
  reg [WRITE_STAGE:1] live_p;
  reg [WRITE_STAGE:1] access_p;
  reg [OP_W-1:0] op_p[1:WRITE_STAGE];
  reg [13:0] word_p[1:WRITE_STAGE];
  reg [31:0] u_re_1, u_im_1, u_re_2, u_im_2;

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_p   <= {WRITE_STAGE{1'b0}};
      access_p <= {WRITE_STAGE{1'b0}};
    end else if (flush) begin
      live_p   <= {WRITE_STAGE{1'b0}};
      access_p <= {WRITE_STAGE{1'b0}};
    end else begin
      live_p   <= {live_p[WRITE_STAGE-1:1], live_r};
      access_p <= {access_p[WRITE_STAGE-1:1], access_r};
    end
  end

  always @(posedge clk) begin
    op_p[1]   <= op_r;
    word_p[1] <= word_r;
    for (stage = 2; stage <= WRITE_STAGE; stage = stage + 1) begin
      op_p[stage]   <= op_p[stage-1];
      word_p[stage] <= word_p[stage-1];
    end
    u_re_1 <= u_re_r;
    u_im_1 <= u_im_r;
    u_re_2 <= u_re_1;
    u_im_2 <= u_im_1;
  end

  // R+2: segment sum
  wire [32:0] z_re_add_2 = add_signed(sum_re_rdata[63:32], u_re_2);
  wire [32:0] z_im_add_2 = add_signed(sum_im_rdata[63:32], u_im_2);
  wire first_seg_2 = op_p[2][OP_FIRST_SEG];

  // stored words carried to the write: {prev high, v, Si, Sr, Zi, Zr}
  localparam integer DAT_ZRE = 0;
  localparam integer DAT_ZIM = 32;
  localparam integer DAT_SRE = 64;
  localparam integer DAT_SIM = 96;
  localparam integer DAT_V = 128;
  localparam integer DAT_PREV_HI = 160;
  localparam integer DAT_W = 192;

  reg [DAT_W-1:0] dat_p[3:WRITE_STAGE];
  reg zclip_3;

  always @(posedge clk) begin
    dat_p[3] <= {
      prev_rdata[63:32],
      prev_rdata[31:0],
      sum_im_rdata[31:0],
      sum_re_rdata[31:0],
      first_seg_2 ? u_im_2 : z_im_add_2[31:0],
      first_seg_2 ? u_re_2 : z_re_add_2[31:0]
    };
    zclip_3 <= !first_seg_2 && (z_re_add_2[32] || z_im_add_2[32]);
    for (stage = 4; stage <= WRITE_STAGE; stage = stage + 1) begin
      dat_p[stage] <= dat_p[stage-1];
    end
  end

  // R+3: detector input y' = satS(Z, 16)
  wire [16:0] y_re_3 = clip16(dat_p[3][DAT_ZRE+:32]);
  wire [16:0] y_im_3 = clip16(dat_p[3][DAT_ZIM+:32]);

  reg [15:0] y_re_4;
  reg [15:0] y_im_4;
  reg zclip_4;
  reg yclip_4;

  always @(posedge clk) begin
    y_re_4  <= y_re_3[15:0];
    y_im_4  <= y_im_3[15:0];
    zclip_4 <= zclip_3;
    yclip_4 <= y_re_3[16] || y_im_3[16];
  end

  // R+4: the new previous output
  wire [15:0] prev_amounts = shift_amounts(seg_exp - prev_exp, 8'd16, 8'd17);
  wire [15:0] v_re_4;
  wire [15:0] v_im_4;
  wire v_re_clip_4;
  wire v_im_clip_4;

  mgn_det_shift #(
      .IN_W (16),
      .OUT_W(16)
  ) u_prev_re (
      .clk         (clk),
      .value       (y_re_4),
      .left_amount (prev_amounts[15:8]),
      .right_amount(prev_amounts[7:0]),
      .out_unsigned(1'b0),
      .result      (v_re_4),
      .clipped     (v_re_clip_4)
  );

  mgn_det_shift #(
      .IN_W (16),
      .OUT_W(16)
  ) u_prev_im (
      .clk         (clk),
      .value       (y_im_4),
      .left_amount (prev_amounts[15:8]),
      .right_amount(prev_amounts[7:0]),
      .out_unsigned(1'b0),
      .result      (v_im_4),
      .clipped     (v_im_clip_4)
  );

  reg [31:0] v_new_p[5:WRITE_STAGE];
  reg [WRITE_STAGE:5] vclip_p;
  reg [WRITE_STAGE:5] zclip_p;
  reg [WRITE_STAGE:5] yclip_p;

  always @(posedge clk) begin
    v_new_p[5] <= {v_im_4, v_re_4};
    vclip_p[5] <= v_re_clip_4 || v_im_clip_4;
    zclip_p[5] <= zclip_4;
    yclip_p[5] <= yclip_4;
    for (stage = 6; stage <= WRITE_STAGE; stage = stage + 1) begin
      v_new_p[stage] <= v_new_p[stage-1];
      vclip_p[stage] <= vclip_p[stage-1];
      zclip_p[stage] <= zclip_p[stage-1];
      yclip_p[stage] <= yclip_p[stage-1];
    end
  end

  // R+4 to R+7: detector term, scaled to the reference exponent, and the new sum
  reg signed [9:0] term_shift;

  always @(*) begin
    case (cfg_mode)
      MODE_PCND: term_shift = seg_exp + seg_exp - ref_exp;
      MODE_PCDD: term_shift = seg_exp + prev_exp - ref_exp;
      default:   term_shift = seg_exp - ref_exp;
    endcase
  end

  wire [15:0] detector_amounts = shift_amounts(term_shift, 8'd32, 8'd35);
  wire [10:0] pass_7 = op_p[7][OP_PASS+:11];
  wire        write_zero_7 = is_pcdd && pass_7 == 11'd0;
  wire        write_first_7 = is_pcdd ? (pass_7 == 11'd1) : (pass_7 == 11'd0);
  wire [31:0] s_new_re_7;
  wire [31:0] s_new_im_7;
  wire        s_clip_7;

  mgn_det_term u_term (
      .clk         (clk),
      .cfg_mode    (cfg_mode),
      .in_re       (y_re_4),
      .in_im       (y_im_4),
      .prev_re     (dat_p[4][DAT_V+:16]),
      .prev_im     (dat_p[4][DAT_V+16+:16]),
      .left_amount (detector_amounts[15:8]),
      .right_amount(detector_amounts[7:0]),
      .sum_re      (dat_p[7][DAT_SRE+:32]),
      .sum_im      (dat_p[7][DAT_SIM+:32]),
      .sum_zero    (write_zero_7),
      .sum_first   (write_first_7),
      .new_re      (s_new_re_7),
      .new_im      (s_new_im_7),
      .new_clip    (s_clip_7)
  );

  reg [31:0] s_new_re_8;
  reg [31:0] s_new_im_8;
  reg        s_clip_8;

  always @(posedge clk) begin
    s_new_re_8 <= s_new_re_7;
    s_new_im_8 <= s_new_im_7;
    s_clip_8   <= s_clip_7;
  end

  // R+8: write data
  wire period_8 = op_p[8][OP_PERIOD];
  wire [31:0] s_re_8 = period_8 ? s_new_re_8 : dat_p[8][DAT_SRE+:32];
  wire [31:0] s_im_8 = period_8 ? s_new_im_8 : dat_p[8][DAT_SIM+:32];
  wire [31:0] v_8 = (period_8 && is_pcdd) ? v_new_p[8] : dat_p[8][DAT_V+:32];
  wire sat_8 = op_p[8][OP_UCLIP] || zclip_p[8] ||
      period_8 && (yclip_p[8] || s_clip_8 || is_pcdd && vclip_p[8]);

  reg [31:0] s_re_9;
  reg [31:0] s_im_9;
  reg [31:0] v_9;
  reg sat_9;

  always @(posedge clk) begin
    s_re_9 <= s_re_8;
    s_im_9 <= s_im_8;
    v_9    <= v_8;
    sat_9  <= sat_8;
  end

  // R read and R+9 write of every store
  always @(*) begin
    sum_en       = 1'b0;
    sum_we       = 1'b0;
    sum_addr     = word_r;
    sum_re_wdata = {dat_p[WRITE_STAGE][DAT_ZRE+:32], s_re_9};
    sum_im_wdata = {dat_p[WRITE_STAGE][DAT_ZIM+:32], s_im_9};
    prev_en      = 1'b0;
    prev_we      = 1'b0;
    prev_addr    = word_r;
    prev_wdata   = {dat_p[WRITE_STAGE][DAT_PREV_HI+:32], v_9};
    if (access_p[WRITE_STAGE]) begin
      sum_en    = 1'b1;
      sum_we    = 1'b1;
      sum_addr  = word_p[WRITE_STAGE];
      prev_en   = 1'b1;
      prev_we   = 1'b1;
      prev_addr = word_p[WRITE_STAGE];
    end else if (access_r) begin
      sum_en  = 1'b1;
      prev_en = 1'b1;
    end
  end

  // updated cells
  wire [OP_W-1:0] op_9 = op_p[WRITE_STAGE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      out_eof    <= 1'b0;
      out_last   <= 1'b0;
      out_period <= 1'b0;
      out_sat    <= 1'b0;
    end else begin
      out_valid <= access_p[WRITE_STAGE] && op_9[OP_PERIOD] && !flush;
      out_eof <= live_p[WRITE_STAGE] && op_9[OP_EOF] && !flush;
      out_last <= live_p[WRITE_STAGE] && op_9[OP_EOF] && op_9[OP_LAST] && !flush;
      out_period <= live_p[WRITE_STAGE] && op_9[OP_EOF] && op_9[OP_PERIOD] &&
          op_9[OP_LAST_ROW] && !flush;
      out_sat <= access_p[WRITE_STAGE] && sat_9 && !flush;
    end
  end

  always @(posedge clk) begin
    out_sum_re <= s_re_9;
    out_sum_im <= s_im_9;
    out_point  <= op_9[OP_POINT+:14];
    out_bin    <= op_9[OP_BIN+:7];
    out_plane  <= op_9[OP_PLANE+:7];
    out_pass   <= op_9[OP_PASS+:11];
    out_final  <= op_9[OP_FINAL];
  end

  wire unused_bits = ^{
    op_9[OP_EXP+:6],
    row_wrap_x1[8],
    grid_row_x2[19:14],
    word_pa[27:14],
    point_pa[21:14]
  };

endmodule
