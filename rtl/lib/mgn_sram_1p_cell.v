// One SG13G2 single-port SRAM macro, chosen by its depth and width
module mgn_sram_1p_cell #(
    parameter integer MACRO_D  = 8192,
    parameter integer MACRO_W  = 32,
    parameter integer MACRO_AW = 13
) (
    input  wire                clk,
    input  wire                men,
    input  wire                wen,
    input  wire                ren,
    input  wire [MACRO_AW-1:0] addr,
    input  wire [ MACRO_W-1:0] din,
    output wire [ MACRO_W-1:0] dout
);

`ifdef MGN_SRAM_MACROS
  // Bit masks are tied to all ones and the BIST ports are tied off. A_DLY
  // stays high, the setting the macro datasheets give for normal operation.
  generate
    if (MACRO_D == 8192 && MACRO_W == 32) begin : g_8192x32
      RM_IHPSG13_1P_8192x32_c4 u_macro (
          .A_CLK (clk),
          .A_MEN (men),
          .A_WEN (wen),
          .A_REN (ren),
          .A_ADDR(addr),
          .A_DIN (din),
          .A_DLY (1'b1),
          .A_DOUT(dout)
      );
    end else if (MACRO_D == 4096 && MACRO_W == 16) begin : g_4096x16
      RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(men),
          .A_WEN(wen),
          .A_REN(ren),
          .A_ADDR(addr),
          .A_DIN(din),
          .A_DLY(1'b1),
          .A_DOUT(dout),
          .A_BM({MACRO_W{1'b1}}),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({MACRO_AW{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}})
      );
    end else if (MACRO_D == 4096 && MACRO_W == 8) begin : g_4096x8
      RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(men),
          .A_WEN(wen),
          .A_REN(ren),
          .A_ADDR(addr),
          .A_DIN(din),
          .A_DLY(1'b1),
          .A_DOUT(dout),
          .A_BM({MACRO_W{1'b1}}),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({MACRO_AW{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}})
      );
    end else if (MACRO_D == 2048 && MACRO_W == 64) begin : g_2048x64
      RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(men),
          .A_WEN(wen),
          .A_REN(ren),
          .A_ADDR(addr),
          .A_DIN(din),
          .A_DLY(1'b1),
          .A_DOUT(dout),
          .A_BM({MACRO_W{1'b1}}),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({MACRO_AW{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}})
      );
    end else if (MACRO_D == 1024 && MACRO_W == 64) begin : g_1024x64
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(men),
          .A_WEN(wen),
          .A_REN(ren),
          .A_ADDR(addr),
          .A_DIN(din),
          .A_DLY(1'b1),
          .A_DOUT(dout),
          .A_BM({MACRO_W{1'b1}}),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({MACRO_AW{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}})
      );
    end else if (MACRO_D == 1024 && MACRO_W == 32) begin : g_1024x32
      RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(men),
          .A_WEN(wen),
          .A_REN(ren),
          .A_ADDR(addr),
          .A_DIN(din),
          .A_DLY(1'b1),
          .A_DOUT(dout),
          .A_BM({MACRO_W{1'b1}}),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({MACRO_AW{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}})
      );
    end else if (MACRO_D == 1024 && MACRO_W == 16) begin : g_1024x16
      RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(men),
          .A_WEN(wen),
          .A_REN(ren),
          .A_ADDR(addr),
          .A_DIN(din),
          .A_DLY(1'b1),
          .A_DOUT(dout),
          .A_BM({MACRO_W{1'b1}}),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({MACRO_AW{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}})
      );
    end else if (MACRO_D == 512 && MACRO_W == 32) begin : g_512x32
      RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(men),
          .A_WEN(wen),
          .A_REN(ren),
          .A_ADDR(addr),
          .A_DIN(din),
          .A_DLY(1'b1),
          .A_DOUT(dout),
          .A_BM({MACRO_W{1'b1}}),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({MACRO_AW{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}})
      );
    end else if (MACRO_D == 512 && MACRO_W == 16) begin : g_512x16
      RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(men),
          .A_WEN(wen),
          .A_REN(ren),
          .A_ADDR(addr),
          .A_DIN(din),
          .A_DLY(1'b1),
          .A_DOUT(dout),
          .A_BM({MACRO_W{1'b1}}),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({MACRO_AW{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}})
      );
    end else if (MACRO_D == 256 && MACRO_W == 32) begin : g_256x32
      RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(men),
          .A_WEN(wen),
          .A_REN(ren),
          .A_ADDR(addr),
          .A_DIN(din),
          .A_DLY(1'b1),
          .A_DOUT(dout),
          .A_BM({MACRO_W{1'b1}}),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({MACRO_AW{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}})
      );
    end else if (MACRO_D == 256 && MACRO_W == 16) begin : g_256x16
      RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(men),
          .A_WEN(wen),
          .A_REN(ren),
          .A_ADDR(addr),
          .A_DIN(din),
          .A_DLY(1'b1),
          .A_DOUT(dout),
          .A_BM({MACRO_W{1'b1}}),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({MACRO_AW{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}})
      );
    end else if (MACRO_D == 64 && MACRO_W == 64) begin : g_64x64
      RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(men),
          .A_WEN(wen),
          .A_REN(ren),
          .A_ADDR(addr),
          .A_DIN(din),
          .A_DLY(1'b1),
          .A_DOUT(dout),
          .A_BM({MACRO_W{1'b1}}),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({MACRO_AW{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}})
      );
    end else begin : g_unsupported
      // No macro has this depth and width. The instance names a module that
      // does not exist, so lint, synthesis and simulation all stop here.
      mgn_sram_1p_no_macro_of_this_size u_refuse ();
    end
  endgenerate
`else
  assign dout = {MACRO_W{1'b0}};
`endif

endmodule
