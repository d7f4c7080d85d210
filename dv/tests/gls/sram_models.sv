// SG13G2 SRAM stand-ins for netlist simulation, one per macro the RAM wrappers can select

// Port A writes and port B reads, as the wrappers use the two-port macros. A
// read that meets a write to the same address returns inverted data, so a
// netlist that lost the wrapper's write forwarding fails the job check.
module mgn_gls_sram_2p #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     a_clk,
    input  logic                     a_men,
    input  logic                     a_wen,
    input  logic                     a_ren,
    input  logic [$clog2(DEPTH)-1:0] a_addr,
    input  logic [        WIDTH-1:0] a_din,
    input  logic [        WIDTH-1:0] a_bm,
    input  logic                     a_dly,
    input  logic                     a_bist_en,
    output logic [        WIDTH-1:0] a_dout,
    input  logic                     b_clk,
    input  logic                     b_men,
    input  logic                     b_wen,
    input  logic                     b_ren,
    input  logic [$clog2(DEPTH)-1:0] b_addr,
    input  logic                     b_dly,
    input  logic                     b_bist_en,
    output logic [        WIDTH-1:0] b_dout
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge a_clk) begin
    if (a_men && a_wen) begin
      mem[a_addr] <= (mem[a_addr] & ~a_bm) | (a_din & a_bm);
    end
  end

  always_ff @(posedge b_clk) begin
    if (b_men && b_ren) begin
      b_dout <= (a_men && a_wen && a_addr == b_addr) ? ~mem[b_addr] : mem[b_addr];
    end
  end

  assign a_dout = '0;

  tie_offs :
  assert property (@(posedge a_clk) $time > 0 |-> a_dly && b_dly && !a_bist_en && !b_bist_en && a_bm == '1)
  else $error("SRAM stand-in: DLY, BIST or bit mask not tied as required at %0t", $time);

  read_port_only :
  assert property (@(posedge b_clk) !(b_men && b_wen))
  else $error("SRAM stand-in: write on the read port");

endmodule

// The stand-ins ignore a write or read whose enable is unknown, where the
// silicon would corrupt a word. We therefore require known enables, and a
// known address with every enabled access, once the core reset has risen.
module mgn_gls_sram_access_chk #(
    parameter int AW = 8
) (
    input logic          clk,
    input logic          armed,
    input logic          men,
    input logic          wen,
    input logic          ren,
    input logic [AW-1:0] addr
);

  known_enables :
  assert property (@(posedge clk) armed === 1'b1 |-> !$isunknown({men, wen, ren}))
  else $error("SRAM enable unknown in %m at %0t", $time);

  known_address :
  assert property (@(posedge clk) armed === 1'b1 && men |-> !$isunknown(addr))
  else $error("SRAM address unknown on an access in %m at %0t", $time);

endmodule

// single-port shells with bit mask and BIST ports
`define MGN_GLS_SRAM_1P_BM(name, depth, width, aw) \
module name ( \
    input  logic              A_CLK, \
    input  logic              A_MEN, \
    input  logic              A_WEN, \
    input  logic              A_REN, \
    input  logic [  aw-1:0]   A_ADDR, \
    input  logic [width-1:0]  A_DIN, \
    input  logic              A_DLY, \
    output logic [width-1:0]  A_DOUT, \
    input  logic [width-1:0]  A_BM, \
    input  logic              A_BIST_CLK, \
    input  logic              A_BIST_EN, \
    input  logic              A_BIST_MEN, \
    input  logic              A_BIST_WEN, \
    input  logic              A_BIST_REN, \
    input  logic [  aw-1:0]   A_BIST_ADDR, \
    input  logic [width-1:0]  A_BIST_DIN, \
    input  logic [width-1:0]  A_BIST_BM \
); \
  mgn_lib_sram_1p #( \
      .DEPTH(depth), \
      .WIDTH(width) \
  ) u_model ( \
      .A_CLK    (A_CLK), \
      .A_MEN    (A_MEN), \
      .A_WEN    (A_WEN), \
      .A_REN    (A_REN), \
      .A_ADDR   (A_ADDR), \
      .A_DIN    (A_DIN), \
      .A_DLY    (A_DLY), \
      .A_DOUT   (A_DOUT), \
      .A_BM     (A_BM), \
      .A_BIST_EN(A_BIST_EN) \
  ); \
  mgn_gls_sram_access_chk #( \
      .AW(aw) \
  ) u_access_chk ( \
      .clk  (A_CLK), \
      .armed(mgn_tb.rst_core_n), \
      .men  (A_MEN), \
      .wen  (A_WEN), \
      .ren  (A_REN), \
      .addr (A_ADDR) \
  ); \
endmodule

// two-port shells, with or without bit mask and BIST ports
`define MGN_GLS_SRAM_2P_PORTS(port, width, aw) \
    input  logic              port``_CLK, \
    input  logic              port``_MEN, \
    input  logic              port``_WEN, \
    input  logic              port``_REN, \
    input  logic [  aw-1:0]   port``_ADDR, \
    input  logic [width-1:0]  port``_DIN, \
    input  logic              port``_DLY, \
    output logic [width-1:0]  port``_DOUT

`define MGN_GLS_SRAM_2P_BIST(port, width, aw) \
    input  logic [width-1:0]  port``_BM, \
    input  logic              port``_BIST_CLK, \
    input  logic              port``_BIST_EN, \
    input  logic              port``_BIST_MEN, \
    input  logic              port``_BIST_WEN, \
    input  logic              port``_BIST_REN, \
    input  logic [  aw-1:0]   port``_BIST_ADDR, \
    input  logic [width-1:0]  port``_BIST_DIN, \
    input  logic [width-1:0]  port``_BIST_BM

`define MGN_GLS_SRAM_2P_BODY(depth, width, aw, mask, bist_a, bist_b) \
  mgn_gls_sram_2p #( \
      .DEPTH(depth), \
      .WIDTH(width) \
  ) u_model ( \
      .a_clk    (A_CLK), \
      .a_men    (A_MEN), \
      .a_wen    (A_WEN), \
      .a_ren    (A_REN), \
      .a_addr   (A_ADDR), \
      .a_din    (A_DIN), \
      .a_bm     (mask), \
      .a_dly    (A_DLY), \
      .a_bist_en(bist_a), \
      .a_dout   (A_DOUT), \
      .b_clk    (B_CLK), \
      .b_men    (B_MEN), \
      .b_wen    (B_WEN), \
      .b_ren    (B_REN), \
      .b_addr   (B_ADDR), \
      .b_dly    (B_DLY), \
      .b_bist_en(bist_b), \
      .b_dout   (B_DOUT) \
  ); \
  mgn_gls_sram_access_chk #( \
      .AW(aw) \
  ) u_write_chk ( \
      .clk  (A_CLK), \
      .armed(mgn_tb.rst_core_n), \
      .men  (A_MEN), \
      .wen  (A_WEN), \
      .ren  (A_REN), \
      .addr (A_ADDR) \
  ); \
  mgn_gls_sram_access_chk #( \
      .AW(aw) \
  ) u_read_chk ( \
      .clk  (B_CLK), \
      .armed(mgn_tb.rst_core_n), \
      .men  (B_MEN), \
      .wen  (B_WEN), \
      .ren  (B_REN), \
      .addr (B_ADDR) \
  );

`define MGN_GLS_SRAM_2P_BM(name, depth, width, aw) \
module name ( \
    `MGN_GLS_SRAM_2P_PORTS(A, width, aw), \
    `MGN_GLS_SRAM_2P_BIST(A, width, aw), \
    `MGN_GLS_SRAM_2P_PORTS(B, width, aw), \
    `MGN_GLS_SRAM_2P_BIST(B, width, aw) \
); \
  `MGN_GLS_SRAM_2P_BODY(depth, width, aw, A_BM, A_BIST_EN, B_BIST_EN) \
endmodule

`define MGN_GLS_SRAM_2P_PLAIN(name, depth, width, aw) \
module name ( \
    `MGN_GLS_SRAM_2P_PORTS(A, width, aw), \
    `MGN_GLS_SRAM_2P_PORTS(B, width, aw) \
); \
  `MGN_GLS_SRAM_2P_BODY(depth, width, aw, {width{1'b1}}, 1'b0, 1'b0) \
endmodule

// The 8192x32 macro has no bit mask or BIST ports.
module RM_IHPSG13_1P_8192x32_c4 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [12:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT
);

  mgn_lib_sram_1p #(
      .DEPTH(8192),
      .WIDTH(32)
  ) u_model (
      .A_CLK    (A_CLK),
      .A_MEN    (A_MEN),
      .A_WEN    (A_WEN),
      .A_REN    (A_REN),
      .A_ADDR   (A_ADDR),
      .A_DIN    (A_DIN),
      .A_DLY    (A_DLY),
      .A_DOUT   (A_DOUT),
      .A_BM     ('1),
      .A_BIST_EN(1'b0)
  );

  mgn_gls_sram_access_chk #(
      .AW(13)
  ) u_access_chk (
      .clk  (A_CLK),
      .armed(mgn_tb.rst_core_n),
      .men  (A_MEN),
      .wen  (A_WEN),
      .ren  (A_REN),
      .addr (A_ADDR)
  );

endmodule

// RM_IHPSG13_1P_256x32_c2_bm_bist and RM_IHPSG13_2P_512x32_c2_bm_bist come
// from the library bench's stand-ins, which this file builds on.
`MGN_GLS_SRAM_1P_BM(RM_IHPSG13_1P_64x64_c2_bm_bist, 64, 64, 6)
`MGN_GLS_SRAM_1P_BM(RM_IHPSG13_1P_256x16_c2_bm_bist, 256, 16, 8)
`MGN_GLS_SRAM_1P_BM(RM_IHPSG13_1P_512x16_c2_bm_bist, 512, 16, 9)
`MGN_GLS_SRAM_1P_BM(RM_IHPSG13_1P_512x32_c2_bm_bist, 512, 32, 9)
`MGN_GLS_SRAM_1P_BM(RM_IHPSG13_1P_1024x16_c2_bm_bist, 1024, 16, 10)
`MGN_GLS_SRAM_1P_BM(RM_IHPSG13_1P_1024x32_c2_bm_bist, 1024, 32, 10)
`MGN_GLS_SRAM_1P_BM(RM_IHPSG13_1P_1024x64_c2_bm_bist, 1024, 64, 10)
`MGN_GLS_SRAM_1P_BM(RM_IHPSG13_1P_2048x64_c2_bm_bist, 2048, 64, 11)
`MGN_GLS_SRAM_1P_BM(RM_IHPSG13_1P_4096x8_c3_bm_bist, 4096, 8, 12)
`MGN_GLS_SRAM_1P_BM(RM_IHPSG13_1P_4096x16_c3_bm_bist, 4096, 16, 12)

`MGN_GLS_SRAM_2P_PLAIN(RM_IHPSG13_2P_64x32_c2, 64, 32, 6)
`MGN_GLS_SRAM_2P_BM(RM_IHPSG13_2P_256x8_c2_bm_bist, 256, 8, 8)
`MGN_GLS_SRAM_2P_BM(RM_IHPSG13_2P_256x16_c2_bm_bist, 256, 16, 8)
`MGN_GLS_SRAM_2P_BM(RM_IHPSG13_2P_256x32_c2_bm_bist, 256, 32, 8)
`MGN_GLS_SRAM_2P_BM(RM_IHPSG13_2P_512x16_c2_bm_bist, 512, 16, 9)
`MGN_GLS_SRAM_2P_BM(RM_IHPSG13_2P_1024x16_c2_bm_bist, 1024, 16, 10)
`MGN_GLS_SRAM_2P_BM(RM_IHPSG13_2P_1024x32_c2_bm_bist, 1024, 32, 10)

bind RM_IHPSG13_1P_256x32_c2_bm_bist mgn_gls_sram_access_chk #(
    .AW(8)
) u_access_chk (
    .clk  (A_CLK),
    .armed(mgn_tb.rst_core_n),
    .men  (A_MEN),
    .wen  (A_WEN),
    .ren  (A_REN),
    .addr (A_ADDR)
);

bind RM_IHPSG13_2P_512x32_c2_bm_bist mgn_gls_sram_access_chk #(
    .AW(9)
) u_write_chk (
    .clk  (A_CLK),
    .armed(mgn_tb.rst_core_n),
    .men  (A_MEN),
    .wen  (A_WEN),
    .ren  (A_REN),
    .addr (A_ADDR)
);

bind RM_IHPSG13_2P_512x32_c2_bm_bist mgn_gls_sram_access_chk #(
    .AW(9)
) u_read_chk (
    .clk  (B_CLK),
    .armed(mgn_tb.rst_core_n),
    .men  (B_MEN),
    .wen  (B_WEN),
    .ren  (B_REN),
    .addr (B_ADDR)
);
