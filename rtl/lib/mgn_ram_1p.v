// Single-port RAM wrapper with a two-cycle registered read.
// Arrays over 4096 bits map to SG13G2 macros when MGN_SRAM_MACROS is
// defined, tiled by address (rows) and by data bits (columns). Anything
// smaller, and every array in the default build, is a flop array.
module mgn_ram_1p #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 1024,
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef MGN_SRAM_MACROS
  localparam integer FLOP_BITS_MAX = 4096;
  localparam integer USE_MACRO = (WIDTH * DEPTH > FLOP_BITS_MAX) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  // macro choice
  function integer macro_depth(input integer width, input integer depth);
    begin
      if (depth >= 8192) macro_depth = (width <= 16) ? 4096 : 8192;
      else if (depth >= 4096) macro_depth = (width > 32) ? 2048 : 4096;
      else if (depth >= 2048) macro_depth = (width > 32) ? 2048 : 1024;
      else if (depth >= 1024) macro_depth = 1024;
      else if (depth >= 512) macro_depth = 512;
      else if (depth >= 256) macro_depth = 256;
      else macro_depth = 64;
    end
  endfunction

  function integer macro_width(input integer width, input integer depth);
    begin
      if (depth >= 8192) macro_width = (width <= 8) ? 8 : (width <= 16) ? 16 : 32;
      else if (depth >= 4096) macro_width = (width <= 8) ? 8 : (width <= 32) ? 16 : 64;
      else if (depth >= 2048) macro_width = (width > 32) ? 64 : (width > 16) ? 32 : 16;
      else if (depth >= 1024) macro_width = (width > 32) ? 64 : (width > 16) ? 32 : 16;
      else if (depth >= 256) macro_width = (width > 16) ? 32 : 16;
      else macro_width = 64;
    end
  endfunction

  function integer log2_ceil(input integer value);
    integer shifted;
    begin
      log2_ceil = 0;
      shifted   = value - 1;
      while (shifted > 0) begin
        log2_ceil = log2_ceil + 1;
        shifted   = shifted >> 1;
      end
    end
  endfunction

  reg              ram_read_s1;
  reg  [WIDTH-1:0] ram_rdata_s2;
  wire [WIDTH-1:0] ram_word_s1;

  generate
    if (USE_MACRO != 0) begin : g_macro
      localparam integer MACRO_D = macro_depth(WIDTH, DEPTH);
      localparam integer MACRO_W = macro_width(WIDTH, DEPTH);
      localparam integer MACRO_AW = log2_ceil(MACRO_D);
      localparam integer ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
      localparam integer COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam integer ROW_W = (ROWS > 1) ? log2_ceil(ROWS) : 1;
      localparam integer LINE_W = COLS * MACRO_W;

      wire [ADDR_W+MACRO_AW-1:0] addr_wide;
      wire [          ROW_W-1:0] row_sel;
      wire [   LINE_W+WIDTH-1:0] wdata_wide;
      wire [         LINE_W-1:0] line_wdata;
      wire [    ROWS*LINE_W-1:0] line_rdata;
      reg  [          ROW_W-1:0] row_sel_s1;

      // row and column split
      assign addr_wide  = {{MACRO_AW{1'b0}}, addr};
      assign row_sel    = addr_wide[MACRO_AW+ROW_W-1:MACRO_AW];
      assign wdata_wide = {{LINE_W{1'b0}}, wdata};
      assign line_wdata = wdata_wide[LINE_W-1:0];

      genvar row, col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = row;

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          mgn_sram_1p_cell #(
              .MACRO_D (MACRO_D),
              .MACRO_W (MACRO_W),
              .MACRO_AW(MACRO_AW)
          ) u_cell (
              .clk (clk),
              .men (en && (row_sel == ROW_INDEX)),
              .wen (we),
              .ren (~we),
              .addr(addr_wide[MACRO_AW-1:0]),
              .din (line_wdata[col*MACRO_W+:MACRO_W]),
              .dout(line_rdata[(row*COLS+col)*MACRO_W+:MACRO_W])
          );
        end
      end

      always @(posedge clk) begin
        if (en && !we) begin
          row_sel_s1 <= row_sel;
        end
      end

      assign ram_word_s1 = line_rdata[row_sel_s1*LINE_W+:WIDTH];
    end else begin : g_flop
      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] ram_word_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            ram_mem[addr] <= wdata;
          end else begin
            ram_word_q <= ram_mem[addr];
          end
        end
      end

      assign ram_word_s1 = ram_word_q;
    end
  endgenerate

  // output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_s1 <= 1'b0;
    end else begin
      ram_read_s1 <= en & ~we;
    end
  end

  always @(posedge clk) begin
    if (ram_read_s1) begin
      ram_rdata_s2 <= ram_word_s1;
    end
  end

  assign rdata = ram_rdata_s2;

endmodule
