// One RAM wrapper of the shipped build's sizes, mapped to the SG13G2 macro models.
module mgn_lib_macro_tb #(
    parameter int PORTS  = 1,
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rdata
);

  generate
    if (PORTS == 1) begin : g_1p
      mgn_ram_1p #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : g_2p
      mgn_ram_2p #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (en & we),
          .wr_addr(addr),
          .wr_data(wdata),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rdata)
      );
    end
  endgenerate

endmodule
