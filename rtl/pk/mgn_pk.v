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
    output wire        pk_rb_ack,
    output wire [31:0] pk_rb_rdata,
    output wire        pk_rb_err,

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
    output wire        pk_done,
    input  wire [ 4:0] ctl_rpt_idx,
    output wire [63:0] pk_rpt_word,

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

  wire noise_in = (running && det_wb_valid && det_wb_final) || (state != ST_IDLE && det_zone_valid);
  wire [31:0] noise_value = det_zone_valid ? det_zone_value : det_wb_value;
  wire [15:0] noise_cells;
  wire [47:0] noise_sum;
  wire [79:0] noise_sumsq;

  mgn_pk_noise u_noise (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_job_start(ctl_job_start),
      .ctl_job_abort(ctl_job_abort),
      .in_valid     (noise_in),
      .in_sub       (det_zone_valid),
      .in_value     (noise_value),
      .noise_cells  (noise_cells),
      .noise_sum    (noise_sum),
      .noise_sumsq  (noise_sumsq)
  );

  // reference tick: T0 + R * ceil(p_mid * P * SPP), started with the job
  wire [47:0] ref_tick;
  wire        tick_busy;

  mgn_pk_tick u_tick (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_job_start  (ctl_job_start),
      .cfg_rate       (cfg_rate),
      .cfg_mid_pass   (cfg_mid_pass),
      .cfg_block_units(cfg_block_units),
      .cfg_spp        (cfg_spp),
      .cfg_start_tick (cfg_start_tick),
      .ref_tick       (ref_tick),
      .tick_busy      (tick_busy)
  );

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
            if ((det_done || det_done_seen) && geometry_count == 5'd0 && !tick_busy) begin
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

  // decision
  wire decision = peak_count != 4'd0 && $signed(
      {psnr_value[15], psnr_value}
  ) >= $signed(
      {1'b0, cfg_thresh}
  );

  wire [PEAKS*13-1:0] peak_ref_points;
  wire [PEAKS*32-1:0] peak_carriers;

  genvar peak;
  generate
    for (peak = 0; peak < PEAKS; peak = peak + 1) begin : g_peaks
      assign peak_ref_points[13*peak+:13] = peak_ref_point[peak];
      assign peak_carriers[32*peak+:32]   = peak_carrier[peak];
    end
  endgenerate

  // report words and register window
  mgn_pk_report u_report (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_rb_req     (ctl_rb_req),
      .ctl_rb_write   (ctl_rb_write),
      .ctl_rb_addr    (ctl_rb_addr),
      .ctl_rb_wdata   (ctl_rb_wdata),
      .pk_rb_ack      (pk_rb_ack),
      .pk_rb_rdata    (pk_rb_rdata),
      .pk_rb_err      (pk_rb_err),
      .ctl_job_start  (ctl_job_start),
      .ctl_job_abort  (ctl_job_abort),
      .pk_idle        (pk_idle),
      .capture        (state == ST_PSNR && psnr_done),
      .decision       (decision),
      .fft_sat_count  (fft_sat_count),
      .det_sat_count  (det_sat_count),
      .ref_tick       (ref_tick),
      .det_passes_done(det_passes_done),
      .psnr_value     (psnr_value),
      .peak_count     (peak_count),
      .noise_cells    (noise_cells),
      .noise_sum      (noise_sum),
      .noise_sumsq    (noise_sumsq),
      .peak_entries   (peak_entries),
      .peak_ref_points(peak_ref_points),
      .peak_carriers  (peak_carriers),
      .pk_done        (pk_done),
      .ctl_rpt_idx    (ctl_rpt_idx),
      .pk_rpt_word    (pk_rpt_word)
  );

  wire unused_inputs = ^{det_wb_eof, geometry_row, geometry_base};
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
    feed_entry[59:52],
    feed_entry[44:0],
    rot_lo_product[40:32],
    rot_hi_product[39:16]
  };

endmodule
