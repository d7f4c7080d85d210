// Behavioral stand-ins for the SG13G2 SRAM macros used by the library bench.
// Tie-offs are checked from the first edge after time zero, when the
// constant inputs have settled. A two-port read that meets a write to the same address returns inverted
// data, so a wrapper that relies on collision behavior fails the bench.

module mgn_lib_sram_port #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     men,
    input  logic                     wen,
    input  logic                     ren,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] din,
    input  logic [        WIDTH-1:0] bm,
    input  logic                     dly,
    input  logic                     bist_en,
    output logic [        WIDTH-1:0] dout
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (men && wen) begin
      mem[addr] <= (mem[addr] & ~bm) | (din & bm);
    end else if (men && ren) begin
      dout <= mem[addr];
    end
  end

  tie_offs :
  assert property (@(posedge clk) $time > 0 |-> dly && !bist_en && bm == '1)
  else $error("SRAM stand-in: DLY, BIST or bit mask not tied as required at %0t", $time);

endmodule

module mgn_lib_sram_1p #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     A_CLK,
    input  logic                     A_MEN,
    input  logic                     A_WEN,
    input  logic                     A_REN,
    input  logic [$clog2(DEPTH)-1:0] A_ADDR,
    input  logic [        WIDTH-1:0] A_DIN,
    input  logic                     A_DLY,
    output logic [        WIDTH-1:0] A_DOUT,
    input  logic [        WIDTH-1:0] A_BM,
    input  logic                     A_BIST_EN
);

  mgn_lib_sram_port #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_port (
      .clk    (A_CLK),
      .men    (A_MEN),
      .wen    (A_WEN),
      .ren    (A_REN),
      .addr   (A_ADDR),
      .din    (A_DIN),
      .bm     (A_BM),
      .dly    (A_DLY),
      .bist_en(A_BIST_EN),
      .dout   (A_DOUT)
  );

endmodule

module RM_IHPSG13_1P_256x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM
);

  mgn_lib_sram_1p #(
      .DEPTH(256),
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
      .A_BM     (A_BM),
      .A_BIST_EN(A_BIST_EN)
  );

endmodule

module RM_IHPSG13_2P_512x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 8:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 8:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);

  logic [31:0] mem[512];

  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      mem[A_ADDR] <= (mem[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end
  end

  always_ff @(posedge B_CLK) begin
    if (B_MEN && B_REN) begin
      B_DOUT <= (A_MEN && A_WEN && A_ADDR == B_ADDR) ? ~mem[B_ADDR] : mem[B_ADDR];
    end
  end

  assign A_DOUT = '0;

  tie_offs :
  assert property (@(posedge A_CLK) $time > 0 |-> A_DLY && B_DLY && !A_BIST_EN && !B_BIST_EN && A_BM == '1)
  else $error("SRAM stand-in: DLY, BIST or bit mask not tied as required at %0t", $time);

  read_port_only :
  assert property (@(posedge B_CLK) !(B_MEN && B_WEN))
  else $error("SRAM stand-in: write on the read port");

endmodule
