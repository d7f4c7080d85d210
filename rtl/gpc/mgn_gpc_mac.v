// Lag products of the candidate outputs. For each output taken from the tap
// FIFO, one complex multiply-accumulate per lag adds y(p) x conj(y(p - m))
// into the lag sum, and then the output goes into its candidate's history.
// The lag sums sit in a single-port RAM, so reads go on even cycles and the
// writes, five cycles later, on odd ones. At job start we clear both RAMs.
module mgn_gpc_mac (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // job settings
    input wire       clear_start,
    input wire       cfg_nh,
    input wire [4:0] cfg_m,
    input wire       cfg_len20,
    input wire [3:0] cfg_lag_shift,

    // tap outputs
    input  wire        in_valid,
    output wire        in_ready,
    input  wire [41:0] in_data,

    // lag sum RAM
    output reg         lag_en,
    output reg         lag_we,
    output reg  [10:0] lag_addr,
    output reg  [63:0] lag_wdata,
    input  wire [63:0] lag_rdata,

    output wire busy,
    output reg  lag_sat
);

  `include "mgn_gpc_defs.vh"

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CLEAR = 3'd1;
  localparam [2:0] ST_SETUP = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [2:0] ST_STORE = 3'd4;

  localparam [4:0] NH_LAGS = GPC_NH_LAGS[4:0];
  localparam [4:0] NH_HIST = GPC_NH_HIST[4:0];

  reg [2:0] state;
  reg [11:0] clear_count;
  reg slot_phase;

  // entry
  reg [5:0] entry_cand;
  reg [15:0] entry_re;
  reg [15:0] entry_im;
  reg [4:0] entry_slot;
  reg [4:0] entry_residue;
  reg [4:0] lag_index;
  reg [4:0] lag_last;
  reg [4:0] hist_slot;
  reg [10:0] lag_base;
  reg [5:0] last_cand;
  reg [4:0] nh_slot[0:GPC_NH_CANDS-1];

  wire [5:0] in_cand = in_data[41:36];
  wire [3:0] in_pass = in_data[35:32];

  // multiply-accumulate pipeline
  reg [2:0] pipe_valid;
  reg [10:0] pipe_addr[0:2];
  reg [15:0] pipe_re[0:1];
  reg [15:0] pipe_im[0:1];
  reg mul_valid;
  reg [10:0] mul_addr;
  reg signed [31:0] mul_rr;
  reg signed [31:0] mul_ii;
  reg signed [31:0] mul_ir;
  reg signed [31:0] mul_ri;
  reg signed [31:0] mul_sum_re;
  reg signed [31:0] mul_sum_im;
  reg term_valid;
  reg [10:0] term_addr;
  reg signed [33:0] term_re;
  reg signed [33:0] term_im;
  reg signed [31:0] term_sum_re;
  reg signed [31:0] term_sum_im;
  reg write_valid;
  reg [10:0] write_addr;
  reg [63:0] write_data;

  wire pipe_busy = (pipe_valid != 3'd0) || mul_valid || term_valid || write_valid;
  wire same_cand_wait = (in_cand == last_cand) && (state != ST_IDLE || pipe_busy);
  wire take_entry = (state == ST_IDLE) && in_valid && !same_cand_wait && !flush;
  wire issue_read = (state == ST_RUN) && !slot_phase && !flush;

  assign in_ready = take_entry;
  assign busy = (state != ST_IDLE) || pipe_busy;

  // history RAM
  wire        hist_en = (state == ST_CLEAR && !clear_count[11] && clear_count[10] == 1'b0) ||
      (state == ST_STORE) || issue_read;
  wire hist_we = (state == ST_CLEAR) || (state == ST_STORE);
  reg [9:0] hist_addr;
  reg [31:0] hist_wdata;
  wire [31:0] hist_rdata;

  always @(*) begin
    if (state == ST_CLEAR) begin
      hist_addr  = clear_count[9:0];
      hist_wdata = 32'd0;
    end else if (state == ST_STORE) begin
      hist_addr  = cfg_nh ? {3'd0, entry_cand[1:0], entry_slot} : {entry_cand, entry_slot[3:0]};
      hist_wdata = {entry_im, entry_re};
    end else begin
      hist_addr  = cfg_nh ? {3'd0, entry_cand[1:0], hist_slot} : {entry_cand, hist_slot[3:0]};
      hist_wdata = 32'd0;
    end
  end

  mgn_ram_1p #(
      .WIDTH (32),
      .DEPTH (GPC_HIST_DEPTH),
      .ADDR_W(GPC_HIST_ADDR_W)
  ) u_hist (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (hist_en),
      .we   (hist_we),
      .addr (hist_addr),
      .wdata(hist_wdata),
      .rdata(hist_rdata)
  );

  // entry sequencing
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      clear_count   <= 12'd0;
      slot_phase    <= 1'b0;
      entry_cand    <= 6'd0;
      entry_re      <= 16'd0;
      entry_im      <= 16'd0;
      entry_slot    <= 5'd0;
      entry_residue <= 5'd0;
      lag_index     <= 5'd0;
      lag_last      <= 5'd0;
      hist_slot     <= 5'd0;
      lag_base      <= 11'd0;
      last_cand     <= 6'd0;
      for (c = 0; c < GPC_NH_CANDS; c = c + 1) begin
        nh_slot[c] <= 5'd0;
      end
    end else begin
      slot_phase <= ~slot_phase;
      if (flush) begin
        state <= ST_IDLE;
      end else if (clear_start) begin
        state       <= ST_CLEAR;
        clear_count <= 12'd0;
        last_cand   <= 6'd0;
        for (c = 0; c < GPC_NH_CANDS; c = c + 1) begin
          nh_slot[c] <= 5'd0;
        end
      end else begin
        case (state)
          ST_CLEAR: begin
            clear_count <= clear_count + 12'd1;
            if (clear_count == GPC_LAG_DEPTH[11:0] - 12'd1) begin
              state <= ST_IDLE;
            end
          end
          ST_IDLE: begin
            if (take_entry) begin
              entry_cand <= in_cand;
              entry_re   <= in_data[15:0];
              entry_im   <= in_data[31:16];
              last_cand  <= in_cand;
              if (cfg_nh) begin
                entry_slot <= nh_slot[in_cand[1:0]];
                if (!cfg_len20 && nh_slot[in_cand[1:0]] >= 5'd10) begin
                  entry_residue <= nh_slot[in_cand[1:0]] - 5'd10;
                end else begin
                  entry_residue <= nh_slot[in_cand[1:0]];
                end
                if (nh_slot[in_cand[1:0]] == NH_HIST - 5'd1) begin
                  nh_slot[in_cand[1:0]] <= 5'd0;
                end else begin
                  nh_slot[in_cand[1:0]] <= nh_slot[in_cand[1:0]] + 5'd1;
                end
              end else begin
                entry_slot    <= {1'b0, in_pass};
                entry_residue <= 5'd0;
              end
              state <= ST_SETUP;
            end
          end
          ST_SETUP: begin
            // lag m reads history slot (p - m), starting at m = 1
            lag_index <= 5'd1;
            lag_last  <= cfg_nh ? NH_LAGS : cfg_m;
            if (cfg_nh) begin
              hist_slot <= (entry_slot == 5'd0) ? NH_HIST - 5'd1 : entry_slot - 5'd1;
              lag_base  <= nh_base(entry_cand[1:0], entry_residue);
            end else begin
              hist_slot <= {1'b0, entry_slot[3:0] - 4'd1};
              lag_base  <= {1'b0, entry_cand, 4'd0};
            end
            state <= ST_RUN;
          end
          ST_RUN: begin
            if (issue_read) begin
              lag_index <= lag_index + 5'd1;
              if (cfg_nh) begin
                hist_slot <= (hist_slot == 5'd0) ? NH_HIST - 5'd1 : hist_slot - 5'd1;
              end else begin
                hist_slot <= {1'b0, hist_slot[3:0] - 4'd1};
              end
              if (lag_index == lag_last) begin
                state <= ST_STORE;
              end
            end
          end
          // y(p) goes into the history only after the lag-16 read of the slot it replaces
          ST_STORE: begin
            state <= ST_IDLE;
          end
          default: state <= ST_IDLE;
        endcase
      end
    end
  end

  // (cand x 20 + residue) x 19
  function [10:0] nh_base(input [1:0] cand, input [4:0] residue);
    reg [10:0] row;
    begin
      row     = ({9'd0, cand} << 4) + ({9'd0, cand} << 2) + {6'd0, residue};
      nh_base = (row << 4) + (row << 1) + row;
    end
  endfunction

  wire [10:0] read_addr = lag_base + {6'd0, lag_index} - 11'd1;

  // read, two cycles to data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= 3'd0;
    end else if (flush) begin
      pipe_valid <= 3'd0;
    end else begin
      pipe_valid <= {pipe_valid[1:0], issue_read};
    end
  end

  always @(posedge clk) begin
    pipe_addr[0] <= read_addr;
    pipe_addr[1] <= pipe_addr[0];
    pipe_addr[2] <= pipe_addr[1];
    pipe_re[0]   <= entry_re;
    pipe_im[0]   <= entry_im;
    pipe_re[1]   <= pipe_re[0];
    pipe_im[1]   <= pipe_im[0];
  end

  // products
  wire signed [15:0] hist_re = hist_rdata[15:0];
  wire signed [15:0] hist_im = hist_rdata[31:16];
  wire signed [15:0] out_re = pipe_re[1];
  wire signed [15:0] out_im = pipe_im[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid <= 1'b0;
    end else begin
      mul_valid <= pipe_valid[1] && !flush;
    end
  end

  always @(posedge clk) begin
    mul_addr   <= pipe_addr[1];
    mul_rr     <= out_re * hist_re;
    mul_ii     <= out_im * hist_im;
    mul_ir     <= out_im * hist_re;
    mul_ri     <= out_re * hist_im;
    mul_sum_re <= lag_rdata[31:0];
    mul_sum_im <= lag_rdata[63:32];
  end

  // term: y x conj(h), rounded by 2^-G
  wire signed [33:0] round_bias = (cfg_lag_shift == 4'd0) ? 34'sd0 : (34'sd1 <<< (cfg_lag_shift - 4'd1));
  wire signed [33:0] product_re = {{2{mul_rr[31]}}, mul_rr} + {{2{mul_ii[31]}}, mul_ii} + round_bias;
  wire signed [33:0] product_im = {{2{mul_ir[31]}}, mul_ir} - {{2{mul_ri[31]}}, mul_ri} + round_bias;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= mul_valid && !flush;
    end
  end

  always @(posedge clk) begin
    term_addr   <= mul_addr;
    term_re     <= product_re >>> cfg_lag_shift;
    term_im     <= product_im >>> cfg_lag_shift;
    term_sum_re <= mul_sum_re;
    term_sum_im <= mul_sum_im;
  end

  // accumulate and clip
  wire signed [34:0] sum_re = {{3{term_sum_re[31]}}, term_sum_re} + {term_re[33], term_re};
  wire signed [34:0] sum_im = {{3{term_sum_im[31]}}, term_sum_im} + {term_im[33], term_im};
  wire re_high = !sum_re[34] && (sum_re[33:31] != 3'b000);
  wire re_low = sum_re[34] && (sum_re[33:31] != 3'b111);
  wire im_high = !sum_im[34] && (sum_im[33:31] != 3'b000);
  wire im_low = sum_im[34] && (sum_im[33:31] != 3'b111);
  wire [31:0] clip_re = re_high ? 32'h7FFF_FFFF : re_low ? 32'h8000_0000 : sum_re[31:0];
  wire [31:0] clip_im = im_high ? 32'h7FFF_FFFF : im_low ? 32'h8000_0000 : sum_im[31:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      lag_sat     <= 1'b0;
    end else begin
      write_valid <= term_valid && !flush;
      if (clear_start) begin
        lag_sat <= 1'b0;
      end else if (term_valid && (re_high || re_low || im_high || im_low)) begin
        lag_sat <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    write_addr <= term_addr;
    write_data <= {clip_im, clip_re};
  end

  // lag RAM port: clear, write-back on odd cycles, reads on even ones
  always @(*) begin
    lag_en    = 1'b0;
    lag_we    = 1'b0;
    lag_addr  = read_addr;
    lag_wdata = write_data;
    if (state == ST_CLEAR) begin
      lag_en    = 1'b1;
      lag_we    = 1'b1;
      lag_addr  = clear_count[10:0];
      lag_wdata = 64'd0;
    end else if (write_valid) begin
      lag_en   = 1'b1;
      lag_we   = 1'b1;
      lag_addr = write_addr;
    end else if (issue_read) begin
      lag_en = 1'b1;
    end
  end

  wire unused_pipe = ^{pipe_addr[2], pipe_valid[2]};

endmodule
