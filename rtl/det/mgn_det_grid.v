// Grid stores and the two accumulation paths. Engine cells are registered,
// their frame offset and row base are worked out while the cells wait in a
// delay of the same length, and then either the plain or the segmented path
// updates the three stores. The updated cells of the running path leave on
// one stream, and the scans read the stores through a port of their own.
module mgn_det_grid (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire in_accept,

    // job settings
    input wire [ 1:0] cfg_mode,
    input wire [12:0] cfg_point_mask,
    input wire [12:0] cfg_half_points,
    input wire [ 3:0] cfg_nsub,
    input wire [ 7:0] cfg_bins,
    input wire [15:0] cfg_rot_first,
    input wire [15:0] cfg_rot_step,
    input wire [12:0] cfg_win_start,
    input wire [13:0] cfg_win_len,
    input wire [31:0] cfg_code_slip,
    input wire [31:0] cfg_sub_slip,
    input wire [ 7:0] cfg_ref_exp,
    input wire [ 5:0] cfg_prev_exp,
    input wire        cfg_segment,
    input wire [ 7:0] cfg_segments,
    input wire [ 7:0] cfg_seg_exp,
    input wire [ 3:0] cfg_log2h,
    input wire [ 7:0] cfg_rows,
    input wire [ 7:0] cfg_row_first,

    // frames from the correlation engine
    input wire        in_valid,
    input wire [15:0] in_re,
    input wire [15:0] in_im,
    input wire [12:0] in_idx,
    input wire        in_sof,
    input wire        in_eof,
    input wire [10:0] in_pass,
    input wire [ 6:0] in_plane,
    input wire [ 6:0] in_bin,
    input wire [ 7:0] in_seg,
    input wire [ 7:0] in_row,
    input wire [ 5:0] in_exp,
    input wire        in_last_pass,
    input wire        in_last,

    // cells as the accumulators take them
    output wire        feed_valid,
    output wire [15:0] feed_re,
    output wire [15:0] feed_im,
    output wire [12:0] feed_index,
    output wire [12:0] feed_offset,
    output wire [ 5:0] feed_exp,
    output wire [10:0] feed_pass,
    output wire [ 6:0] feed_plane,
    output wire [ 6:0] feed_bin,

    // scan reads
    input  wire        scan_rd_en,
    input  wire [13:0] scan_rd_addr,
    output wire [63:0] sum_re_rdata,
    output wire [63:0] sum_im_rdata,
    output wire [63:0] prev_rdata,

    // updated cells of the running path
    output wire        cell_valid,
    output wire        cell_eof,
    output wire        cell_last,
    output wire [31:0] cell_sum_re,
    output wire [31:0] cell_sum_im,
    output wire [13:0] cell_point,
    output wire [ 6:0] cell_bin,
    output wire [ 6:0] cell_plane,
    output wire [10:0] cell_pass,
    output wire        cell_final,
    output wire [ 1:0] cell_sat_count,
    output wire        cell_pass_end
);

  localparam integer CELL_DELAY = 7;

  // input register
  reg cell_valid_0;
  reg [15:0] cell_re_0;
  reg [15:0] cell_im_0;
  reg [12:0] cell_index_0;
  reg cell_sof_0;
  reg cell_eof_0;
  reg [10:0] tag_pass_0;
  reg [6:0] tag_plane_0;
  reg [6:0] tag_bin_0;
  reg [7:0] tag_seg_0;
  reg [7:0] tag_row_0;
  reg [5:0] tag_exp_0;
  reg tag_last_pass_0;
  reg tag_last_0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_valid_0 <= 1'b0;
    end else begin
      cell_valid_0 <= in_valid && in_accept && !flush;
    end
  end

  always @(posedge clk) begin
    cell_re_0       <= in_re;
    cell_im_0       <= in_im;
    cell_index_0    <= in_idx;
    cell_sof_0      <= in_sof;
    cell_eof_0      <= in_eof;
    tag_pass_0      <= in_pass;
    tag_plane_0     <= in_plane;
    tag_bin_0       <= in_bin;
    tag_seg_0       <= in_seg;
    tag_row_0       <= in_row;
    tag_exp_0       <= in_exp;
    tag_last_pass_0 <= in_last_pass;
    tag_last_0      <= in_last;
  end


  // frame offset beside a cell delay of the same length
  localparam integer TAG_W = 11 + 7 + 7 + 6 + 2 + 8 + 8;
  wire             frame_valid;
  wire [TAG_W-1:0] frame_tag;
  wire [     12:0] frame_offset;
  wire [     14:0] frame_base;
  wire [      6:0] frame_row;
  wire [      2:0] frame_sub;
  wire [     23:0] frame_rot;

  mgn_det_offset #(
      .TAG_W(TAG_W)
  ) u_offset (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cell_valid_0 && cell_sof_0),
      .in_bin(tag_bin_0),
      .in_pass(tag_pass_0),
      .in_plane(tag_plane_0),
      .in_tag({
        tag_row_0,
        tag_seg_0,
        tag_last_0,
        tag_last_pass_0,
        tag_exp_0,
        tag_bin_0,
        tag_plane_0,
        tag_pass_0
      }),
      .cfg_nsub(cfg_nsub),
      .cfg_bins(cfg_bins),
      .cfg_win_len(cfg_win_len),
      .cfg_rot_first(cfg_rot_first),
      .cfg_rot_step(cfg_rot_step),
      .cfg_code_slip(cfg_code_slip),
      .cfg_sub_slip(cfg_sub_slip),
      .cfg_point_mask(cfg_point_mask),
      .out_valid(frame_valid),
      .out_tag(frame_tag),
      .out_offset(frame_offset),
      .out_row(frame_row),
      .out_sub(frame_sub),
      .out_rot(frame_rot),
      .out_base(frame_base)
  );

  localparam integer DELAY_W = 16 + 16 + 13 + 1 + 1;
  reg [DELAY_W-1:0] delay_q[0:CELL_DELAY-1];
  reg [CELL_DELAY-1:0] delay_valid;
  wire [DELAY_W-1:0] delayed = delay_q[CELL_DELAY-1];

  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid <= {CELL_DELAY{1'b0}};
    end else if (flush) begin
      delay_valid <= {CELL_DELAY{1'b0}};
    end else begin
      delay_valid <= {delay_valid[CELL_DELAY-2:0], cell_valid_0};
    end
  end

  always @(posedge clk) begin
    delay_q[0] <= {cell_eof_0, cell_sof_0, cell_index_0, cell_im_0, cell_re_0};
    for (stage = 1; stage < CELL_DELAY; stage = stage + 1) begin
      delay_q[stage] <= delay_q[stage-1];
    end
  end

  // stores
  wire        seg_prev_en;
  wire        seg_prev_we;
  wire [13:0] seg_prev_addr;
  wire [63:0] seg_prev_wdata;
  wire        seg_sum_en;
  wire        seg_sum_we;
  wire [13:0] seg_sum_addr;
  wire [63:0] seg_sum_re_wdata;
  wire [63:0] seg_sum_im_wdata;
  wire        acc_prev_en;
  wire        acc_prev_we;
  wire [13:0] acc_prev_addr;
  wire [63:0] acc_prev_wdata;
  wire        acc_sum_en;
  wire        acc_sum_we;
  wire [13:0] acc_sum_addr;
  wire [63:0] acc_sum_re_wdata;
  wire [63:0] acc_sum_im_wdata;

  // the idle path never enables a store
  wire        grid_sum_en = cfg_segment ? seg_sum_en : acc_sum_en;
  wire        grid_sum_we = cfg_segment ? seg_sum_we : acc_sum_we;
  wire [13:0] grid_sum_addr = cfg_segment ? seg_sum_addr : acc_sum_addr;
  wire [63:0] grid_sum_re_wdata = cfg_segment ? seg_sum_re_wdata : acc_sum_re_wdata;
  wire [63:0] grid_sum_im_wdata = cfg_segment ? seg_sum_im_wdata : acc_sum_im_wdata;
  wire        grid_prev_en = cfg_segment ? seg_prev_en : acc_prev_en;
  wire        grid_prev_we = cfg_segment ? seg_prev_we : acc_prev_we;
  wire [13:0] grid_prev_addr = cfg_segment ? seg_prev_addr : acc_prev_addr;
  wire [63:0] grid_prev_wdata = cfg_segment ? seg_prev_wdata : acc_prev_wdata;

  mgn_det_store u_store_re (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (grid_sum_en || scan_rd_en),
      .we   (grid_sum_en && grid_sum_we),
      .addr (grid_sum_en ? grid_sum_addr : scan_rd_addr),
      .wdata(grid_sum_re_wdata),
      .rdata(sum_re_rdata)
  );

  mgn_det_store u_store_im (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (grid_sum_en || scan_rd_en),
      .we   (grid_sum_en && grid_sum_we),
      .addr (grid_sum_en ? grid_sum_addr : scan_rd_addr),
      .wdata(grid_sum_im_wdata),
      .rdata(sum_im_rdata)
  );

  mgn_det_store u_store_prev (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (grid_prev_en || scan_rd_en),
      .we   (grid_prev_en && grid_prev_we),
      .addr (grid_prev_en ? grid_prev_addr : scan_rd_addr),
      .wdata(grid_prev_wdata),
      .rdata(prev_rdata)
  );

  // accumulation
  wire        acc_valid;
  wire        acc_eof;
  wire        acc_last;
  wire [31:0] acc_sum_re;
  wire [31:0] acc_sum_im;
  wire [12:0] acc_point;
  wire [ 6:0] acc_bin;
  wire [ 6:0] acc_plane;
  wire [10:0] acc_pass;
  wire        acc_final;
  wire [ 1:0] acc_sat_count;

  mgn_det_accum u_accum (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cfg_mode       (cfg_mode),
      .cfg_ref_exp    (cfg_ref_exp),
      .cfg_prev_exp   (cfg_prev_exp),
      .cfg_point_mask (cfg_point_mask),
      .cfg_win_start  (cfg_win_start),
      .cfg_win_len    (cfg_win_len),
      .cfg_half_points(cfg_half_points),
      .in_valid       (delay_valid[CELL_DELAY-1] && !cfg_segment),
      .in_re          (delayed[0+:16]),
      .in_im          (delayed[16+:16]),
      .in_index       (delayed[32+:13]),
      .in_sof         (delayed[45]),
      .in_eof         (delayed[46]),
      .in_offset      (frame_offset),
      .in_base        (frame_base),
      .in_exp         (frame_tag[25+:6]),
      .in_pass        (frame_tag[0+:11]),
      .in_plane       (frame_tag[11+:7]),
      .in_bin         (frame_tag[18+:7]),
      .in_last_pass   (frame_tag[31]),
      .in_last        (frame_tag[32]),
      .prev_en        (acc_prev_en),
      .prev_we        (acc_prev_we),
      .prev_addr      (acc_prev_addr),
      .prev_wdata     (acc_prev_wdata),
      .prev_rdata     (prev_rdata),
      .sum_en         (acc_sum_en),
      .sum_we         (acc_sum_we),
      .sum_addr       (acc_sum_addr),
      .sum_re_wdata   (acc_sum_re_wdata),
      .sum_im_wdata   (acc_sum_im_wdata),
      .sum_re_rdata   (sum_re_rdata),
      .sum_im_rdata   (sum_im_rdata),
      .out_valid      (acc_valid),
      .out_eof        (acc_eof),
      .out_last       (acc_last),
      .out_sum_re     (acc_sum_re),
      .out_sum_im     (acc_sum_im),
      .out_point      (acc_point),
      .out_bin        (acc_bin),
      .out_plane      (acc_plane),
      .out_pass       (acc_pass),
      .out_final      (acc_final),
      .out_sat_count  (acc_sat_count)
  );

  // segmented accumulation
  wire        seg_valid;
  wire        seg_eof;
  wire        seg_last;
  wire        seg_period;
  wire [31:0] seg_sum_re;
  wire [31:0] seg_sum_im;
  wire [13:0] seg_point;
  wire [ 6:0] seg_bin;
  wire [ 6:0] seg_plane;
  wire [10:0] seg_pass;
  wire        seg_final;
  wire        seg_sat;

  mgn_det_seg u_seg (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cfg_mode       (cfg_mode),
      .cfg_ref_exp    (cfg_ref_exp),
      .cfg_prev_exp   (cfg_prev_exp),
      .cfg_seg_exp    (cfg_seg_exp),
      .cfg_half_points(cfg_half_points),
      .cfg_log2h      (cfg_log2h),
      .cfg_bins       (cfg_bins),
      .cfg_segments   (cfg_segments),
      .cfg_rows       (cfg_rows),
      .cfg_row_first  (cfg_row_first),
      .in_valid       (delay_valid[CELL_DELAY-1] && cfg_segment),
      .in_re          (delayed[0+:16]),
      .in_im          (delayed[16+:16]),
      .in_index       (delayed[32+:13]),
      .in_sof         (delayed[45]),
      .in_eof         (delayed[46]),
      .in_exp         (frame_tag[25+:6]),
      .in_pass        (frame_tag[0+:11]),
      .in_plane       (frame_tag[11+:7]),
      .in_bin         (frame_tag[18+:7]),
      .in_seg         (frame_tag[33+:8]),
      .in_row         (frame_tag[41+:8]),
      .in_last_pass   (frame_tag[31]),
      .in_last        (frame_tag[32]),
      .prev_en        (seg_prev_en),
      .prev_we        (seg_prev_we),
      .prev_addr      (seg_prev_addr),
      .prev_wdata     (seg_prev_wdata),
      .prev_rdata     (prev_rdata),
      .sum_en         (seg_sum_en),
      .sum_we         (seg_sum_we),
      .sum_addr       (seg_sum_addr),
      .sum_re_wdata   (seg_sum_re_wdata),
      .sum_im_wdata   (seg_sum_im_wdata),
      .sum_re_rdata   (sum_re_rdata),
      .sum_im_rdata   (sum_im_rdata),
      .out_valid      (seg_valid),
      .out_eof        (seg_eof),
      .out_last       (seg_last),
      .out_period     (seg_period),
      .out_sum_re     (seg_sum_re),
      .out_sum_im     (seg_sum_im),
      .out_point      (seg_point),
      .out_bin        (seg_bin),
      .out_plane      (seg_plane),
      .out_pass       (seg_pass),
      .out_final      (seg_final),
      .out_sat        (seg_sat)
  );

  // updated cells of either path
  assign cell_valid     = cfg_segment ? seg_valid : acc_valid;
  assign cell_eof       = cfg_segment ? seg_eof : acc_eof;
  assign cell_last      = cfg_segment ? seg_last : acc_last;
  assign cell_sum_re    = cfg_segment ? seg_sum_re : acc_sum_re;
  assign cell_sum_im    = cfg_segment ? seg_sum_im : acc_sum_im;
  assign cell_point     = cfg_segment ? seg_point : {1'b0, acc_point};
  assign cell_bin       = cfg_segment ? seg_bin : acc_bin;
  assign cell_plane     = cfg_segment ? seg_plane : acc_plane;
  assign cell_pass      = cfg_segment ? seg_pass : acc_pass;
  assign cell_final     = cfg_segment ? seg_final : acc_final;
  assign cell_sat_count = cfg_segment ? {1'b0, seg_sat} : acc_sat_count;
  assign cell_pass_end  = cfg_segment ? seg_period : acc_eof;

  assign feed_valid     = delay_valid[CELL_DELAY-1];
  assign feed_re        = delayed[0+:16];
  assign feed_im        = delayed[16+:16];
  assign feed_index     = delayed[32+:13];
  assign feed_offset    = frame_offset;
  assign feed_exp       = frame_tag[25+:6];
  assign feed_pass      = frame_tag[0+:11];
  assign feed_plane     = frame_tag[11+:7];
  assign feed_bin       = frame_tag[18+:7];

  // geometry outputs used only by the peak search
  wire unused_geometry = ^{frame_valid, frame_row, frame_sub, frame_rot};

endmodule
