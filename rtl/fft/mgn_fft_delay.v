// Feedback delay line of exactly DEPTH cycles, running every cycle
module mgn_fft_delay #(
    parameter integer DEPTH = 4,
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  localparam integer MACRO_MIN = 512;
  localparam integer TWO_PORT_DEPTH = 256;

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

  generate
    if (DEPTH >= MACRO_MIN) begin : g_single_port
      // Two samples a word. Even cycles read, odd cycles write. The word
      // written at odd cycle t is read at t + DEPTH - 3 and comes back two
      // cycles later, low half first, so the loop is exactly DEPTH.
      localparam integer WORDS = DEPTH / 2;
      localparam integer WORD_AW = log2_ceil(WORDS);

      reg                write_phase;
      reg  [WORD_AW-1:0] write_addr;
      reg  [  WIDTH-1:0] pair_low;
      wire [2*WIDTH-1:0] ram_rdata;
      wire [WORD_AW-1:0] read_addr = write_addr + 1'b1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_phase <= 1'b0;
          write_addr  <= {WORD_AW{1'b0}};
        end else begin
          write_phase <= ~write_phase;
          if (write_phase) write_addr <= write_addr + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!write_phase) pair_low <= in_data;
      end

      mgn_ram_1p #(
          .WIDTH (2 * WIDTH),
          .DEPTH (WORDS),
          .ADDR_W(WORD_AW)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (1'b1),
          .we   (write_phase),
          .addr (write_phase ? write_addr : read_addr),
          .wdata({in_data, pair_low}),
          .rdata(ram_rdata)
      );

      assign out_data = write_phase ? ram_rdata[2*WIDTH-1:WIDTH] : ram_rdata[WIDTH-1:0];

    end else if (DEPTH == TWO_PORT_DEPTH) begin : g_two_port
      localparam integer AW = log2_ceil(DEPTH);

      reg  [AW-1:0] write_addr;
      wire [AW-1:0] read_addr = write_addr + {{(AW - 2) {1'b0}}, 2'd2};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) write_addr <= {AW{1'b0}};
        else write_addr <= write_addr + 1'b1;
      end

      mgn_ram_2p #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(AW)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (1'b1),
          .wr_addr(write_addr),
          .wr_data(in_data),
          .rd_en  (1'b1),
          .rd_addr(read_addr),
          .rd_data(out_data)
      );

    end else begin : g_flops
      reg [WIDTH-1:0] line[0:DEPTH-1];
      integer index;

      always @(posedge clk) begin
        line[0] <= in_data;
        for (index = 1; index < DEPTH; index = index + 1) line[index] <= line[index-1];
      end

      assign out_data = line[DEPTH-1];
    end
  endgenerate

endmodule
