// Register window of the grid and the job counters behind it: frames,
// last frame tag, passes done and saturations. A write of CELL_ADDR while the
// grid is idle starts a debug read of one store word, and the write is
// acknowledged only once the scan has returned that word.
module mgn_det_regs (
    input wire clk,
    input wire rst_n,

    // register bus
    input  wire        ctl_rb_req,
    input  wire        ctl_rb_write,
    input  wire [11:0] ctl_rb_addr,
    input  wire [31:0] ctl_rb_wdata,
    output reg         det_rb_ack,
    output reg  [31:0] det_rb_rdata,
    output reg         det_rb_err,

    // job state
    input wire ctl_job_start,
    input wire det_idle,
    input wire status_accum,
    input wire status_dump,
    input wire status_zone,

    // updated cells
    input wire        cell_eof,
    input wire [ 6:0] cell_bin,
    input wire [ 6:0] cell_plane,
    input wire [10:0] cell_pass,
    input wire        cell_pass_end,
    input wire [ 1:0] cell_sat_count,
    input wire [ 6:0] cfg_planes,
    input wire [ 7:0] cfg_bins,

    // counters
    output reg [15:0] det_passes_done,
    output reg [31:0] det_sat_count,

    // debug read of one store word
    output wire        debug_start,
    input  wire        debug_done,
    input  wire [31:0] debug_sum_re,
    input  wire [31:0] debug_sum_im,
    input  wire [31:0] debug_prev
);

  localparam [11:0] ADDR_STATUS = 12'h000;
  localparam [11:0] ADDR_LAST_FRAME = 12'h004;
  localparam [11:0] ADDR_PASSES_DONE = 12'h008;
  localparam [11:0] ADDR_SAT_COUNT = 12'h00C;
  localparam [11:0] ADDR_FRAMES = 12'h010;
  localparam [11:0] ADDR_CELL_ADDR = 12'h014;
  localparam [11:0] ADDR_CELL_RE = 12'h018;
  localparam [11:0] ADDR_CELL_IM = 12'h01C;
  localparam [11:0] ADDR_CELL_PREV = 12'h020;

  // job counters
  reg [31:0] frames_q;
  reg [31:0] last_frame_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q        <= 32'd0;
      last_frame_q    <= 32'd0;
      det_passes_done <= 16'd0;
      det_sat_count   <= 32'd0;
    end else if (ctl_job_start) begin
      frames_q        <= 32'd0;
      last_frame_q    <= 32'd0;
      det_passes_done <= 16'd0;
      det_sat_count   <= 32'd0;
    end else begin
      if (cell_eof) begin
        frames_q     <= frames_q + 32'd1;
        last_frame_q <= {1'b0, cell_bin, 1'b0, cell_plane, 5'd0, cell_pass};
        if (cell_pass_end && cell_plane == cfg_planes - 7'd1 &&
            {1'b0, cell_bin} == cfg_bins - 8'd1) begin
          det_passes_done <= det_passes_done + 16'd1;
        end
      end
      if (cell_sat_count != 2'd0) begin
        if (det_sat_count > 32'hFFFF_FFFD) begin
          det_sat_count <= 32'hFFFF_FFFF;
        end else begin
          det_sat_count <= det_sat_count + {30'd0, cell_sat_count};
        end
      end
    end
  end

  // register window
  reg         cell_valid_q;
  reg  [14:0] cell_addr_q;
  reg         debug_wait;
  reg  [31:0] cell_re_q;
  reg  [31:0] cell_im_q;
  reg  [31:0] cell_prev_q;

  wire        cell_write = ctl_rb_req && ctl_rb_write && ctl_rb_addr == ADDR_CELL_ADDR;
  assign debug_start = cell_write && det_idle && !ctl_job_start;

  wire [31:0] status_word = {
    26'd0, cell_valid_q, det_sat_count != 32'd0, status_zone, status_dump, status_accum, det_idle
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_rb_ack   <= 1'b0;
      det_rb_rdata <= 32'd0;
      det_rb_err   <= 1'b0;
      debug_wait   <= 1'b0;
      cell_addr_q  <= 15'd0;
      cell_valid_q <= 1'b0;
      cell_re_q    <= 32'd0;
      cell_im_q    <= 32'd0;
      cell_prev_q  <= 32'd0;
    end else begin
      det_rb_ack   <= 1'b0;
      det_rb_rdata <= 32'd0;
      det_rb_err   <= 1'b0;
      if (ctl_job_start) begin
        cell_valid_q <= 1'b0;
      end
      if (debug_done && debug_wait) begin
        debug_wait   <= 1'b0;
        cell_re_q    <= debug_sum_re;
        cell_im_q    <= debug_sum_im;
        cell_prev_q  <= debug_prev;
        cell_valid_q <= 1'b1;
        det_rb_ack   <= 1'b1;
      end
      if (ctl_rb_req) begin
        if (ctl_rb_write) begin
          if (ctl_rb_addr == ADDR_CELL_ADDR) begin
            cell_addr_q  <= ctl_rb_wdata[14:0];
            cell_valid_q <= 1'b0;
            if (debug_start) begin
              debug_wait <= 1'b1;
            end else begin
              det_rb_ack <= 1'b1;
            end
          end else begin
            det_rb_ack <= 1'b1;
            det_rb_err <= 1'b1;
          end
        end else begin
          det_rb_ack <= 1'b1;
          case (ctl_rb_addr)
            ADDR_STATUS:      det_rb_rdata <= status_word;
            ADDR_LAST_FRAME:  det_rb_rdata <= last_frame_q;
            ADDR_PASSES_DONE: det_rb_rdata <= {16'd0, det_passes_done};
            ADDR_SAT_COUNT:   det_rb_rdata <= det_sat_count;
            ADDR_FRAMES:      det_rb_rdata <= frames_q;
            ADDR_CELL_ADDR:   det_rb_rdata <= {17'd0, cell_addr_q};
            ADDR_CELL_RE:     det_rb_rdata <= cell_re_q;
            ADDR_CELL_IM:     det_rb_rdata <= cell_im_q;
            ADDR_CELL_PREV:   det_rb_rdata <= cell_prev_q;
            default:          det_rb_err <= 1'b1;
          endcase
        end
      end
    end
  end

  wire unused_wdata = ^ctl_rb_wdata[31:15];

endmodule
