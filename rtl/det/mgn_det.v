// Grid accumulation. Inverse frames from the correlation engine are added
// into three 16,384 x 64 stores (real sum, imaginary sum, previous output)
// by a read-modify-write pipeline at one cell per clock, and every updated
// cell goes to the peak search with its statistic. After the last frame we
// dump the grid if asked, read back the strongest peak's zone for the noise
// sums, and pulse det_done.
module mgn_det (
    input wire clk_core,
    input wire core_rst_n,

    // register bus
    input  wire        ctl_rb_req,
    input  wire        ctl_rb_write,
    input  wire [11:0] ctl_rb_addr,
    input  wire [31:0] ctl_rb_wdata,
    output wire        det_rb_ack,
    output wire [31:0] det_rb_rdata,
    output wire        det_rb_err,

    // job
    input  wire          ctl_job_start,
    input  wire [1023:0] ctl_job_desc,
    input  wire          ctl_job_abort,
    output wire          det_idle,

    // frames from the correlation engine
    input  wire        fft_out_valid,
    input  wire [15:0] fft_out_re,
    input  wire [15:0] fft_out_im,
    input  wire [12:0] fft_out_idx,
    input  wire        fft_out_sof,
    input  wire        fft_out_eof,
    input  wire [10:0] fft_out_pass,
    input  wire [ 6:0] fft_out_plane,
    input  wire [ 6:0] fft_out_bin,
    input  wire [ 7:0] fft_out_seg,
    input  wire [ 7:0] fft_out_row,
    input  wire [ 5:0] fft_out_exp,
    input  wire        fft_out_last_pass,
    input  wire        fft_out_last,
    output wire        det_frame_ready,

    // write-back to the peak search
    output reg         det_wb_valid,
    output reg  [31:0] det_wb_value,
    output reg  [13:0] det_wb_point,
    output reg  [ 6:0] det_wb_bin,
    output reg  [ 6:0] det_wb_plane,
    output reg         det_wb_final,
    output reg         det_wb_eof,
    output reg         det_acc_done,
    output wire [15:0] det_passes_done,

    // peak zone read-back
    input  wire        pk_zone_req,
    input  wire        pk_zone_none,
    input  wire [ 6:0] pk_zone_plane,
    input  wire [ 6:0] pk_zone_bin,
    input  wire [13:0] pk_zone_point,
    output reg         det_zone_valid,
    output reg  [31:0] det_zone_value,

    // grid dump
    output wire        det_dump_valid,
    output wire [63:0] det_dump_data,
    output wire        det_dump_last,
    input  wire        ctl_dump_ready,

    output reg         det_done,
    output wire [31:0] det_sat_count,

    // confirmation candidate tap
    input  wire [1727:0] gpc_cand_table,
    input  wire [ 479:0] pk_peak_list,
    input  wire          gpc_tap_ready,
    output wire [1727:0] det_tap_cands,
    output wire          det_tap_valid,
    output wire [   5:0] det_tap_cand,
    output wire [   3:0] det_tap_pass,
    output wire [  15:0] det_tap_re,
    output wire [  15:0] det_tap_im,
    output wire          det_tap_ctr_valid,
    output wire [   5:0] det_tap_ctr_cand,
    output wire          det_tap_lo_valid,
    output wire [   5:0] det_tap_lo_cand,
    output wire          det_tap_hi_valid,
    output wire [   5:0] det_tap_hi_cand,
    output wire [  31:0] det_tap_stat
);

  `include "mgn_defs.vh"

  localparam integer STAT_LATENCY = 38;

  localparam [1:0] MODE_COH = 2'd0;
  localparam [1:0] MODE_PCND = 2'd1;
  localparam [1:0] MODE_PCDD = 2'd2;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ACCUM = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_DUMP = 3'd3;
  localparam [2:0] ST_ZONE_WAIT = 3'd4;
  localparam [2:0] ST_ZONE = 3'd5;
  localparam [2:0] ST_ZONE_DRAIN = 3'd6;
  localparam [2:0] ST_FINISH = 3'd7;


  wire        clk = clk_core;
  wire        rst_n = core_rst_n;

  // descriptor words
  wire [31:0] desc_ctrl = ctl_job_desc[32*MGN_DW_CTRL+:32];
  wire [31:0] desc_grid = ctl_job_desc[32*MGN_DW_GRID+:32];
  wire [31:0] desc_rot = ctl_job_desc[32*MGN_DW_ROT+:32];
  wire [31:0] desc_window = ctl_job_desc[32*MGN_DW_WINDOW+:32];
  wire [31:0] desc_scale = ctl_job_desc[32*MGN_DW_DET_SCALE+:32];
  wire [31:0] desc_excl = ctl_job_desc[32*MGN_DW_EXCL+:32];
  wire [ 3:0] desc_log2n = desc_ctrl[MGN_CTRL_LOG2N_LSB+:4];
  wire [ 2:0] desc_detector = desc_ctrl[MGN_CTRL_DET_LSB+:3];
  wire [15:0] desc_win_len = desc_window[MGN_WIN_LEN_LSB+:16];
  wire [13:0] desc_points = 14'd1 << desc_log2n;
  wire [ 3:0] desc_log2h = desc_log2n - 4'd1;
  wire [ 7:0] desc_segments = desc_ctrl[MGN_CTRL_SEGMENTS_LSB+:MGN_SEG_W];
  wire [15:0] desc_win_start = desc_window[MGN_WIN_START_LSB+:16];
  wire [15:0] desc_rows = desc_win_len >> desc_log2h;
  wire [15:0] desc_row_first = desc_win_start >> desc_log2h;
  wire [19:0] desc_code_points = {12'd0, desc_segments} << desc_log2h;

  // job settings
  reg  [ 1:0] cfg_mode;
  reg         cfg_dump;
  reg  [12:0] cfg_point_mask;
  reg  [12:0] cfg_half_points;
  reg  [ 7:0] cfg_nrot;
  reg  [ 3:0] cfg_nsub;
  reg  [ 7:0] cfg_bins;
  reg  [ 6:0] cfg_planes;
  reg  [15:0] cfg_rot_first;
  reg  [15:0] cfg_rot_step;
  reg  [12:0] cfg_win_start;
  reg  [13:0] cfg_win_len;
  reg  [31:0] cfg_code_slip;
  reg  [31:0] cfg_sub_slip;
  reg  [ 7:0] cfg_ref_exp;
  reg  [ 5:0] cfg_prev_exp;
  reg  [ 5:0] cfg_stat_shift;
  reg         cfg_pcdd_real;
  reg  [12:0] cfg_excl_points;
  reg  [ 7:0] cfg_excl_bins;
  reg         bins_pending;

  // segmented jobs
  reg         cfg_segment;
  reg  [ 7:0] cfg_segments;
  reg  [ 7:0] cfg_seg_exp;
  reg  [ 3:0] cfg_log2h;
  reg  [ 7:0] cfg_rows;
  reg  [ 7:0] cfg_row_first;
  reg  [14:0] cfg_scan_len;
  reg  [19:0] cfg_code_points;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_mode        <= MODE_COH;
      cfg_dump        <= 1'b0;
      cfg_point_mask  <= 13'd0;
      cfg_half_points <= 13'd0;
      cfg_nrot        <= 8'd0;
      cfg_nsub        <= 4'd0;
      cfg_bins        <= 8'd0;
      cfg_planes      <= 7'd0;
      cfg_rot_first   <= 16'd0;
      cfg_rot_step    <= 16'd0;
      cfg_win_start   <= 13'd0;
      cfg_win_len     <= 14'd0;
      cfg_code_slip   <= 32'd0;
      cfg_sub_slip    <= 32'd0;
      cfg_ref_exp     <= 8'd0;
      cfg_prev_exp    <= 6'd0;
      cfg_stat_shift  <= 6'd0;
      cfg_pcdd_real   <= 1'b0;
      cfg_excl_points <= 13'd0;
      cfg_excl_bins   <= 8'd0;
      bins_pending    <= 1'b0;
      cfg_segment     <= 1'b0;
      cfg_segments    <= 8'd0;
      cfg_seg_exp     <= 8'd0;
      cfg_log2h       <= 4'd0;
      cfg_rows        <= 8'd0;
      cfg_row_first   <= 8'd0;
      cfg_scan_len    <= 15'd0;
      cfg_code_points <= 20'd0;
    end else if (ctl_job_start) begin
      case (desc_detector)
        MGN_DET_COH:  cfg_mode <= MODE_COH;
        MGN_DET_PCDD: cfg_mode <= MODE_PCDD;
        default:      cfg_mode <= MODE_PCND;
      endcase
      cfg_dump <= desc_ctrl[MGN_CTRL_DUMP];
      cfg_point_mask <= desc_points[12:0] - 13'd1;
      cfg_half_points <= desc_points[13:1];
      cfg_nrot <= desc_grid[MGN_GRID_NROT_LSB+:8];
      cfg_nsub <= desc_grid[MGN_GRID_NSUB_LSB+:4];
      cfg_planes <= desc_grid[MGN_GRID_PLANES_LSB+:7];
      cfg_rot_first <= desc_rot[MGN_ROT_FIRST_LSB+:16];
      cfg_rot_step <= desc_rot[MGN_ROT_STEP_LSB+:16];
      cfg_win_start <= desc_window[MGN_WIN_START_LSB+:13];
      cfg_win_len <= (desc_win_len == 16'd0) ? desc_points : desc_win_len[13:0];
      cfg_code_slip <= ctl_job_desc[32*MGN_DW_CODE_SLIP+:32];
      cfg_sub_slip <= ctl_job_desc[32*MGN_DW_SUB_SLIP+:32];
      cfg_ref_exp <= desc_scale[7:0];
      cfg_prev_exp <= desc_scale[13:8];
      cfg_stat_shift <= desc_scale[21:16];
      cfg_pcdd_real <= desc_ctrl[MGN_CTRL_PCDD_REAL];
      cfg_excl_points <= desc_excl[MGN_EXCL_POINTS_LSB+:13];
      cfg_excl_bins <= desc_excl[MGN_EXCL_BINS_LSB+:8];
      bins_pending <= 1'b1;
      cfg_segment <= desc_ctrl[MGN_CTRL_SEGMENT];
      cfg_segments <= desc_segments;
      cfg_seg_exp <= desc_scale[31:24];
      cfg_log2h <= desc_log2h;
      cfg_rows <= desc_rows[7:0];
      cfg_row_first <= desc_row_first[7:0];
      cfg_scan_len    <= desc_ctrl[MGN_CTRL_SEGMENT] ? desc_win_len[14:0] :
          ((desc_win_len == 16'd0) ? {1'b0, desc_points} : desc_win_len[14:0]);
      cfg_code_points <= desc_code_points;
    end else if (bins_pending) begin
      cfg_bins     <= cfg_nrot * cfg_nsub;
      bins_pending <= 1'b0;
    end
  end

  // job state
  reg  [ 2:0] state;
  reg         zone_req_q;
  reg         zone_none_q;
  reg  [ 6:0] zone_plane_q;
  reg  [ 6:0] zone_bin_q;
  reg  [13:0] zone_point_q;
  reg  [ 5:0] drain_count;
  wire        scan_busy;
  wire        dump_done;
  wire        zone_done;
  wire        stat_last;

  wire        accepting = state == ST_ACCUM;
  wire        in_last_eof;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      zone_req_q   <= 1'b0;
      zone_none_q  <= 1'b0;
      zone_plane_q <= 7'd0;
      zone_bin_q   <= 7'd0;
      zone_point_q <= 14'd0;
      drain_count  <= 6'd0;
      det_acc_done <= 1'b0;
      det_done     <= 1'b0;
    end else begin
      det_acc_done <= 1'b0;
      det_done     <= 1'b0;
      if (pk_zone_req) begin
        zone_req_q   <= 1'b1;
        zone_none_q  <= pk_zone_none;
        zone_plane_q <= pk_zone_plane;
        zone_bin_q   <= pk_zone_bin;
        zone_point_q <= pk_zone_point;
      end
      if (ctl_job_abort) begin
        state      <= ST_IDLE;
        zone_req_q <= 1'b0;
      end else begin
        case (state)
          ST_IDLE: begin
            if (ctl_job_start) begin
              state      <= ST_ACCUM;
              zone_req_q <= 1'b0;
            end
          end
          ST_ACCUM: begin
            if (in_last_eof) begin
              state <= ST_DRAIN;
            end
          end
          ST_DRAIN: begin
            if (stat_last) begin
              det_acc_done <= 1'b1;
              state        <= cfg_dump ? ST_DUMP : ST_ZONE_WAIT;
            end
          end
          ST_DUMP: begin
            if (dump_done) begin
              state <= ST_ZONE_WAIT;
            end
          end
          ST_ZONE_WAIT: begin
            if (zone_req_q && !scan_busy) begin
              state <= zone_none_q ? ST_FINISH : ST_ZONE;
            end
          end
          ST_ZONE: begin
            if (zone_done) begin
              drain_count <= STAT_LATENCY[5:0] + 6'd2;
              state       <= ST_ZONE_DRAIN;
            end
          end
          ST_ZONE_DRAIN: begin
            drain_count <= drain_count - 6'd1;
            if (drain_count == 6'd0) begin
              state <= ST_FINISH;
            end
          end
          ST_FINISH: begin
            det_done <= 1'b1;
            state    <= ST_IDLE;
          end
          default: state <= ST_IDLE;
        endcase
      end
    end
  end

  wire squash = ctl_job_abort;

  assign det_idle        = state == ST_IDLE && !scan_busy;
  assign det_frame_ready = (state == ST_IDLE || state == ST_ACCUM) && !scan_busy && gpc_tap_ready;

  wire dump_start = state == ST_DRAIN && stat_last && cfg_dump && !ctl_job_abort;
  wire zone_start = state == ST_ZONE_WAIT && zone_req_q && !zone_none_q && !scan_busy &&
      !ctl_job_abort;

  assign in_last_eof = fft_out_valid && fft_out_eof && fft_out_last;

  // grid stores and accumulation
  wire        feed_valid;
  wire [15:0] feed_re;
  wire [15:0] feed_im;
  wire [12:0] feed_index;
  wire [12:0] feed_offset;
  wire [ 5:0] feed_exp;
  wire [10:0] feed_pass;
  wire [ 6:0] feed_plane;
  wire [ 6:0] feed_bin;
  wire        scan_rd_en;
  wire [13:0] scan_rd_addr;
  wire [63:0] sum_re_rdata;
  wire [63:0] sum_im_rdata;
  wire [63:0] prev_rdata;
  wire        cell_valid;
  wire        cell_eof;
  wire        cell_last;
  wire [31:0] cell_sum_re;
  wire [31:0] cell_sum_im;
  wire [13:0] cell_point;
  wire [ 6:0] cell_bin;
  wire [ 6:0] cell_plane;
  wire [10:0] cell_pass;
  wire        cell_final;
  wire [ 1:0] cell_sat_count;
  wire        cell_pass_end;

  mgn_det_grid u_grid (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (ctl_job_abort),
      .in_accept      (accepting),
      .cfg_mode       (cfg_mode),
      .cfg_point_mask (cfg_point_mask),
      .cfg_half_points(cfg_half_points),
      .cfg_nsub       (cfg_nsub),
      .cfg_bins       (cfg_bins),
      .cfg_rot_first  (cfg_rot_first),
      .cfg_rot_step   (cfg_rot_step),
      .cfg_win_start  (cfg_win_start),
      .cfg_win_len    (cfg_win_len),
      .cfg_code_slip  (cfg_code_slip),
      .cfg_sub_slip   (cfg_sub_slip),
      .cfg_ref_exp    (cfg_ref_exp),
      .cfg_prev_exp   (cfg_prev_exp),
      .cfg_segment    (cfg_segment),
      .cfg_segments   (cfg_segments),
      .cfg_seg_exp    (cfg_seg_exp),
      .cfg_log2h      (cfg_log2h),
      .cfg_rows       (cfg_rows),
      .cfg_row_first  (cfg_row_first),
      .in_valid       (fft_out_valid),
      .in_re          (fft_out_re),
      .in_im          (fft_out_im),
      .in_idx         (fft_out_idx),
      .in_sof         (fft_out_sof),
      .in_eof         (fft_out_eof),
      .in_pass        (fft_out_pass),
      .in_plane       (fft_out_plane),
      .in_bin         (fft_out_bin),
      .in_seg         (fft_out_seg),
      .in_row         (fft_out_row),
      .in_exp         (fft_out_exp),
      .in_last_pass   (fft_out_last_pass),
      .in_last        (fft_out_last),
      .feed_valid     (feed_valid),
      .feed_re        (feed_re),
      .feed_im        (feed_im),
      .feed_index     (feed_index),
      .feed_offset    (feed_offset),
      .feed_exp       (feed_exp),
      .feed_pass      (feed_pass),
      .feed_plane     (feed_plane),
      .feed_bin       (feed_bin),
      .scan_rd_en     (scan_rd_en),
      .scan_rd_addr   (scan_rd_addr),
      .sum_re_rdata   (sum_re_rdata),
      .sum_im_rdata   (sum_im_rdata),
      .prev_rdata     (prev_rdata),
      .cell_valid     (cell_valid),
      .cell_eof       (cell_eof),
      .cell_last      (cell_last),
      .cell_sum_re    (cell_sum_re),
      .cell_sum_im    (cell_sum_im),
      .cell_point     (cell_point),
      .cell_bin       (cell_bin),
      .cell_plane     (cell_plane),
      .cell_pass      (cell_pass),
      .cell_final     (cell_final),
      .cell_sat_count (cell_sat_count),
      .cell_pass_end  (cell_pass_end)
  );

  // confirmation candidate tap
  mgn_det_tap u_tap (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_job_start    (ctl_job_start),
      .ctl_job_desc     (ctl_job_desc),
      .ctl_job_abort    (ctl_job_abort),
      .gpc_cand_table   (gpc_cand_table),
      .pk_peak_list     (pk_peak_list),
      .cfg_point_mask   (cfg_point_mask),
      .cfg_win_start    (cfg_win_start),
      .cfg_win_len      (cfg_win_len),
      .cfg_prev_exp     (cfg_prev_exp),
      .in_valid         (feed_valid && !cfg_segment),
      .in_re            (feed_re),
      .in_im            (feed_im),
      .in_index         (feed_index),
      .in_offset        (feed_offset),
      .in_exp           (feed_exp),
      .in_pass          (feed_pass),
      .in_plane         (feed_plane),
      .in_bin           (feed_bin),
      .wb_valid         (det_wb_valid),
      .wb_value         (det_wb_value),
      .wb_point         (det_wb_point[12:0]),
      .wb_bin           (det_wb_bin),
      .wb_plane         (det_wb_plane),
      .wb_final         (det_wb_final),
      .det_tap_cands    (det_tap_cands),
      .det_tap_valid    (det_tap_valid),
      .det_tap_cand     (det_tap_cand),
      .det_tap_pass     (det_tap_pass),
      .det_tap_re       (det_tap_re),
      .det_tap_im       (det_tap_im),
      .det_tap_ctr_valid(det_tap_ctr_valid),
      .det_tap_ctr_cand (det_tap_ctr_cand),
      .det_tap_lo_valid (det_tap_lo_valid),
      .det_tap_lo_cand  (det_tap_lo_cand),
      .det_tap_hi_valid (det_tap_hi_valid),
      .det_tap_hi_cand  (det_tap_hi_cand),
      .det_tap_stat     (det_tap_stat)
  );

  // scans
  wire        zone_cell_valid;
  wire [31:0] zone_sum_re;
  wire [31:0] zone_sum_im;
  wire        debug_start;
  wire        debug_done;
  wire [31:0] debug_sum_re;
  wire [31:0] debug_sum_im;
  wire [31:0] debug_prev;

  mgn_det_scan u_scan (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (ctl_job_abort),
      .cfg_mode       (cfg_mode),
      .cfg_point_mask (cfg_point_mask),
      .cfg_win_start  (cfg_win_start),
      .cfg_win_len    (cfg_scan_len),
      .cfg_segment    (cfg_segment),
      .cfg_code_points(cfg_code_points),
      .cfg_half_points(cfg_half_points),
      .cfg_bins       (cfg_bins),
      .cfg_planes     (cfg_planes),
      .cfg_excl_points(cfg_excl_points),
      .cfg_excl_bins  (cfg_excl_bins),
      .dump_start     (dump_start),
      .dump_done      (dump_done),
      .zone_start     (zone_start),
      .zone_plane     (zone_plane_q),
      .zone_bin       (zone_bin_q),
      .zone_point     (zone_point_q),
      .zone_done      (zone_done),
      .debug_start    (debug_start),
      .debug_slot     (ctl_rb_wdata[14:0]),
      .debug_done     (debug_done),
      .debug_sum_re   (debug_sum_re),
      .debug_sum_im   (debug_sum_im),
      .debug_prev     (debug_prev),
      .busy           (scan_busy),
      .rd_en          (scan_rd_en),
      .rd_addr        (scan_rd_addr),
      .sum_re_rdata   (sum_re_rdata),
      .sum_im_rdata   (sum_im_rdata),
      .prev_rdata     (prev_rdata),
      .dump_valid     (det_dump_valid),
      .dump_data      (det_dump_data),
      .dump_last      (det_dump_last),
      .dump_ready     (ctl_dump_ready),
      .zone_valid     (zone_cell_valid),
      .zone_sum_re    (zone_sum_re),
      .zone_sum_im    (zone_sum_im)
  );

  // statistic of written-back and zone cells
  localparam integer STAT_TAG_W = 14 + 7 + 7 + 5;
  wire                  stat_valid;
  wire [          31:0] stat_value;
  wire [STAT_TAG_W-1:0] stat_tag;
  wire                  stat_in_zone = zone_cell_valid;

  mgn_det_stat #(
      .TAG_W(STAT_TAG_W)
  ) u_stat (
      .clk(clk),
      .rst_n(rst_n),
      .flush(ctl_job_abort),
      .cfg_mode(cfg_mode),
      .cfg_stat_shift(cfg_stat_shift),
      .cfg_pcdd_real(cfg_pcdd_real),
      .in_valid(cell_valid || cell_eof || zone_cell_valid),
      .in_sum_re(stat_in_zone ? zone_sum_re : cell_sum_re),
      .in_sum_im(stat_in_zone ? zone_sum_im : cell_sum_im),
      .in_tag({
        stat_in_zone, cell_last, cell_eof, cell_final, cell_valid, cell_plane, cell_bin, cell_point
      }),
      .out_valid(stat_valid),
      .out_value(stat_value),
      .out_tag(stat_tag)
  );

  wire stat_zone = stat_tag[32];
  wire stat_kept = stat_tag[28];
  assign stat_last = stat_valid && !stat_zone && stat_tag[31];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_wb_valid   <= 1'b0;
      det_wb_eof     <= 1'b0;
      det_zone_valid <= 1'b0;
    end else begin
      det_wb_valid   <= stat_valid && !stat_zone && stat_kept && !squash;
      det_wb_eof     <= stat_valid && !stat_zone && stat_tag[30] && !squash;
      det_zone_valid <= stat_valid && stat_zone && !squash;
    end
  end

  always @(posedge clk) begin
    det_wb_value   <= stat_value;
    det_wb_point   <= stat_tag[0+:14];
    det_wb_bin     <= stat_tag[14+:7];
    det_wb_plane   <= stat_tag[21+:7];
    det_wb_final   <= stat_tag[29];
    det_zone_value <= stat_value;
  end

  // register window and job counters
  mgn_det_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_rb_req     (ctl_rb_req),
      .ctl_rb_write   (ctl_rb_write),
      .ctl_rb_addr    (ctl_rb_addr),
      .ctl_rb_wdata   (ctl_rb_wdata),
      .det_rb_ack     (det_rb_ack),
      .det_rb_rdata   (det_rb_rdata),
      .det_rb_err     (det_rb_err),
      .ctl_job_start  (ctl_job_start),
      .det_idle       (det_idle),
      .status_accum   (state == ST_ACCUM || state == ST_DRAIN),
      .status_dump    (state == ST_DUMP),
      .status_zone    (state == ST_ZONE_WAIT || state == ST_ZONE || state == ST_ZONE_DRAIN),
      .cell_eof       (cell_eof),
      .cell_bin       (cell_bin),
      .cell_plane     (cell_plane),
      .cell_pass      (cell_pass),
      .cell_pass_end  (cell_pass_end),
      .cell_sat_count (cell_sat_count),
      .cfg_planes     (cfg_planes),
      .cfg_bins       (cfg_bins),
      .det_passes_done(det_passes_done),
      .det_sat_count  (det_sat_count),
      .debug_start    (debug_start),
      .debug_done     (debug_done),
      .debug_sum_re   (debug_sum_re),
      .debug_sum_im   (debug_sum_im),
      .debug_prev     (debug_prev)
  );


  wire unused_fields = ^{
    desc_rows[15:8],
    desc_row_first[15:8],
    ctl_job_desc[959:896],
    ctl_job_desc[863:512],
    ctl_job_desc[479:160],
    ctl_job_desc[127:96],
    desc_grid[31:21],
    desc_grid[15:12],
    desc_window[15:13],
    desc_scale[31:22],
    desc_scale[15:14],
    desc_scale[7:6],
    desc_excl[31:24],
    desc_excl[15:13]
  };

endmodule
