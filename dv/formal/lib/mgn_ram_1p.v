// Formal stand-in for the single-port RAM wrapper: read data is unconstrained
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

  // The array is dropped and the read word is left undriven. Every sby script
  // runs setundef -undriven -anyseq, which makes it a free input each cycle.
  // verilator lint_off UNDRIVEN
  wire [WIDTH-1:0] ram_free_rdata;
  // verilator lint_on UNDRIVEN

  wire unused_ports = ^{clk, rst_n, en, we, addr, wdata, DEPTH[0]};

  assign rdata = ram_free_rdata;

endmodule
