// Wipe block store: two halves of two 2048 x 64 RAMs, fill port and read-out.
module mgn_wipe_store (
    input wire clk,
    input wire rst_n,
    input wire store_clear,
    input wire [3:0] cfg_log2n,
    input wire read_short,

    // fill side, on the half that fill_half names
    input  wire        fill_half,
    input  wire [ 1:0] fill_en,
    input  wire [ 1:0] fill_we,
    input  wire [10:0] fill_addr_0,
    input  wire [10:0] fill_addr_1,
    input  wire [63:0] fill_wdata,
    output wire [63:0] fill_rdata_0,
    output wire [63:0] fill_rdata_1,

    // read-out
    input  wire        read_start,
    input  wire        read_half,
    input  wire [ 3:0] read_shift,
    input  wire        read_halve,
    output wire        read_active,
    output wire        read_done,
    output wire        wipe_out_valid,
    output wire [15:0] wipe_out_re,
    output wire [15:0] wipe_out_im
);

  localparam integer RAM_COUNT = 4;
  localparam integer RAM_DEPTH = 2048;
  localparam integer RAM_ADDR_W = 11;
  localparam integer RAM_W = 64;

  reg                             read_active_q;
  reg                             read_half_q;
  reg  [                     3:0] read_shift_q;
  reg                             read_halve_q;
  reg  [                    12:0] read_word_q;
  reg                             read_skip_q;

  reg                             issue_valid_s1;
  reg                             issue_bank_s1;
  reg                             issue_last_s1;
  reg                             issue_valid_s2;
  reg                             issue_bank_s2;
  reg                             issue_last_s2;

  reg                             high_pending_q;
  reg                             high_last_q;
  reg  [                    31:0] high_point_q;
  reg                             out_valid_q;
  reg  [                    15:0] out_re_q;
  reg  [                    15:0] out_im_q;
  reg                             read_done_q;

  wire [                    12:0] half_words;
  wire                            read_owner;
  wire                            read_busy;
  wire                            read_issue;
  wire [                    12:0] issue_word;
  wire                            issue_last;
  wire [           RAM_COUNT-1:0] ram_en;
  wire [           RAM_COUNT-1:0] ram_we;
  wire [RAM_ADDR_W*RAM_COUNT-1:0] ram_addr;
  wire [     RAM_W*RAM_COUNT-1:0] ram_rdata;
  wire [                    63:0] read_word;
  wire [                    31:0] low_point;

  assign half_words = 13'd1 << (cfg_log2n - 4'd1 - {3'd0, read_short});

  // read schedule: one word every other cycle, the first in the take cycle
  assign read_owner = read_start ? read_half : read_half_q;
  assign read_busy  = read_start || read_active_q;
  assign read_issue = read_start || (read_active_q && !read_skip_q && (read_word_q < half_words));
  assign issue_word = read_start ? 13'd0 : read_word_q;
  assign issue_last = (issue_word == half_words - 13'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active_q <= 1'b0;
      read_skip_q   <= 1'b0;
      read_word_q   <= 13'd0;
    end else if (store_clear) begin
      read_active_q <= 1'b0;
      read_skip_q   <= 1'b0;
      read_word_q   <= 13'd0;
    end else if (read_start) begin
      read_active_q <= 1'b1;
      read_skip_q   <= 1'b1;
      read_word_q   <= 13'd1;
    end else if (read_active_q) begin
      if (read_done_q) begin
        read_active_q <= 1'b0;
      end
      if (read_skip_q) begin
        read_skip_q <= 1'b0;
      end else if (read_issue) begin
        read_skip_q <= 1'b1;
        read_word_q <= read_word_q + 13'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (read_start) begin
      read_half_q  <= read_half;
      read_shift_q <= read_shift;
      read_halve_q <= read_halve;
    end
  end

  // RAMs, index {half, bank}
  genvar ram;
  generate
    for (ram = 0; ram < RAM_COUNT; ram = ram + 1) begin : g_ram
      localparam HALF = (ram >> 1) & 1;
      localparam BANK = ram & 1;
      wire read_side = read_busy && (read_owner == HALF[0]);
      wire fill_side = !read_side && (fill_half == HALF[0]);

      assign ram_en[ram] = read_side ? (read_issue && (issue_word[0] == BANK[0])) :
          (fill_side && fill_en[BANK]);
      assign ram_we[ram] = fill_side && fill_we[BANK];
      assign ram_addr[ram*RAM_ADDR_W+:RAM_ADDR_W] = read_side ? issue_word[RAM_ADDR_W:1] :
          (BANK == 0 ? fill_addr_0 : fill_addr_1);

      mgn_ram_1p #(
          .WIDTH (RAM_W),
          .DEPTH (RAM_DEPTH),
          .ADDR_W(RAM_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (ram_en[ram]),
          .we   (ram_we[ram]),
          .addr (ram_addr[ram*RAM_ADDR_W+:RAM_ADDR_W]),
          .wdata(fill_wdata),
          .rdata(ram_rdata[ram*RAM_W+:RAM_W])
      );
    end
  endgenerate

  assign fill_rdata_0 = ram_rdata[{fill_half, 1'b0}*RAM_W+:RAM_W];
  assign fill_rdata_1 = ram_rdata[{fill_half, 1'b1}*RAM_W+:RAM_W];

  // read pipeline, RAM word valid two cycles after the issue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_s1 <= 1'b0;
      issue_valid_s2 <= 1'b0;
    end else begin
      issue_valid_s1 <= read_issue && !store_clear;
      issue_valid_s2 <= issue_valid_s1 && !store_clear;
    end
  end

  always @(posedge clk) begin
    issue_bank_s1 <= issue_word[0];
    issue_last_s1 <= issue_last;
    issue_bank_s2 <= issue_bank_s1;
    issue_last_s2 <= issue_last_s1;
  end

  assign read_word = ram_rdata[{read_half_q, issue_bank_s2}*RAM_W+:RAM_W];
  assign low_point = read_word[31:0];

  // one part shifted left, or halved with round half up
  function [15:0] normalized(input [15:0] part, input [3:0] shift, input halve);
    begin
      normalized = halve ? {part[15], part[15:1]} + {15'd0, part[0]} : part << shift;
    end
  endfunction

  // output, two points per word, shifted by the block's normalization
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q    <= 1'b0;
      high_pending_q <= 1'b0;
      read_done_q    <= 1'b0;
    end else if (store_clear) begin
      out_valid_q    <= 1'b0;
      high_pending_q <= 1'b0;
      read_done_q    <= 1'b0;
    end else begin
      out_valid_q    <= issue_valid_s2 || high_pending_q;
      high_pending_q <= issue_valid_s2;
      read_done_q    <= high_pending_q && high_last_q;
    end
  end

  always @(posedge clk) begin
    if (issue_valid_s2) begin
      out_re_q     <= normalized(low_point[15:0], read_shift_q, read_halve_q);
      out_im_q     <= normalized(low_point[31:16], read_shift_q, read_halve_q);
      high_point_q <= read_word[63:32];
      high_last_q  <= issue_last_s2;
    end else if (high_pending_q) begin
      out_re_q <= normalized(high_point_q[15:0], read_shift_q, read_halve_q);
      out_im_q <= normalized(high_point_q[31:16], read_shift_q, read_halve_q);
    end
  end

  assign read_active = read_active_q;
  assign read_done = read_done_q;
  assign wipe_out_valid = out_valid_q;
  assign wipe_out_re = out_re_q;
  assign wipe_out_im = out_im_q;

endmodule
