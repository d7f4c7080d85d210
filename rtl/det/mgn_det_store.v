// One grid store: 16,384 words of 64 bits in eight 2048x64 banks
module mgn_det_store (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        en,
    input  wire        we,
    input  wire [13:0] addr,
    input  wire [63:0] wdata,
    output wire [63:0] rdata
);

  localparam integer BANKS = 8;
  localparam integer BANK_DEPTH = 2048;
  localparam integer BANK_ADDR_W = 11;

  wire [         2:0] bank = addr[13:11];
  wire [64*BANKS-1:0] bank_rdata;
  reg                 read_1;
  reg  [         2:0] bank_1;
  reg  [         2:0] bank_2;

  genvar index;
  generate
    for (index = 0; index < BANKS; index = index + 1) begin : g_bank
      mgn_ram_1p #(
          .WIDTH (64),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (en && bank == index),
          .we   (we),
          .addr (addr[BANK_ADDR_W-1:0]),
          .wdata(wdata),
          .rdata(bank_rdata[64*index+:64])
      );
    end
  endgenerate

  // read bank follows the two-cycle read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_1 <= 1'b0;
      bank_1 <= 3'd0;
      bank_2 <= 3'd0;
    end else begin
      read_1 <= en && !we;
      if (en && !we) begin
        bank_1 <= bank;
      end
      if (read_1) begin
        bank_2 <= bank_1;
      end
    end
  end

  assign rdata = bank_rdata[64*bank_2+:64];

endmodule
