// Peak search and decision. The final pass of every plane streams past on
// det_wb_*: we keep the eight strongest peaks and the noise sums n, S1 and
// S2. At job end the strongest peak's zone comes back from the grid and is
// taken out of the sums, the PSNR is formed with shift-add multipliers and a
// log2 table, and the report words are held for the controller.
module mgn_pk (
    input wire clk_core,
    input wire core_rst_n,

    // register bus
    input  wire        ctl_rb_req,
    input  wire        ctl_rb_write,
    input  wire [11:0] ctl_rb_addr,
    input  wire [31:0] ctl_rb_wdata,
    output reg         pk_rb_ack,
    output reg  [31:0] pk_rb_rdata,
    output reg         pk_rb_err,

    // job
    input  wire          ctl_job_start,
    input  wire [1023:0] ctl_job_desc,
    input  wire          ctl_job_abort,
    output wire          pk_idle,

    // grid
    input  wire        det_wb_valid,
    input  wire [31:0] det_wb_value,
    input  wire [12:0] det_wb_point,
    input  wire [ 6:0] det_wb_bin,
    input  wire [ 6:0] det_wb_plane,
    input  wire        det_wb_final,
    input  wire        det_wb_eof,
    input  wire        det_acc_done,
    input  wire [15:0] det_passes_done,
    input  wire        det_zone_valid,
    input  wire [31:0] det_zone_value,
    input  wire        det_done,
    input  wire [31:0] det_sat_count,
    input  wire [31:0] fft_sat_count,
    output reg         pk_zone_req,
    output reg         pk_zone_none,
    output reg  [ 6:0] pk_zone_plane,
    output reg  [ 6:0] pk_zone_bin,
    output reg  [12:0] pk_zone_point,

    // report
    output reg         pk_done,
    input  wire [ 4:0] ctl_rpt_idx,
    output reg  [63:0] pk_rpt_word,

    // peak list for confirmation candidates
    output wire [479:0] pk_peak_list
);

  `include "mgn_defs.vh"

  localparam integer PEAKS = 8;
  localparam integer ENTRY_W = 60;
  localparam integer GEOMETRY_CYCLES = 20;
  localparam integer SETTLE_CYCLES = 4;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_SETTLE = 3'd2;
  localparam [2:0] ST_WAIT_DONE = 3'd3;
  localparam [2:0] ST_MULTIPLY = 3'd4;
  localparam [2:0] ST_PSNR = 3'd5;
  localparam [2:0] ST_FINISH = 3'd6;
  localparam [2:0] ST_COMBINE = 3'd7;

  localparam [11:0] ADDR_STATUS = 12'h000;
  localparam [11:0] ADDR_PSNR = 12'h004;
  localparam [11:0] ADDR_PEAKS = 12'h008;
  localparam [11:0] ADDR_RPT_IDX = 12'h00C;
  localparam [11:0] ADDR_RPT_LO = 12'h010;
  localparam [11:0] ADDR_RPT_HI = 12'h014;

  wire clk = clk_core;
  wire rst_n = core_rst_n;

  // descriptor words
  wire [31:0] desc_ctrl = ctl_job_desc[32*MGN_DW_CTRL+:32];
  wire [31:0] desc_grid = ctl_job_desc[32*MGN_DW_GRID+:32];
  wire [31:0] desc_rot = ctl_job_desc[32*MGN_DW_ROT+:32];
  wire [31:0] desc_pass = ctl_job_desc[32*MGN_DW_PASS+:32];
  wire [31:0] desc_excl = ctl_job_desc[32*MGN_DW_EXCL+:32];
  wire [3:0] desc_log2n = desc_ctrl[MGN_CTRL_LOG2N_LSB+:4];
  wire [13:0] desc_points = 14'd1 << desc_log2n;
  wire [19:0] desc_code_points = {
    12'd0, desc_ctrl[MGN_CTRL_SEGMENTS_LSB+:MGN_SEG_W]
  } << (desc_log2n - 4'd1);

  // A segmented pass spans S segments of SPP samples each, any other pass P
  // code periods of SPP samples.
  wire [MGN_SEG_W-1:0] desc_block_units = desc_ctrl[MGN_CTRL_SEGMENT] ?
      desc_ctrl[MGN_CTRL_SEGMENTS_LSB+:MGN_SEG_W] : {3'd0, desc_pass[MGN_PASS_PREFILT_LSB+:5]};

  // job settings
  reg [12:0] cfg_point_mask;
  reg [3:0] cfg_nsub;
  reg [15:0] cfg_rot_first;
  reg [15:0] cfg_rot_step;
  reg [31:0] cfg_code_slip;
  reg [31:0] cfg_sub_slip;
  reg [31:0] cfg_carr_freq;
  reg [31:0] cfg_sub_freq;
  reg [31:0] cfg_rot_freq;
  reg [15:0] cfg_thresh;
  reg [12:0] cfg_excl_points;
  reg cfg_segment;
  reg [19:0] cfg_code_points;
  reg [7:0] cfg_excl_bins;
  reg [1:0] cfg_rate;
  reg [47:0] cfg_start_tick;
  reg [47:0] cfg_spp;
  reg [10:0] cfg_mid_pass;
  reg [MGN_SEG_W-1:0] cfg_block_units;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_point_mask  <= 13'd0;
      cfg_nsub        <= 4'd0;
      cfg_rot_first   <= 16'd0;
      cfg_rot_step    <= 16'd0;
      cfg_code_slip   <= 32'd0;
      cfg_sub_slip    <= 32'd0;
      cfg_carr_freq   <= 32'd0;
      cfg_sub_freq    <= 32'd0;
      cfg_rot_freq    <= 32'd0;
      cfg_thresh      <= 16'd0;
      cfg_excl_points <= 13'd0;
      cfg_segment     <= 1'b0;
      cfg_code_points <= 20'd0;
      cfg_excl_bins   <= 8'd0;
      cfg_rate        <= 2'd0;
      cfg_start_tick  <= 48'd0;
      cfg_spp         <= 48'd0;
      cfg_mid_pass    <= 11'd0;
      cfg_block_units <= {MGN_SEG_W{1'b0}};
    end else if (ctl_job_start) begin
      cfg_point_mask  <= desc_points[12:0] - 13'd1;
      cfg_nsub        <= desc_grid[MGN_GRID_NSUB_LSB+:4];
      cfg_rot_first   <= desc_rot[MGN_ROT_FIRST_LSB+:16];
      cfg_rot_step    <= desc_rot[MGN_ROT_STEP_LSB+:16];
      cfg_code_slip   <= ctl_job_desc[32*MGN_DW_CODE_SLIP+:32];
      cfg_sub_slip    <= ctl_job_desc[32*MGN_DW_SUB_SLIP+:32];
      cfg_carr_freq   <= ctl_job_desc[32*MGN_DW_CARR_FREQ+:32];
      cfg_sub_freq    <= ctl_job_desc[32*MGN_DW_SUB_FREQ+:32];
      cfg_rot_freq    <= ctl_job_desc[32*MGN_DW_ROT_FREQ+:32];
      cfg_thresh      <= ctl_job_desc[32*MGN_DW_THRESH+:16];
      cfg_excl_points <= desc_excl[MGN_EXCL_POINTS_LSB+:13];
      cfg_segment     <= desc_ctrl[MGN_CTRL_SEGMENT];
      cfg_code_points <= desc_code_points;
      cfg_excl_bins   <= desc_excl[MGN_EXCL_BINS_LSB+:8];
      cfg_rate        <= desc_ctrl[MGN_CTRL_RATE_LSB+:2];
      cfg_start_tick  <= {ctl_job_desc[32*MGN_DW_TICK_HI+:16], ctl_job_desc[32*MGN_DW_TICK_LO+:32]};
      cfg_spp         <= {ctl_job_desc[32*MGN_DW_SPP_HI+:16], ctl_job_desc[32*MGN_DW_SPP_LO+:32]};
      cfg_mid_pass    <= desc_pass[MGN_PASS_COUNT_LSB+1+:11];
      cfg_block_units <= desc_block_units;
    end
  end

  // state
  reg  [              2:0] state;
  reg  [              2:0] settle_count;
  reg  [              4:0] geometry_count;
  reg                      det_done_seen;
  reg                      result_valid;
  wire                     running = state == ST_RUN;

  // peak list over the final passes
  wire [              3:0] peak_count;
  wire [PEAKS*ENTRY_W-1:0] peak_entries;

  assign pk_peak_list = peak_entries;

  mgn_pk_list u_list (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (ctl_job_start),
      .in_valid       (running && det_wb_valid && det_wb_final),
      .in_value       (det_wb_value),
      .in_point       (det_wb_point),
      .in_bin         (det_wb_bin),
      .in_plane       (det_wb_plane),
      .cfg_point_mask (cfg_point_mask),
      .cfg_segment    (cfg_segment),
      .cfg_code_points(cfg_code_points),
      .cfg_excl_points(cfg_excl_points),
      .cfg_excl_bins  (cfg_excl_bins),
      .count          (peak_count),
      .entries        (peak_entries)
  );

  // noise sums: final-pass cells add, zone cells subtract
  wire noise_in = (running && det_wb_valid && det_wb_final) || (state != ST_IDLE && det_zone_valid);
  wire [31:0] noise_value = det_zone_valid ? det_zone_value : det_wb_value;

  reg noise_valid_1;
  reg noise_sub_1;
  reg [31:0] noise_value_1;
  reg [31:0] square_hh_1;
  reg [31:0] square_hl_1;
  reg [31:0] square_ll_1;
  reg noise_valid_2;
  reg noise_sub_2;
  reg [31:0] noise_value_2;
  reg [63:0] square_2;
  reg [15:0] noise_cells;
  reg [47:0] noise_sum;
  reg [79:0] noise_sumsq;
  reg sumsq_high_valid;
  reg sumsq_carry;
  reg [39:0] sumsq_high_addend;
  reg sum_carry;
  reg [23:0] sum_high_addend;
  wire [47:0] sum_addend = noise_sub_2 ? ~{16'd0, noise_value_2} : {16'd0, noise_value_2};
  wire [24:0] sum_low = {1'b0, noise_sum[23:0]} + {1'b0, sum_addend[23:0]} + {24'd0, noise_sub_2};
  wire [79:0] sumsq_addend = noise_sub_2 ? ~{16'd0, square_2} : {16'd0, square_2};
  wire [40:0] sumsq_low = {1'b0, noise_sumsq[39:0]} + {1'b0, sumsq_addend[39:0]} +
      {40'd0, noise_sub_2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_valid_1 <= 1'b0;
      noise_valid_2 <= 1'b0;
    end else begin
      noise_valid_1 <= noise_in && !ctl_job_abort;
      noise_valid_2 <= noise_valid_1 && !ctl_job_abort;
    end
  end

  always @(posedge clk) begin
    noise_sub_1   <= det_zone_valid;
    noise_value_1 <= noise_value;
    square_hh_1   <= noise_value[31:16] * noise_value[31:16];
    square_hl_1   <= noise_value[31:16] * noise_value[15:0];
    square_ll_1   <= noise_value[15:0] * noise_value[15:0];
    noise_sub_2   <= noise_sub_1;
    noise_value_2 <= noise_value_1;
    square_2      <= {square_hh_1, 32'd0} + {15'd0, square_hl_1, 17'd0} + {32'd0, square_ll_1};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_cells <= 16'd0;
      noise_sum   <= 48'd0;
      noise_sumsq <= 80'd0;
    end else if (ctl_job_start) begin
      noise_cells <= 16'd0;
      noise_sum   <= 48'd0;
      noise_sumsq <= 80'd0;
    end else begin
      // S2 adds its low half with the cell and its high half a cycle later
      if (noise_valid_2) begin
        noise_sumsq[39:0] <= sumsq_low[39:0];
        noise_sum[23:0]   <= sum_low[23:0];
        if (noise_sub_2) begin
          noise_cells <= noise_cells - 16'd1;
        end else begin
          noise_cells <= noise_cells + 16'd1;
        end
      end
      if (sumsq_high_valid) begin
        noise_sumsq[79:40] <= noise_sumsq[79:40] + sumsq_high_addend + {39'd0, sumsq_carry};
        noise_sum[47:24]   <= noise_sum[47:24] + sum_high_addend + {23'd0, sum_carry};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sumsq_high_valid  <= 1'b0;
      sumsq_carry       <= 1'b0;
      sumsq_high_addend <= 40'd0;
      sum_carry         <= 1'b0;
      sum_high_addend   <= 24'd0;
    end else begin
      sumsq_high_valid  <= noise_valid_2 && !ctl_job_start;
      sumsq_carry       <= sumsq_low[40];
      sumsq_high_addend <= sumsq_addend[79:40];
      sum_carry         <= sum_low[24];
      sum_high_addend   <= sum_addend[47:24];
    end
  end

  // reference tick: T0 + R * ceil(p_mid * P * SPP), started with the job
  reg  [ 3:0] tick_rate;
  reg  [ 5:0] tick_step;
  reg  [ 3:0] tick_rem;
  reg  [47:0] tick_bits;
  reg         tick_rem_busy;
  reg         tick_mul_start;
  reg  [47:0] ref_tick;
  reg         tick_pending;
  wire        tick_mul_busy;
  wire [66:0] tick_product;
  wire [ 4:0] tick_rem_next = {tick_rem, tick_bits[47]};
  wire [ 4:0] tick_rem_less = tick_rem_next - {1'b0, tick_rate};

  always @(*) begin
    case (cfg_rate)
      MGN_RATE_2M: tick_rate = 4'd10;
      MGN_RATE_4M: tick_rate = 4'd5;
      default:     tick_rate = 4'd1;
    endcase
  end

  mgn_pk_mul #(
      .A_W(19),
      .B_W(48)
  ) u_tick_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (tick_mul_start),
      .a      (cfg_mid_pass * cfg_block_units),
      .b      (cfg_spp),
      .busy   (tick_mul_busy),
      .product(tick_product)
  );

  // The closing additions run in 24-bit slices over five cycles, once per
  // job, to keep every carry chain short.
  reg [2:0] tick_finish;
  reg [39:0] tick_periods;
  reg [43:0] tick_span;
  reg [47:0] tick_first;
  reg tick_carry;
  wire [43:0] span_one = (cfg_rate == MGN_RATE_2M) ? {1'b0, tick_periods, 3'd0} :
      (cfg_rate == MGN_RATE_4M) ? {2'd0, tick_periods, 2'd0} : {4'd0, tick_periods};
  wire [43:0] span_two = (cfg_rate == MGN_RATE_2M) ? {3'd0, tick_periods, 1'b0} :
      (cfg_rate == MGN_RATE_4M) ? {4'd0, tick_periods} : 44'd0;
  wire [24:0] first_low = {1'b0, cfg_start_tick[23:0]} + {21'd0, tick_rate - 4'd1 - tick_rem};
  wire [24:0] span_low = {1'b0, span_one[23:0]} + {1'b0, span_two[23:0]};
  wire [24:0] ref_low = {1'b0, tick_first[23:0]} + {1'b0, tick_span[23:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_step      <= 6'd0;
      tick_rem       <= 4'd0;
      tick_bits      <= 48'd0;
      tick_rem_busy  <= 1'b0;
      tick_mul_start <= 1'b0;
      tick_pending   <= 1'b0;
      ref_tick       <= 48'd0;
      tick_finish    <= 3'd0;
      tick_carry     <= 1'b0;
      tick_periods   <= 40'd0;
      tick_span      <= 44'd0;
      tick_first     <= 48'd0;
    end else begin
      tick_mul_start <= 1'b0;
      if (ctl_job_start) begin
        tick_pending  <= 1'b1;
        tick_rem_busy <= 1'b0;
        tick_finish   <= 3'd0;
      end else if (tick_pending) begin
        tick_pending   <= 1'b0;
        tick_rem_busy  <= 1'b1;
        tick_mul_start <= 1'b1;
        tick_step      <= 6'd48;
        tick_rem       <= 4'd0;
        tick_bits      <= cfg_start_tick;
      end else if (tick_rem_busy) begin
        // START_TICK mod R, one bit per clock
        if (tick_step != 6'd0) begin
          tick_rem  <= (tick_rem_next >= {1'b0, tick_rate}) ? tick_rem_less[3:0] :
              tick_rem_next[3:0];
          tick_bits <= tick_bits << 1;
          tick_step <= tick_step - 6'd1;
        end else if (!tick_mul_busy) begin
          tick_finish <= tick_finish + 3'd1;
          case (tick_finish)
            3'd0: begin
              tick_periods     <= tick_product[63:24] + {39'd0, tick_product[23:0] != 24'd0};
              tick_first[23:0] <= first_low[23:0];
              tick_carry       <= first_low[24];
            end
            3'd1: begin
              tick_first[47:24] <= cfg_start_tick[47:24] + {23'd0, tick_carry};
              tick_span[23:0]   <= span_low[23:0];
              tick_carry        <= span_low[24];
            end
            3'd2: begin
              tick_span[43:24] <= span_one[43:24] + span_two[43:24] + {19'd0, tick_carry};
            end
            3'd3: begin
              ref_tick[23:0] <= ref_low[23:0];
              tick_carry     <= ref_low[24];
            end
            default: begin
              ref_tick[47:24] <= tick_first[47:24] + {4'd0, tick_span[43:24]} + {23'd0, tick_carry};
              tick_rem_busy <= 1'b0;
              tick_finish <= 3'd0;
            end
          endcase
        end
      end
    end
  end

  // peak geometry at the middle pass
  reg  [        2:0] feed_index;
  reg                feeding;
  wire               geometry_valid;
  wire [        2:0] geometry_tag;
  wire [       12:0] geometry_offset;
  wire [        2:0] geometry_sub;
  wire [       23:0] geometry_rot;
  wire [        6:0] geometry_row;
  wire [       14:0] geometry_base;
  wire [ENTRY_W-1:0] feed_entry = peak_entries[ENTRY_W*feed_index+:ENTRY_W];

  mgn_det_offset #(
      .TAG_W(3)
  ) u_offset (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (feeding),
      .in_bin        (feed_entry[45+:7]),
      .in_pass       (cfg_mid_pass),
      .in_plane      (7'd0),
      .in_tag        (feed_index),
      .cfg_nsub      (cfg_nsub),
      .cfg_bins      (8'd0),
      .cfg_win_len   (14'd0),
      .cfg_rot_first (cfg_rot_first),
      .cfg_rot_step  (cfg_rot_step),
      .cfg_code_slip (cfg_code_slip),
      .cfg_sub_slip  (cfg_sub_slip),
      .cfg_point_mask(cfg_point_mask),
      .out_valid     (geometry_valid),
      .out_tag       (geometry_tag),
      .out_offset    (geometry_offset),
      .out_row       (geometry_row),
      .out_sub       (geometry_sub),
      .out_rot       (geometry_rot),
      .out_base      (geometry_base)
  );

  // carrier partial products, then the sum
  reg                carrier_valid_1;
  reg         [ 2:0] carrier_tag_1;
  reg         [12:0] carrier_offset_1;
  reg         [31:0] carrier_lo_1;
  reg         [15:0] carrier_hi_1;
  reg         [31:0] carrier_sub_1;
  wire signed [40:0] rot_lo_product = $signed(geometry_rot) * $signed({1'b0, cfg_rot_freq[15:0]});
  wire signed [39:0] rot_hi_product = $signed(geometry_rot) * $signed(cfg_rot_freq[31:16]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_valid_1 <= 1'b0;
    end else begin
      carrier_valid_1 <= geometry_valid;
    end
  end

  always @(posedge clk) begin
    carrier_tag_1    <= geometry_tag;
    carrier_offset_1 <= geometry_offset;
    carrier_lo_1     <= rot_lo_product[31:0];
    carrier_hi_1     <= rot_hi_product[15:0];
    carrier_sub_1    <= geometry_sub * cfg_sub_freq;
  end

  reg [12:0] peak_ref_point[0:PEAKS-1];
  reg [31:0] peak_carrier  [0:PEAKS-1];

  always @(posedge clk) begin
    if (carrier_valid_1) begin
      // a segmented peak reports its window index, with no code-phase offset
      if (cfg_segment) begin
        peak_ref_point[carrier_tag_1] <= peak_entries[ENTRY_W*carrier_tag_1+32+:13];
      end else begin
        peak_ref_point[carrier_tag_1] <= (peak_entries[ENTRY_W*carrier_tag_1+32+:13] +
                                          carrier_offset_1) & cfg_point_mask;
      end
      peak_carrier[carrier_tag_1] <= cfg_carr_freq + carrier_sub_1 + carrier_lo_1 +
          {carrier_hi_1, 16'd0};
    end
  end

  // PSNR multipliers
  reg         mul_start;
  wire        nv_busy;
  wire        ns2_busy;
  wire        s1_high_busy;
  wire        s1_low_busy;
  wire [47:0] nv_product;
  wire [95:0] ns2_product;
  wire [71:0] s1_high_product;
  wire [71:0] s1_low_product;
  wire [31:0] peak_value = peak_entries[0+:32];

  mgn_pk_mul #(
      .A_W(16),
      .B_W(32)
  ) u_nv_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a      (noise_cells),
      .b      (peak_value),
      .busy   (nv_busy),
      .product(nv_product)
  );

  mgn_pk_mul #(
      .A_W(16),
      .B_W(80)
  ) u_ns2_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a      (noise_cells),
      .b      (noise_sumsq),
      .busy   (ns2_busy),
      .product(ns2_product)
  );

  // S1^2 as two 24-bit halves of S1 times S1, so each adder stays short
  mgn_pk_mul #(
      .A_W(24),
      .B_W(48)
  ) u_s1_high_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a      (noise_sum[47:24]),
      .b      (noise_sum),
      .busy   (s1_high_busy),
      .product(s1_high_product)
  );

  mgn_pk_mul #(
      .A_W(24),
      .B_W(48)
  ) u_s1_low_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a      (noise_sum[23:0]),
      .b      (noise_sum),
      .busy   (s1_low_busy),
      .product(s1_low_product)
  );

  // num and den in 24-bit slices over four cycles, carries kept in between
  reg [1:0] slice;
  reg square_carry;
  reg den_borrow;
  reg num_borrow;
  reg [48:0] psnr_num;
  reg [95:0] psnr_den;
  wire [95:0] square_low = {24'd0, s1_low_product};
  wire [95:0] square_high = {s1_high_product, 24'd0};
  wire [47:0] num_minuend = nv_product;
  wire [24:0] square_slice = {1'b0, square_low[24*slice+:24]} +
      {1'b0, square_high[24*slice+:24]} + {24'd0, square_carry};
  wire [24:0] den_slice = {1'b0, ns2_product[24*slice+:24]} - {1'b0, square_slice[23:0]} -
      {24'd0, den_borrow};
  wire [24:0] num_slice = {1'b0, num_minuend[24*slice[0]+:24]} -
      {1'b0, noise_sum[24*slice[0]+:24]} - {24'd0, num_borrow};

  reg psnr_start;
  wire psnr_done;
  wire [15:0] psnr_value;

  mgn_pk_psnr u_psnr (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (psnr_start),
      .peak_present(peak_count != 4'd0),
      .num         (psnr_num),
      .den         (psnr_den),
      .done        (psnr_done),
      .psnr        (psnr_value)
  );

  // job sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= ST_IDLE;
      settle_count   <= 3'd0;
      geometry_count <= 5'd0;
      det_done_seen  <= 1'b0;
      feeding        <= 1'b0;
      feed_index     <= 3'd0;
      mul_start      <= 1'b0;
      psnr_start     <= 1'b0;
      pk_zone_req    <= 1'b0;
      pk_zone_none   <= 1'b0;
      pk_zone_plane  <= 7'd0;
      pk_zone_bin    <= 7'd0;
      pk_zone_point  <= 13'd0;
      slice          <= 2'd0;
      square_carry   <= 1'b0;
      den_borrow     <= 1'b0;
      num_borrow     <= 1'b0;
      psnr_num       <= 49'd0;
      psnr_den       <= 96'd0;
    end else begin
      mul_start   <= 1'b0;
      psnr_start  <= 1'b0;
      pk_zone_req <= 1'b0;
      if (det_done) begin
        det_done_seen <= 1'b1;
      end
      if (feeding) begin
        feed_index <= feed_index + 3'd1;
        if (feed_index == 3'd7) begin
          feeding <= 1'b0;
        end
      end
      if (geometry_count != 5'd0) begin
        geometry_count <= geometry_count - 5'd1;
      end
      if (ctl_job_abort) begin
        state   <= ST_IDLE;
        feeding <= 1'b0;
      end else begin
        case (state)
          ST_IDLE: begin
            if (ctl_job_start) begin
              state         <= ST_RUN;
              det_done_seen <= 1'b0;
            end
          end
          ST_RUN: begin
            if (det_acc_done) begin
              settle_count <= SETTLE_CYCLES[2:0];
              state        <= ST_SETTLE;
            end
          end
          ST_SETTLE: begin
            settle_count <= settle_count - 3'd1;
            if (settle_count == 3'd0) begin
              pk_zone_req    <= 1'b1;
              pk_zone_none   <= peak_count == 4'd0;
              pk_zone_plane  <= peak_entries[52+:7];
              pk_zone_bin    <= peak_entries[45+:7];
              pk_zone_point  <= peak_entries[32+:13];
              feeding        <= 1'b1;
              feed_index     <= 3'd0;
              geometry_count <= GEOMETRY_CYCLES[4:0];
              state          <= ST_WAIT_DONE;
            end
          end
          ST_WAIT_DONE: begin
            if ((det_done || det_done_seen) && geometry_count == 5'd0 && !tick_rem_busy &&
                !tick_pending) begin
              settle_count <= SETTLE_CYCLES[2:0];
              state        <= ST_MULTIPLY;
            end
          end
          ST_MULTIPLY: begin
            if (settle_count != 3'd0) begin
              settle_count <= settle_count - 3'd1;
              if (settle_count == 3'd1) begin
                mul_start <= 1'b1;
              end
            end else if (!mul_start && !nv_busy && !ns2_busy && !s1_high_busy && !s1_low_busy) begin
              slice        <= 2'd0;
              square_carry <= 1'b0;
              den_borrow   <= 1'b0;
              num_borrow   <= 1'b0;
              state        <= ST_COMBINE;
            end
          end
          ST_COMBINE: begin
            slice                  <= slice + 2'd1;
            square_carry           <= square_slice[24];
            den_borrow             <= den_slice[24];
            psnr_den[24*slice+:24] <= den_slice[23:0];
            if (!slice[1]) begin
              num_borrow                <= num_slice[24];
              psnr_num[24*slice[0]+:24] <= num_slice[23:0];
              psnr_num[48]              <= num_slice[24];
            end
            if (slice == 2'd3) begin
              psnr_start <= 1'b1;
              state      <= ST_PSNR;
            end
          end
          ST_PSNR: begin
            if (psnr_done) begin
              state <= ST_FINISH;
            end
          end
          ST_FINISH: begin
            state <= ST_IDLE;
          end
          default: state <= ST_IDLE;
        endcase
      end
    end
  end

  assign pk_idle = state == ST_IDLE;

  // report words
  reg rpt_decision;
  reg rpt_fft_sat;
  reg rpt_grid_sat;
  reg [47:0] rpt_ref_tick;
  reg [15:0] rpt_passes_done;
  reg [15:0] rpt_psnr;
  reg [3:0] rpt_peaks;
  reg [15:0] rpt_noise_cells;
  reg [47:0] rpt_noise_sum;
  reg [79:0] rpt_noise_sumsq;
  reg [31:0] rpt_fft_sat_count;
  reg [31:0] rpt_grid_sat_count;
  reg [ENTRY_W-1:0] rpt_entry[0:PEAKS-1];
  reg [31:0] rpt_carrier[0:PEAKS-1];

  wire decision = peak_count != 4'd0 && $signed(
      {psnr_value[15], psnr_value}
  ) >= $signed(
      {1'b0, cfg_thresh}
  );

  integer index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_done            <= 1'b0;
      result_valid       <= 1'b0;
      rpt_decision       <= 1'b0;
      rpt_fft_sat        <= 1'b0;
      rpt_grid_sat       <= 1'b0;
      rpt_ref_tick       <= 48'd0;
      rpt_passes_done    <= 16'd0;
      rpt_psnr           <= 16'd0;
      rpt_peaks          <= 4'd0;
      rpt_noise_cells    <= 16'd0;
      rpt_noise_sum      <= 48'd0;
      rpt_noise_sumsq    <= 80'd0;
      rpt_fft_sat_count  <= 32'd0;
      rpt_grid_sat_count <= 32'd0;
      for (index = 0; index < PEAKS; index = index + 1) begin
        rpt_entry[index]   <= {ENTRY_W{1'b0}};
        rpt_carrier[index] <= 32'd0;
      end
    end else begin
      pk_done <= 1'b0;
      if (ctl_job_start) begin
        result_valid       <= 1'b0;
        rpt_decision       <= 1'b0;
        rpt_fft_sat        <= 1'b0;
        rpt_grid_sat       <= 1'b0;
        rpt_ref_tick       <= 48'd0;
        rpt_passes_done    <= 16'd0;
        rpt_psnr           <= 16'd0;
        rpt_peaks          <= 4'd0;
        rpt_noise_cells    <= 16'd0;
        rpt_noise_sum      <= 48'd0;
        rpt_noise_sumsq    <= 80'd0;
        rpt_fft_sat_count  <= 32'd0;
        rpt_grid_sat_count <= 32'd0;
        for (index = 0; index < PEAKS; index = index + 1) begin
          rpt_entry[index]   <= {ENTRY_W{1'b0}};
          rpt_carrier[index] <= 32'd0;
        end
      end else if (state == ST_PSNR && psnr_done && !ctl_job_abort) begin
        pk_done            <= 1'b1;
        result_valid       <= 1'b1;
        rpt_decision       <= decision;
        rpt_fft_sat        <= fft_sat_count != 32'd0;
        rpt_grid_sat       <= det_sat_count != 32'd0;
        rpt_ref_tick       <= ref_tick;
        rpt_passes_done    <= det_passes_done;
        rpt_psnr           <= psnr_value;
        rpt_peaks          <= peak_count;
        rpt_noise_cells    <= noise_cells;
        rpt_noise_sum      <= noise_sum;
        rpt_noise_sumsq    <= noise_sumsq;
        rpt_fft_sat_count  <= fft_sat_count;
        rpt_grid_sat_count <= det_sat_count;
        for (index = 0; index < PEAKS; index = index + 1) begin
          if (peak_entries[ENTRY_W*index+59]) begin
            rpt_entry[index] <= {
              peak_entries[ENTRY_W*index+45+:15],
              peak_ref_point[index],
              peak_entries[ENTRY_W*index+:32]
            };
            rpt_carrier[index] <= peak_carrier[index];
          end else begin
            rpt_entry[index]   <= {ENTRY_W{1'b0}};
            rpt_carrier[index] <= 32'd0;
          end
        end
      end
    end
  end

  function [63:0] entry_word(input [ENTRY_W-1:0] entry);
    begin
      entry_word = {entry[59], entry[52+:7], 1'b0, entry[45+:7], 3'd0, entry[32+:13], entry[0+:32]};
    end
  endfunction

  always @(*) begin
    pk_rpt_word = 64'd0;
    case (ctl_rpt_idx)
      5'd0: pk_rpt_word = {13'd0, rpt_grid_sat, rpt_fft_sat, rpt_decision, 48'd0};
      5'd1: pk_rpt_word = {rpt_passes_done, rpt_ref_tick};
      5'd2: pk_rpt_word = {16'd0, rpt_noise_cells, 12'd0, rpt_peaks, rpt_psnr};
      5'd3: pk_rpt_word = {16'd0, rpt_noise_sum};
      5'd4: pk_rpt_word = rpt_noise_sumsq[63:0];
      5'd5: pk_rpt_word = {48'd0, rpt_noise_sumsq[79:64]};
      5'd6: pk_rpt_word = {rpt_grid_sat_count, rpt_fft_sat_count};
      5'd8, 5'd9, 5'd10, 5'd11, 5'd12, 5'd13, 5'd14, 5'd15:
      pk_rpt_word = entry_word(rpt_entry[ctl_rpt_idx[2:0]]);
      5'd16, 5'd17, 5'd18, 5'd19, 5'd20, 5'd21, 5'd22, 5'd23:
      pk_rpt_word = {32'd0, rpt_carrier[ctl_rpt_idx[2:0]]};
      default: pk_rpt_word = 64'd0;
    endcase
  end

  // register window
  reg [ 4:0] rpt_idx_q;
  reg [63:0] rb_word;

  always @(*) begin
    rb_word = 64'd0;
    case (rpt_idx_q)
      5'd0: rb_word = {13'd0, rpt_grid_sat, rpt_fft_sat, rpt_decision, 48'd0};
      5'd1: rb_word = {rpt_passes_done, rpt_ref_tick};
      5'd2: rb_word = {16'd0, rpt_noise_cells, 12'd0, rpt_peaks, rpt_psnr};
      5'd3: rb_word = {16'd0, rpt_noise_sum};
      5'd4: rb_word = rpt_noise_sumsq[63:0];
      5'd5: rb_word = {48'd0, rpt_noise_sumsq[79:64]};
      5'd6: rb_word = {rpt_grid_sat_count, rpt_fft_sat_count};
      5'd8, 5'd9, 5'd10, 5'd11, 5'd12, 5'd13, 5'd14, 5'd15:
      rb_word = entry_word(rpt_entry[rpt_idx_q[2:0]]);
      5'd16, 5'd17, 5'd18, 5'd19, 5'd20, 5'd21, 5'd22, 5'd23:
      rb_word = {32'd0, rpt_carrier[rpt_idx_q[2:0]]};
      default: rb_word = 64'd0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_rb_ack   <= 1'b0;
      pk_rb_rdata <= 32'd0;
      pk_rb_err   <= 1'b0;
      rpt_idx_q   <= 5'd0;
    end else begin
      pk_rb_ack   <= ctl_rb_req;
      pk_rb_rdata <= 32'd0;
      pk_rb_err   <= 1'b0;
      if (ctl_rb_req) begin
        if (ctl_rb_write) begin
          if (ctl_rb_addr == ADDR_RPT_IDX) begin
            rpt_idx_q <= ctl_rb_wdata[4:0];
          end else begin
            pk_rb_err <= 1'b1;
          end
        end else begin
          case (ctl_rb_addr)
            ADDR_STATUS:  pk_rb_rdata <= {29'd0, rpt_decision, result_valid, pk_idle};
            ADDR_PSNR:    pk_rb_rdata <= {16'd0, rpt_psnr};
            ADDR_PEAKS:   pk_rb_rdata <= {28'd0, result_valid ? rpt_peaks : peak_count};
            ADDR_RPT_IDX: pk_rb_rdata <= {27'd0, rpt_idx_q};
            ADDR_RPT_LO:  pk_rb_rdata <= rb_word[31:0];
            ADDR_RPT_HI:  pk_rb_rdata <= rb_word[63:32];
            default:      pk_rb_err <= 1'b1;
          endcase
        end
      end
    end
  end

  wire unused_inputs = ^{det_wb_eof, ctl_rb_wdata[31:5], geometry_row, geometry_base, tick_product[66:64]};
  wire unused_fields = ^{
    ctl_job_desc[959:912],
    ctl_job_desc[895:512],
    ctl_job_desc[415:352],
    ctl_job_desc[319:272],
    ctl_job_desc[223:208],
    ctl_job_desc[159:128],
    desc_ctrl[31:16],
    desc_ctrl[11:5],
    desc_ctrl[2:0],
    desc_grid[31:12],
    desc_grid[7:0],
    desc_pass[31:21],
    desc_pass[15:12],
    desc_pass[0],
    desc_excl[31:24],
    desc_excl[15:13],
    desc_points[13],
    tick_rem_less[4],
    feed_entry[59:52],
    feed_entry[44:0],
    rot_lo_product[40:32],
    rot_hi_product[39:16]
  };

endmodule
