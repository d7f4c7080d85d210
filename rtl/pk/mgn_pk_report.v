// Report words and register window of the peak search. The words are
// captured when the PSNR is done and held until the next job start, and the
// register window reads any of them through RPT_IDX.
module mgn_pk_report (
    input wire clk,
    input wire rst_n,

    // register bus
    input  wire        ctl_rb_req,
    input  wire        ctl_rb_write,
    input  wire [11:0] ctl_rb_addr,
    input  wire [31:0] ctl_rb_wdata,
    output reg         pk_rb_ack,
    output reg  [31:0] pk_rb_rdata,
    output reg         pk_rb_err,

    // job
    input wire ctl_job_start,
    input wire ctl_job_abort,
    input wire pk_idle,
    input wire capture,

    // results
    input wire         decision,
    input wire [ 31:0] fft_sat_count,
    input wire [ 31:0] det_sat_count,
    input wire [ 47:0] ref_tick,
    input wire [ 15:0] det_passes_done,
    input wire [ 15:0] psnr_value,
    input wire [  3:0] peak_count,
    input wire [ 15:0] noise_cells,
    input wire [ 47:0] noise_sum,
    input wire [ 79:0] noise_sumsq,
    input wire [479:0] peak_entries,
    input wire [103:0] peak_ref_points,
    input wire [255:0] peak_carriers,

    // report
    output reg         pk_done,
    input  wire [ 4:0] ctl_rpt_idx,
    output reg  [63:0] pk_rpt_word
);

  localparam integer PEAKS = 8;
  localparam integer ENTRY_W = 60;

  localparam [11:0] ADDR_STATUS = 12'h000;
  localparam [11:0] ADDR_PSNR = 12'h004;
  localparam [11:0] ADDR_PEAKS = 12'h008;
  localparam [11:0] ADDR_RPT_IDX = 12'h00C;
  localparam [11:0] ADDR_RPT_LO = 12'h010;
  localparam [11:0] ADDR_RPT_HI = 12'h014;

  reg result_valid;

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
      end else if (capture && !ctl_job_abort) begin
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
              peak_ref_points[13*index+:13],
              peak_entries[ENTRY_W*index+:32]
            };
            rpt_carrier[index] <= peak_carriers[32*index+:32];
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

  wire unused_wdata = ^ctl_rb_wdata[31:5];

endmodule
