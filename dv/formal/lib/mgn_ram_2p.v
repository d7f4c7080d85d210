// Formal stand-in for the two-port RAM wrapper: read data is unconstrained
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

  // The array is dropped and the read word is left undriven. Every sby script
  // runs setundef -undriven -anyseq, which makes it a free input each cycle.
  // Every descriptor the queue loads is therefore arbitrary.
  // verilator lint_off UNDRIVEN
  wire [WIDTH-1:0] ram_free_rdata;
  // verilator lint_on UNDRIVEN

  wire unused_ports = ^{clk, rst_n, wr_en, wr_addr, wr_data, rd_en, rd_addr, DEPTH[0]};

  assign rd_data = ram_free_rdata;

endmodule
