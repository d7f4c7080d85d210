// Code and signal spectrum stores with the inverse frame input. Forward
// frames write at the natural index while the frame maximum is gathered.
// An inverse frame reads the signal half rotated and normalized, reads the
// conjugated code spectrum in order, and multiplies the two.
module mgn_fft_store (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire        [ 3:0] log2n,
    // frame takes
    input  wire               take_valid,
    input  wire        [ 1:0] take_kind,
    input  wire               take_half,
    // forward and code frame output
    input  wire               wr_valid,
    input  wire               wr_code,
    input  wire               wr_half,
    input  wire        [12:0] wr_pos,
    input  wire        [ 1:0] wr_id,
    input  wire        [ 7:0] wr_exp,
    input  wire signed [15:0] wr_re,
    input  wire signed [15:0] wr_im,
    // inverse frame issue
    input  wire               inv_issue,
    input  wire               inv_half,
    input  wire        [12:0] inv_rot,
    input  wire        [ 1:0] inv_id,
    // product stream
    output wire               prod_valid,
    output wire        [12:0] prod_pos,
    output wire        [ 1:0] prod_id,
    output wire signed [15:0] prod_re,
    output wire signed [15:0] prod_im,
    output wire               prod_sat,
    // state
    output reg         [ 1:0] half_ready,
    output reg                code_ready,
    output reg         [ 7:0] half_exp0,
    output reg         [ 7:0] half_exp1,
    output reg         [ 7:0] code_exp,
    output reg         [ 7:0] last_exp,
    output reg         [ 3:0] last_shift,
    output reg                conj_sat,
    output reg         [ 1:0] conj_sat_id
);

  `include "mgn_defs.vh"

  localparam integer AW = MGN_POINT_W;
  localparam integer WORD_W = 32;
  localparam integer READ_LINE = 5;

  wire [AW-1:0] point_mask = (13'd1 << log2n) - 1'b1;

  function [AW-1:0] reverse_bits(input [AW-1:0] value, input [3:0] bits);
    integer bit_index;
    reg [AW-1:0] mirrored;
    begin
      for (bit_index = 0; bit_index < AW; bit_index = bit_index + 1) begin
        mirrored[bit_index] = value[AW-1-bit_index];
      end
      reverse_bits = mirrored >> (4'd13 - bits);
    end
  endfunction

  reg  [       3:0] half_shift0;
  reg  [       3:0] half_shift1;

  // write request
  reg               write_s1;
  reg               write_code_s1;
  reg               write_half_s1;
  reg               write_last_s1;
  reg  [    AW-1:0] write_addr_s1;
  reg  [WORD_W-1:0] write_word_s1;
  reg  [       7:0] write_exp_s1;

  wire              conj_clamp = wr_im == 16'sh8000;
  wire [      15:0] conj_im = conj_clamp ? 16'h7fff : -wr_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s1 <= 1'b0;
      conj_sat <= 1'b0;
    end else begin
      write_s1 <= wr_valid & ~clear;
      conj_sat <= wr_valid & ~clear & wr_code & conj_clamp;
    end
  end

  always @(posedge clk) begin
    write_code_s1 <= wr_code;
    write_half_s1 <= wr_half;
    write_last_s1 <= wr_pos == point_mask;
    write_addr_s1 <= reverse_bits(wr_pos, log2n);
    write_word_s1 <= wr_code ? {conj_im, wr_re} : {wr_im, wr_re};
    write_exp_s1  <= wr_exp;
    conj_sat_id   <= wr_id;
  end

  // frame maximum
  wire [14:0] magnitude_re = write_word_s1[14:0] ^ {15{write_word_s1[15]}};
  wire [14:0] magnitude_im = write_word_s1[30:16] ^ {15{write_word_s1[31]}};
  reg  [14:0] frame_or;
  wire [14:0] frame_or_next = frame_or | magnitude_re | magnitude_im;

  function [3:0] leading_zeros(input [14:0] value);
    integer bit_index;
    reg found;
    begin
      leading_zeros = 4'd15;
      found = 1'b0;
      for (bit_index = 14; bit_index >= 0; bit_index = bit_index - 1) begin
        if (!found && value[bit_index]) begin
          leading_zeros = 4'd14 - bit_index[3:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  wire [3:0] frame_shift = leading_zeros(frame_or_next);
  wire write_signal_s1 = write_s1 & ~write_code_s1;
  wire write_code_word_s1 = write_s1 & write_code_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_or    <= 15'd0;
      half_ready  <= 2'b00;
      code_ready  <= 1'b0;
      half_exp0   <= 8'd0;
      half_exp1   <= 8'd0;
      half_shift0 <= 4'd0;
      half_shift1 <= 4'd0;
      code_exp    <= 8'd0;
      last_exp    <= 8'd0;
      last_shift  <= 4'd0;
    end else if (clear) begin
      frame_or   <= 15'd0;
      half_ready <= 2'b00;
      code_ready <= 1'b0;
    end else begin
      if (take_valid && take_kind == MGN_FRAME_CODE) code_ready <= 1'b0;
      if (take_valid && take_kind == MGN_FRAME_FWD) half_ready[take_half] <= 1'b0;

      if (write_signal_s1) frame_or <= write_last_s1 ? 15'd0 : frame_or_next;

      if (write_signal_s1 && write_last_s1) begin
        half_ready[write_half_s1] <= 1'b1;
        last_shift <= frame_shift;
        last_exp <= write_exp_s1 - {4'd0, frame_shift};
        if (write_half_s1) begin
          half_shift1 <= frame_shift;
          half_exp1   <= write_exp_s1 - {4'd0, frame_shift};
        end else begin
          half_shift0 <= frame_shift;
          half_exp0   <= write_exp_s1 - {4'd0, frame_shift};
        end
      end

      if (write_code_word_s1 && write_last_s1) begin
        code_ready <= 1'b1;
        code_exp   <= write_exp_s1;
      end
    end
  end

  // read counter
  reg          read_active;
  reg [AW-1:0] read_index;
  reg [AW-1:0] read_rot;
  reg          read_half;
  reg [   1:0] read_id;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_index  <= {AW{1'b0}};
      read_rot    <= {AW{1'b0}};
      read_half   <= 1'b0;
      read_id     <= 2'd0;
    end else if (clear) begin
      read_active <= 1'b0;
    end else if (inv_issue) begin
      read_active <= 1'b1;
      read_index  <= {AW{1'b0}};
      read_rot    <= inv_rot;
      read_half   <= inv_half;
      read_id     <= inv_id;
    end else if (read_active) begin
      read_index <= read_index + 1'b1;
      if (read_index == point_mask) read_active <= 1'b0;
    end
  end

  wire [AW-1:0] signal_read_addr = (read_index + read_rot) & point_mask;

  // memories
  wire [WORD_W-1:0] code_rdata;
  wire [WORD_W-1:0] half0_rdata;
  wire [WORD_W-1:0] half1_rdata;
  wire half0_write = write_signal_s1 & ~write_half_s1;
  wire half1_write = write_signal_s1 & write_half_s1;
  wire half0_read = read_active & ~read_half;
  wire half1_read = read_active & read_half;

  mgn_ram_1p #(
      .WIDTH (WORD_W),
      .DEPTH (MGN_NMAX),
      .ADDR_W(AW)
  ) u_code (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (write_code_word_s1 | read_active),
      .we   (write_code_word_s1),
      .addr (write_code_word_s1 ? write_addr_s1 : read_index),
      .wdata(write_word_s1),
      .rdata(code_rdata)
  );

  mgn_ram_1p #(
      .WIDTH (WORD_W),
      .DEPTH (MGN_NMAX),
      .ADDR_W(AW)
  ) u_half0 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (half0_write | half0_read),
      .we   (half0_write),
      .addr (half0_write ? write_addr_s1 : signal_read_addr),
      .wdata(write_word_s1),
      .rdata(half0_rdata)
  );

  mgn_ram_1p #(
      .WIDTH (WORD_W),
      .DEPTH (MGN_NMAX),
      .ADDR_W(AW)
  ) u_half1 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (half1_write | half1_read),
      .we   (half1_write),
      .addr (half1_write ? write_addr_s1 : signal_read_addr),
      .wdata(write_word_s1),
      .rdata(half1_rdata)
  );

  // frame control beside the read data
  reg     [READ_LINE-1:0] line_valid;
  reg     [       AW-1:0] line_pos   [0:READ_LINE-1];
  reg     [          1:0] line_id    [0:READ_LINE-1];
  reg     [READ_LINE-1:0] line_half;
  integer                 lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) line_valid <= {READ_LINE{1'b0}};
    else if (clear) line_valid <= {READ_LINE{1'b0}};
    else line_valid <= {line_valid[READ_LINE-2:0], read_active};
  end

  always @(posedge clk) begin
    line_pos[0]  <= read_index;
    line_id[0]   <= read_id;
    line_half[0] <= read_half;
    for (lane = 1; lane < READ_LINE; lane = lane + 1) begin
      line_pos[lane]  <= line_pos[lane-1];
      line_id[lane]   <= line_id[lane-1];
      line_half[lane] <= line_half[lane-1];
    end
  end

  // normalization
  wire [WORD_W-1:0] signal_word = line_half[1] ? half1_rdata : half0_rdata;
  wire [3:0] signal_shift = line_half[1] ? half_shift1 : half_shift0;
  reg signed [15:0] signal_re_s3;
  reg signed [15:0] signal_im_s3;
  reg signed [15:0] code_re_s3;
  reg signed [15:0] code_im_s3;
  wire product_clamp;

  always @(posedge clk) begin
    signal_re_s3 <= signal_word[15:0] << signal_shift;
    signal_im_s3 <= signal_word[31:16] << signal_shift;
    code_re_s3   <= code_rdata[15:0];
    code_im_s3   <= code_rdata[31:16];
  end

  mgn_fft_cmul u_product (
      .clk   (clk),
      .a_re  (signal_re_s3),
      .a_im  (signal_im_s3),
      .b_re  (code_re_s3),
      .b_im  (code_im_s3),
      .bypass(1'b0),
      .y_re  (prod_re),
      .y_im  (prod_im),
      .y_sat (product_clamp)
  );

  assign prod_valid = line_valid[READ_LINE-1];
  assign prod_pos = line_pos[READ_LINE-1];
  assign prod_id = line_id[READ_LINE-1];
  assign prod_sat = product_clamp & prod_valid;

endmodule
