// Two-port RAM wrapper (one write port, one read port) with a two-cycle
// registered read. A read of the address written in the same cycle returns
// the old word. Arrays over 4096 bits map to SG13G2 two-port macros when
// MGN_SRAM_MACROS is defined, otherwise the array is built from flops.
module mgn_ram_2p #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

`ifdef MGN_SRAM_MACROS
  localparam integer FLOP_BITS_MAX = 4096;
  localparam integer USE_MACRO = (WIDTH * DEPTH > FLOP_BITS_MAX) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  // macro choice
  function integer macro_depth(input integer depth);
    begin
      if (depth >= 1024) macro_depth = 1024;
      else if (depth >= 512) macro_depth = 512;
      else if (depth >= 256) macro_depth = 256;
      else macro_depth = 64;
    end
  endfunction

  function integer macro_width(input integer width, input integer depth);
    begin
      if (depth < 256) macro_width = 32;
      else if (width > 16) macro_width = 32;
      else if (width > 8 || depth >= 512) macro_width = 16;
      else macro_width = 8;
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
      localparam integer MACRO_D = macro_depth(DEPTH);
      localparam integer MACRO_W = macro_width(WIDTH, DEPTH);
      localparam integer MACRO_AW = log2_ceil(MACRO_D);
      localparam integer ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
      localparam integer COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam integer ROW_W = (ROWS > 1) ? log2_ceil(ROWS) : 1;
      localparam integer LINE_W = COLS * MACRO_W;

      reg                        write_pend_q;
      reg  [         ADDR_W-1:0] write_addr_q;
      reg  [          WIDTH-1:0] write_data_q;
      reg                        bypass_s1;
      reg  [          WIDTH-1:0] bypass_data_s1;
      reg  [          ROW_W-1:0] rd_row_s1;

      wire [ADDR_W+MACRO_AW-1:0] wr_addr_wide;
      wire [ADDR_W+MACRO_AW-1:0] rd_addr_wide;
      wire [          ROW_W-1:0] wr_row;
      wire [          ROW_W-1:0] rd_row;
      wire [   LINE_W+WIDTH-1:0] wdata_wide;
      wire [         LINE_W-1:0] line_wdata;
      wire [    ROWS*LINE_W-1:0] line_rdata;

      // The macro has no collision handling, so every write is held one
      // cycle and a read that meets the held write takes its data instead.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_pend_q <= 1'b0;
          bypass_s1    <= 1'b0;
        end else begin
          write_pend_q <= wr_en;
          bypass_s1    <= write_pend_q && (write_addr_q == rd_addr);
        end
      end

      always @(posedge clk) begin
        write_addr_q   <= wr_addr;
        write_data_q   <= wr_data;
        bypass_data_s1 <= write_data_q;
        if (rd_en) begin
          rd_row_s1 <= rd_row;
        end
      end

      // row and column split
      assign wr_addr_wide = {{MACRO_AW{1'b0}}, write_addr_q};
      assign rd_addr_wide = {{MACRO_AW{1'b0}}, rd_addr};
      assign wr_row       = wr_addr_wide[MACRO_AW+ROW_W-1:MACRO_AW];
      assign rd_row       = rd_addr_wide[MACRO_AW+ROW_W-1:MACRO_AW];
      assign wdata_wide   = {{LINE_W{1'b0}}, write_data_q};
      assign line_wdata   = wdata_wide[LINE_W-1:0];

      genvar row, col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = row;

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          mgn_sram_2p_cell #(
              .MACRO_D (MACRO_D),
              .MACRO_W (MACRO_W),
              .MACRO_AW(MACRO_AW)
          ) u_cell (
              .clk    (clk),
              .wr_en  (write_pend_q && (wr_row == ROW_INDEX)),
              .wr_addr(wr_addr_wide[MACRO_AW-1:0]),
              .wr_data(line_wdata[col*MACRO_W+:MACRO_W]),
              .rd_en  (rd_en && (rd_row == ROW_INDEX)),
              .rd_addr(rd_addr_wide[MACRO_AW-1:0]),
              .rd_data(line_rdata[(row*COLS+col)*MACRO_W+:MACRO_W])
          );
        end
      end

      assign ram_word_s1 = bypass_s1 ? bypass_data_s1 : line_rdata[rd_row_s1*LINE_W+:WIDTH];
    end else begin : g_flop
      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] ram_word_q;

      always @(posedge clk) begin
        if (wr_en) begin
          ram_mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          ram_word_q <= ram_mem[rd_addr];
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
      ram_read_s1 <= rd_en;
    end
  end

  always @(posedge clk) begin
    if (ram_read_s1) begin
      ram_rdata_s2 <= ram_word_s1;
    end
  end

  assign rd_data = ram_rdata_s2;

endmodule
