// Excision ranges of a job. At job start the tone entries of the job's
// stream are latched, and one shared 16x16 multiplier works out, product by
// product, each tone's bin offset from the job carrier and the widening for
// the carrier rate and the sub-offsets. A forward-frame bin in_range an
// applied range is then written to the signal spectrum as zero.
module mgn_fft_excise (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          job_start,
    input  wire [1023:0] job_desc,
    input  wire [   7:0] icm_tone_valid,
    input  wire [ 255:0] icm_tone_freq,
    input  wire [  15:0] icm_exc_half,
    input  wire [  12:0] icm_exc_max,
    // bin test
    input  wire [  12:0] bin,
    output wire          bin_zero,
    // report words 24 to 27
    input  wire [   4:0] rpt_idx,
    output wire [  63:0] rpt_word
);

  `include "mgn_defs.vh"

  localparam integer TONES = MGN_TONES;
  localparam integer WIDE_W = 40;
  localparam integer PRODUCTS = 11;
  localparam integer OP_W = 4;

  localparam integer CTRL_BASE = 32 * MGN_DW_CTRL;
  localparam integer GRID_BASE = 32 * MGN_DW_GRID;
  localparam integer PASS_BASE = 32 * MGN_DW_PASS;
  localparam integer SPP_BASE = 32 * MGN_DW_SPP_LO;
  localparam integer FREQ_BASE = 32 * MGN_DW_CARR_FREQ;
  localparam integer RATE_BASE = 32 * MGN_DW_CARR_RATE;
  localparam integer SUB_BASE = 32 * MGN_DW_SUB_FREQ;

  // product list: four tone centres, rate widening in three steps, job
  // span in two, sub-offset widening in two
  localparam [OP_W-1:0] OP_RATE_A = 4'd4;
  localparam [OP_W-1:0] OP_RATE_B = 4'd5;
  localparam [OP_W-1:0] OP_SPAN_PASSES = 4'd6;
  localparam [OP_W-1:0] OP_SPAN_PLANES = 4'd7;
  localparam [OP_W-1:0] OP_RATE_W = 4'd8;
  localparam [OP_W-1:0] OP_SUB_STEP = 4'd9;

  // job fields and latched tones
  reg                 excise_q;
  reg     [      3:0] log2n_q;
  reg     [     31:0] period_q;
  reg     [     31:0] carrier_q;
  reg     [     31:0] rate_q;
  reg     [     31:0] sub_q;
  reg     [     15:0] passes_q;
  reg     [      4:0] folds_q;
  reg     [      6:0] planes_q;
  reg     [      7:0] hoff_q;
  reg     [      3:0] nsub_q;
  reg     [     15:0] half_q;
  reg     [     12:0] max_q;
  reg     [TONES-1:0] tone_valid_q;
  reg     [     31:0] tone_freq_q  [0:TONES-1];

  integer             tone;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excise_q     <= 1'b0;
      log2n_q      <= MGN_LOG2N_MIN[3:0];
      period_q     <= 32'd0;
      carrier_q    <= 32'd0;
      rate_q       <= 32'd0;
      sub_q        <= 32'd0;
      passes_q     <= 16'd0;
      folds_q      <= 5'd0;
      planes_q     <= 7'd0;
      hoff_q       <= 8'd0;
      nsub_q       <= 4'd0;
      half_q       <= 16'd0;
      max_q        <= 13'd0;
      tone_valid_q <= {TONES{1'b0}};
      for (tone = 0; tone < TONES; tone = tone + 1) tone_freq_q[tone] <= 32'd0;
    end else if (job_start) begin
      excise_q  <= job_desc[CTRL_BASE+MGN_CTRL_EXCISE];
      log2n_q   <= job_desc[CTRL_BASE+MGN_CTRL_LOG2N_LSB+:4];
      period_q  <= job_desc[SPP_BASE+16+:32];
      carrier_q <= job_desc[FREQ_BASE+:32];
      rate_q    <= job_desc[RATE_BASE+:32];
      sub_q     <= job_desc[SUB_BASE+:32];
      passes_q  <= job_desc[PASS_BASE+MGN_PASS_COUNT_LSB+:16];
      folds_q   <= job_desc[PASS_BASE+MGN_PASS_PREFILT_LSB+:5];
      planes_q  <= job_desc[GRID_BASE+MGN_GRID_PLANES_LSB+:7];
      hoff_q    <= job_desc[GRID_BASE+MGN_GRID_HOFF_LSB+:8];
      nsub_q    <= job_desc[GRID_BASE+MGN_GRID_NSUB_LSB+:4];
      half_q    <= icm_exc_half;
      max_q     <= icm_exc_max;
      if (job_desc[CTRL_BASE+MGN_CTRL_STREAM]) begin
        tone_valid_q <= icm_tone_valid[7:4];
        for (tone = 0; tone < TONES; tone = tone + 1)
        tone_freq_q[tone] <= icm_tone_freq[32*(tone+4)+:32];
      end else begin
        tone_valid_q <= icm_tone_valid[3:0];
        for (tone = 0; tone < TONES; tone = tone + 1)
        tone_freq_q[tone] <= icm_tone_freq[32*tone+:32];
      end
    end
  end

  // magnitudes and signs
  function [31:0] magnitude(input [31:0] value);
    begin
      magnitude = value[31] ? (~value + 1'b1) : value;
    end
  endfunction

  wire [31:0] offset[0:TONES-1];
  genvar index;
  generate
    for (index = 0; index < TONES; index = index + 1) begin : g_offset
      assign offset[index] = tone_freq_q[index] - carrier_q;
    end
  endgenerate

  // product sequencer, one 32x32 product every six cycles
  reg            run_q;
  reg [OP_W-1:0] op_q;
  reg [     2:0] part_q;
  reg [    63:0] product_acc;
  reg [    31:0] centre_q    [0:TONES-1];
  reg [    31:0] rate_a_q;
  reg [    31:0] rate_b_q;
  reg [    31:0] span_q;
  reg [    15:0] widen_w_q;
  reg [    31:0] sub_step_q;
  reg [    35:0] widen_u_q;
  reg            ready_q;
  reg [     1:0] finish_q;

  reg [    31:0] operand_a;
  reg [    31:0] operand_b;

  always @(*) begin
    operand_a = 32'd0;
    operand_b = period_q;
    case (op_q)
      4'd0, 4'd1, 4'd2, 4'd3: operand_a = magnitude(offset[op_q[1:0]]);
      OP_RATE_A: operand_a = magnitude(rate_q);
      OP_RATE_B: operand_a = rate_a_q;
      OP_SPAN_PASSES: begin
        operand_a = {16'd0, passes_q};
        operand_b = {27'd0, folds_q};
      end
      OP_SPAN_PLANES: begin
        operand_a = {25'd0, planes_q - 1'b1};
        operand_b = {24'd0, hoff_q};
      end
      OP_RATE_W: begin
        operand_a = rate_b_q;
        operand_b = span_q;
      end
      OP_SUB_STEP: operand_a = magnitude(sub_q);
      default: begin
        operand_a = sub_step_q;
        operand_b = {28'd0, nsub_q - 1'b1};
      end
    endcase
  end

  // partial product of the 16-bit halves, registered, then accumulated
  wire [15:0] half_a = part_q[1] ? operand_a[31:16] : operand_a[15:0];
  wire [15:0] half_b = part_q[0] ? operand_b[31:16] : operand_b[15:0];
  reg  [31:0] partial_q;
  reg  [ 1:0] partial_shift_q;
  reg         partial_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_q       <= 32'd0;
      partial_shift_q <= 2'd0;
      partial_valid_q <= 1'b0;
    end else begin
      partial_valid_q <= run_q && !part_q[2];
      partial_q       <= half_a * half_b;
      partial_shift_q <= {1'b0, part_q[1]} + {1'b0, part_q[0]};
    end
  end

  function [31:0] saturate32(input [63:0] value);
    begin
      saturate32 = (value[63:32] != 32'd0) ? 32'hFFFF_FFFF : value[31:0];
    end
  endfunction

  wire [63:0] partial_wide = {32'd0, partial_q} << (16 * partial_shift_q);
  wire [63:0] product = product_acc;
  wire        op_end = run_q && (part_q == 3'd5);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q       <= 1'b0;
      op_q        <= 4'd0;
      part_q      <= 3'd0;
      product_acc <= 64'd0;
      ready_q     <= 1'b0;
      finish_q    <= 2'd0;
      rate_a_q    <= 32'd0;
      rate_b_q    <= 32'd0;
      span_q      <= 32'd0;
      widen_w_q   <= 16'd0;
      sub_step_q  <= 32'd0;
      widen_u_q   <= 36'd0;
      for (tone = 0; tone < TONES; tone = tone + 1) centre_q[tone] <= 32'd0;
    end else if (job_start) begin
      run_q       <= 1'b1;
      op_q        <= 4'd0;
      part_q      <= 3'd0;
      product_acc <= 64'd0;
      ready_q     <= 1'b0;
      finish_q    <= 2'd0;
    end else if (run_q) begin
      part_q <= op_end ? 3'd0 : part_q + 1'b1;
      if (partial_valid_q) product_acc <= product_acc + partial_wide;
      if (op_end) begin
        product_acc <= 64'd0;
        op_q <= op_q + 1'b1;
        if (op_q == PRODUCTS[OP_W-1:0] - 1'b1) run_q <= 1'b0;
        case (op_q)
          4'd0, 4'd1, 4'd2, 4'd3: centre_q[op_q[1:0]] <= product[63:32];
          OP_RATE_A: rate_a_q <= saturate32({16'd0, product[63:16]});
          OP_RATE_B: rate_b_q <= saturate32({24'd0, product[63:24]});
          OP_SPAN_PASSES: span_q <= product[31:0];
          OP_SPAN_PLANES: span_q <= span_q + product[31:0];
          OP_RATE_W: widen_w_q <= (product[63:32] != 32'd0) ? 16'hFFFF : product[31:16];
          OP_SUB_STEP: sub_step_q <= product[63:32];
          default: widen_u_q <= product[35:0];
        endcase
      end
    end else if (!ready_q) begin
      finish_q <= finish_q + 1'b1;
      if (finish_q == 2'd2) ready_q <= 1'b1;
    end
  end

  // ranges in three registered steps once the products are done: edges,
  // then bins, then the width test
  reg signed  [WIDE_W-1:0] low_edge                                        [0:TONES-1];
  reg signed  [WIDE_W-1:0] high_edge                                       [0:TONES-1];
  reg signed  [WIDE_W-1:0] low_edge_q                                      [0:TONES-1];
  reg signed  [WIDE_W-1:0] high_edge_q                                     [0:TONES-1];
  reg signed  [WIDE_W-1:0] first_bin_q                                     [0:TONES-1];
  reg signed  [WIDE_W-1:0] last_bin_q                                      [0:TONES-1];
  reg signed  [WIDE_W-1:0] width                                           [0:TONES-1];
  reg signed  [WIDE_W-1:0] centre;
  wire signed [WIDE_W-1:0] half_wide = {{(WIDE_W - 16) {1'b0}}, half_q};
  wire signed [WIDE_W-1:0] rate_wide = {{(WIDE_W - 16) {1'b0}}, widen_w_q};
  wire signed [WIDE_W-1:0] sub_wide = {{(WIDE_W - 36) {1'b0}}, widen_u_q};
  wire                     rate_up = !rate_q[31] && (rate_q != 32'd0);
  wire                     rate_down = rate_q[31];
  wire                     sub_up = !sub_q[31] && (sub_q != 32'd0);
  wire                     sub_down = sub_q[31];
  wire                     finishing = !run_q && !ready_q;

  always @(*) begin
    for (tone = 0; tone < TONES; tone = tone + 1) begin
      centre = offset[tone][31] ? -$signed({8'd0, centre_q[tone]}) :
          $signed({8'd0, centre_q[tone]});
      low_edge[tone] = centre - half_wide - (rate_up ? rate_wide : {WIDE_W{1'b0}}) -
          (sub_up ? sub_wide : {WIDE_W{1'b0}});
      high_edge[tone] = centre + half_wide + (rate_down ? rate_wide : {WIDE_W{1'b0}}) +
          (sub_down ? sub_wide : {WIDE_W{1'b0}});
      width[tone] = last_bin_q[tone] - first_bin_q[tone] + 40'sd1;
    end
  end

  always @(posedge clk) begin
    for (tone = 0; tone < TONES; tone = tone + 1) begin
      if (finishing && finish_q == 2'd0) begin
        low_edge_q[tone]  <= low_edge[tone];
        high_edge_q[tone] <= high_edge[tone];
      end
      if (finishing && finish_q == 2'd1) begin
        first_bin_q[tone] <= (low_edge_q[tone] + 40'sd255) >>> 8;
        last_bin_q[tone]  <= high_edge_q[tone] >>> 8;
      end
    end
  end

  wire [12:0] point_mask = (13'd1 << log2n_q) - 1'b1;
  reg [TONES-1:0] applied_q;
  reg [12:0] first_q[0:TONES-1];
  reg [12:0] last_q[0:TONES-1];
  reg [12:0] count_q[0:TONES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_q <= {TONES{1'b0}};
      for (tone = 0; tone < TONES; tone = tone + 1) begin
        first_q[tone] <= 13'd0;
        last_q[tone]  <= 13'd0;
        count_q[tone] <= 13'd0;
      end
    end else if (job_start) begin
      applied_q <= {TONES{1'b0}};
    end else if (finishing && finish_q == 2'd2) begin
      for (tone = 0; tone < TONES; tone = tone + 1) begin
        applied_q[tone] <= excise_q && tone_valid_q[tone] && (width[tone] >= 40'sd1) &&
            (width[tone] <= $signed(
            {27'd0, max_q}
        ));
        first_q[tone] <= first_bin_q[tone][12:0] & point_mask;
        last_q[tone] <= last_bin_q[tone][12:0] & point_mask;
        count_q[tone] <= width[tone][12:0];
      end
    end
  end

  // bin test against every applied range
  reg [TONES-1:0] in_range;

  always @(*) begin
    for (tone = 0; tone < TONES; tone = tone + 1) begin
      in_range[tone] = applied_q[tone] && (((bin - first_q[tone]) & point_mask) < count_q[tone]);
    end
  end

  assign bin_zero = |in_range;

  // report words
  wire [1:0] rpt_tone = rpt_idx[1:0] - MGN_RPT_EXC_FIRST[1:0];
  wire rpt_here = (rpt_idx >= MGN_RPT_EXC_FIRST[4:0]) && (rpt_idx <= MGN_RPT_EXC_LAST[4:0]);
  wire [31:0] rpt_range = applied_q[rpt_tone] ?
      {1'b1, 2'd0, last_q[rpt_tone], 3'd0, first_q[rpt_tone]} : 32'd0;
  wire [31:0] rpt_freq = tone_valid_q[rpt_tone] ? tone_freq_q[rpt_tone] : 32'd0;

  assign rpt_word = (rpt_here && excise_q) ? {rpt_freq, rpt_range} : 64'd0;

endmodule
