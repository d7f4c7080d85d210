// Candidate tap for confirmation jobs. We latch up to 64 candidate cells at
// job start and compare every engine output, after the per-bin offset, with
// all of them at once; a kept cell that is a candidate goes to mgn_gpc with
// its value scaled to the previous-output reference. A second compare bank
// watches the final-pass write-backs for each candidate's centre cell and
// its neighbours one rotation bin either side.
module mgn_det_tap (
    input wire clk,
    input wire rst_n,

    // job
    input wire          ctl_job_start,
    input wire [1023:0] ctl_job_desc,
    input wire          ctl_job_abort,

    // candidate sources
    input wire [1727:0] gpc_cand_table,
    input wire [ 479:0] pk_peak_list,

    // grid settings
    input wire [12:0] cfg_point_mask,
    input wire [12:0] cfg_win_start,
    input wire [13:0] cfg_win_len,
    input wire [ 5:0] cfg_prev_exp,

    // cells at the accumulator input
    input wire        in_valid,
    input wire [15:0] in_re,
    input wire [15:0] in_im,
    input wire [12:0] in_index,
    input wire [12:0] in_offset,
    input wire [ 5:0] in_exp,
    input wire [10:0] in_pass,
    input wire [ 6:0] in_plane,
    input wire [ 6:0] in_bin,

    // write-back stream
    input wire        wb_valid,
    input wire [31:0] wb_value,
    input wire [12:0] wb_point,
    input wire [ 6:0] wb_bin,
    input wire [ 6:0] wb_plane,
    input wire        wb_final,

    // to mgn_gpc
    output wire [1727:0] det_tap_cands,
    output reg           det_tap_valid,
    output reg  [   5:0] det_tap_cand,
    output reg  [   3:0] det_tap_pass,
    output reg  [  15:0] det_tap_re,
    output reg  [  15:0] det_tap_im,
    output reg           det_tap_ctr_valid,
    output reg  [   5:0] det_tap_ctr_cand,
    output reg           det_tap_lo_valid,
    output reg  [   5:0] det_tap_lo_cand,
    output reg           det_tap_hi_valid,
    output reg  [   5:0] det_tap_hi_cand,
    output reg  [  31:0] det_tap_stat
);

  `include "mgn_defs.vh"
  `include "mgn_gpc_defs.vh"

  localparam integer CANDS = GPC_CANDS;

  // descriptor fields
  wire [2:0] desc_detector = ctl_job_desc[32*MGN_DW_CTRL+MGN_CTRL_DET_LSB+:3];
  wire [3:0] desc_nsub = ctl_job_desc[32*MGN_DW_GRID+MGN_GRID_NSUB_LSB+:4];
  wire [6:0] desc_cand_n = ctl_job_desc[32*MGN_DW_THRESH+MGN_THRESH_CAND_N_LSB+:7];
  wire desc_cand_src = ctl_job_desc[32*MGN_DW_THRESH+MGN_THRESH_CAND_SRC];
  wire desc_tap_on = (desc_detector == MGN_DET_GPCDD) || (desc_detector == MGN_DET_MCDD);

  // candidate table
  reg [12:0] cand_point[0:CANDS-1];
  reg [6:0] cand_bin[0:CANDS-1];
  reg [6:0] cand_plane[0:CANDS-1];
  reg [7:0] cand_lo_bin[0:CANDS-1];
  reg [7:0] cand_hi_bin[0:CANDS-1];
  reg [CANDS-1:0] cand_active;
  reg [CANDS-1:0] cand_lo_ok;
  reg [3:0] cfg_nsub;
  reg neighbours_pending;

  integer i;

  genvar g;
  generate
    for (g = 0; g < CANDS; g = g + 1) begin : g_cands
      assign det_tap_cands[GPC_CAND_W*g+:GPC_CAND_W] = {cand_plane[g], cand_bin[g], cand_point[g]};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_active        <= {CANDS{1'b0}};
      cand_lo_ok         <= {CANDS{1'b0}};
      cfg_nsub           <= 4'd0;
      neighbours_pending <= 1'b0;
      for (i = 0; i < CANDS; i = i + 1) begin
        cand_point[i]  <= 13'd0;
        cand_bin[i]    <= 7'd0;
        cand_plane[i]  <= 7'd0;
        cand_lo_bin[i] <= 8'd0;
        cand_hi_bin[i] <= 8'd0;
      end
    end else if (ctl_job_start) begin
      cfg_nsub           <= desc_nsub;
      neighbours_pending <= 1'b1;
      for (i = 0; i < CANDS; i = i + 1) begin
        if (desc_cand_src && i < GPC_PEAKS) begin
          cand_point[i] <= pk_peak_list[GPC_PEAK_W*i+GPC_PEAK_POINT_LSB+:13];
          cand_bin[i] <= pk_peak_list[GPC_PEAK_W*i+GPC_PEAK_BIN_LSB+:7];
          cand_plane[i] <= pk_peak_list[GPC_PEAK_W*i+GPC_PEAK_PLANE_LSB+:7];
          cand_active[i] <= desc_tap_on && (i < desc_cand_n) && pk_peak_list[GPC_PEAK_W*i+GPC_PEAK_VALID];
        end else begin
          cand_point[i] <= gpc_cand_table[GPC_CAND_W*i+GPC_CAND_POINT_LSB+:13];
          cand_bin[i] <= gpc_cand_table[GPC_CAND_W*i+GPC_CAND_BIN_LSB+:7];
          cand_plane[i] <= gpc_cand_table[GPC_CAND_W*i+GPC_CAND_PLANE_LSB+:7];
          cand_active[i] <= desc_tap_on && !desc_cand_src && (i < desc_cand_n);
        end
      end
    end else if (neighbours_pending) begin
      neighbours_pending <= 1'b0;
      for (i = 0; i < CANDS; i = i + 1) begin
        cand_lo_bin[i] <= {1'b0, cand_bin[i]} - {4'd0, cfg_nsub};
        cand_hi_bin[i] <= {1'b0, cand_bin[i]} + {4'd0, cfg_nsub};
        cand_lo_ok[i]  <= {1'b0, cand_bin[i]} >= {4'd0, cfg_nsub};
      end
    end
  end

  // lowest set bit
  function [5:0] first_set(input [CANDS-1:0] bits);
    integer n;
    begin
      first_set = 6'd0;
      for (n = CANDS - 1; n >= 0; n = n - 1) begin
        if (bits[n]) begin
          first_set = n[5:0];
        end
      end
    end
  endfunction

  // stage 0: point, window and shift amounts
  wire [12:0] cell_point = (in_index - in_offset) & cfg_point_mask;
  wire [12:0] cell_column = (cell_point - cfg_win_start) & cfg_point_mask;
  wire signed [6:0] cell_shift = $signed(
      {in_exp[5], in_exp}
  ) - $signed(
      {cfg_prev_exp[5], cfg_prev_exp}
  );

  reg cell_valid_0;
  reg [12:0] cell_point_0;
  reg [6:0] cell_bin_0;
  reg [6:0] cell_plane_0;
  reg [3:0] cell_pass_0;
  reg [15:0] cell_re_0;
  reg [15:0] cell_im_0;
  reg [7:0] cell_left_0;
  reg [7:0] cell_right_0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_valid_0 <= 1'b0;
    end else begin
      cell_valid_0 <= in_valid && ({1'b0, cell_column} < cfg_win_len) && (cand_active != {CANDS{1'b0}}) &&
          !ctl_job_abort;
    end
  end

  always @(posedge clk) begin
    cell_point_0 <= cell_point;
    cell_bin_0   <= in_bin;
    cell_plane_0 <= in_plane;
    cell_pass_0  <= in_pass[3:0];
    cell_re_0    <= in_re;
    cell_im_0    <= in_im;
    if (cell_shift[6]) begin
      cell_left_0  <= 8'd0;
      cell_right_0 <= (cell_shift < -7'sd17) ? 8'd17 : {1'b0, -cell_shift};
    end else begin
      cell_left_0  <= (cell_shift > 7'sd16) ? 8'd16 : {1'b0, cell_shift};
      cell_right_0 <= 8'd0;
    end
  end

  // stage 1: compare and scale
  wire [15:0] scaled_re;
  wire [15:0] scaled_im;
  wire        unused_clip_re;
  wire        unused_clip_im;

  mgn_det_shift #(
      .IN_W  (16),
      .OUT_W (16),
      .STAGED(0)
  ) u_shift_re (
      .clk         (clk),
      .value       (cell_re_0),
      .left_amount (cell_left_0),
      .right_amount(cell_right_0),
      .out_unsigned(1'b0),
      .result      (scaled_re),
      .clipped     (unused_clip_re)
  );

  mgn_det_shift #(
      .IN_W  (16),
      .OUT_W (16),
      .STAGED(0)
  ) u_shift_im (
      .clk         (clk),
      .value       (cell_im_0),
      .left_amount (cell_left_0),
      .right_amount(cell_right_0),
      .out_unsigned(1'b0),
      .result      (scaled_im),
      .clipped     (unused_clip_im)
  );

  reg             cell_valid_1;
  reg [CANDS-1:0] cell_match_1;
  reg [      3:0] cell_pass_1;
  reg [     15:0] cell_re_1;
  reg [     15:0] cell_im_1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_valid_1 <= 1'b0;
      cell_match_1 <= {CANDS{1'b0}};
    end else begin
      cell_valid_1 <= cell_valid_0 && !ctl_job_abort;
      for (i = 0; i < CANDS; i = i + 1) begin
        cell_match_1[i] <= cand_active[i] && cand_point[i] == cell_point_0 &&
            cand_bin[i] == cell_bin_0 && cand_plane[i] == cell_plane_0;
      end
    end
  end

  always @(posedge clk) begin
    cell_pass_1 <= cell_pass_0;
    cell_re_1   <= scaled_re;
    cell_im_1   <= scaled_im;
  end

  // stage 2: candidate number
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_tap_valid <= 1'b0;
      det_tap_cand  <= 6'd0;
      det_tap_pass  <= 4'd0;
      det_tap_re    <= 16'd0;
      det_tap_im    <= 16'd0;
    end else begin
      det_tap_valid <= cell_valid_1 && (cell_match_1 != {CANDS{1'b0}}) && !ctl_job_abort;
      det_tap_cand  <= first_set(cell_match_1);
      det_tap_pass  <= cell_pass_1;
      det_tap_re    <= cell_re_1;
      det_tap_im    <= cell_im_1;
    end
  end

  // final-pass statistics: centre, lower and upper cells
  reg             wb_valid_1;
  reg [CANDS-1:0] wb_ctr_1;
  reg [CANDS-1:0] wb_lo_1;
  reg [CANDS-1:0] wb_hi_1;
  reg [     31:0] wb_value_1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_1 <= 1'b0;
      wb_ctr_1   <= {CANDS{1'b0}};
      wb_lo_1    <= {CANDS{1'b0}};
      wb_hi_1    <= {CANDS{1'b0}};
      wb_value_1 <= 32'd0;
    end else begin
      wb_valid_1 <= wb_valid && wb_final && !ctl_job_abort;
      wb_value_1 <= wb_value;
      for (i = 0; i < CANDS; i = i + 1) begin
        wb_ctr_1[i] <= cand_active[i] && cand_point[i] == wb_point &&
            cand_plane[i] == wb_plane && cand_bin[i] == wb_bin;
        wb_lo_1[i] <= cand_active[i] && cand_lo_ok[i] && cand_point[i] == wb_point &&
            cand_plane[i] == wb_plane && cand_lo_bin[i] == {1'b0, wb_bin};
        wb_hi_1[i] <= cand_active[i] && cand_point[i] == wb_point &&
            cand_plane[i] == wb_plane && cand_hi_bin[i] == {1'b0, wb_bin};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_tap_ctr_valid <= 1'b0;
      det_tap_ctr_cand  <= 6'd0;
      det_tap_lo_valid  <= 1'b0;
      det_tap_lo_cand   <= 6'd0;
      det_tap_hi_valid  <= 1'b0;
      det_tap_hi_cand   <= 6'd0;
      det_tap_stat      <= 32'd0;
    end else begin
      det_tap_ctr_valid <= wb_valid_1 && (wb_ctr_1 != {CANDS{1'b0}}) && !ctl_job_abort;
      det_tap_lo_valid  <= wb_valid_1 && (wb_lo_1 != {CANDS{1'b0}}) && !ctl_job_abort;
      det_tap_hi_valid  <= wb_valid_1 && (wb_hi_1 != {CANDS{1'b0}}) && !ctl_job_abort;
      det_tap_ctr_cand  <= first_set(wb_ctr_1);
      det_tap_lo_cand   <= first_set(wb_lo_1);
      det_tap_hi_cand   <= first_set(wb_hi_1);
      det_tap_stat      <= wb_value_1;
    end
  end

  // peak values and the upper pass bits are not needed
  wire unused_inputs = ^{
    pk_peak_list[GPC_PEAK_W*7+:32],
    pk_peak_list[GPC_PEAK_W*6+:32],
    pk_peak_list[GPC_PEAK_W*5+:32],
    pk_peak_list[GPC_PEAK_W*4+:32],
    pk_peak_list[GPC_PEAK_W*3+:32],
    pk_peak_list[GPC_PEAK_W*2+:32],
    pk_peak_list[GPC_PEAK_W*1+:32],
    pk_peak_list[GPC_PEAK_W*0+:32],
    in_pass[10:4],
    unused_clip_re,
    unused_clip_im
  };

endmodule
