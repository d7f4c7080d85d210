// Library cell testbench top: one instance of each FIFO and two sizes of each RAM

module mgn_lib_tb (
    input  logic        clk_a,
    input  logic        clk_b,
    input  logic        rst_a_n,
    input  logic        rst_b_n,
    // synchronous FIFO on clk_a
    input  logic        sf_in_valid,
    output logic        sf_in_ready,
    input  logic [15:0] sf_in_data,
    output logic        sf_out_valid,
    input  logic        sf_out_ready,
    output logic [15:0] sf_out_data,
    output logic [ 3:0] sf_count,
    // async FIFO, clk_a writes, clk_b reads
    input  logic        af_wr_valid,
    output logic        af_wr_ready,
    input  logic [15:0] af_wr_data,
    output logic        af_rd_valid,
    input  logic        af_rd_ready,
    output logic [15:0] af_rd_data,
    // single-port RAMs on clk_a
    input  logic        r1_en,
    input  logic        r1_we,
    input  logic [ 8:0] r1_addr,
    input  logic [39:0] r1_wdata,
    output logic [39:0] r1_big_rdata,
    output logic [39:0] r1_small_rdata,
    // two-port RAMs on clk_a
    input  logic        r2_wr_en,
    input  logic [ 9:0] r2_wr_addr,
    input  logic [19:0] r2_wr_data,
    input  logic        r2_rd_en,
    input  logic [ 9:0] r2_rd_addr,
    output logic [19:0] r2_big_rd_data,
    output logic [19:0] r2_small_rd_data
);

  mgn_fifo_sync #(
      .WIDTH (16),
      .ADDR_W(3)
  ) u_fifo_sync (
      .clk      (clk_a),
      .rst_n    (rst_a_n),
      .in_valid (sf_in_valid),
      .in_ready (sf_in_ready),
      .in_data  (sf_in_data),
      .out_valid(sf_out_valid),
      .out_ready(sf_out_ready),
      .out_data (sf_out_data),
      .count    (sf_count)
  );

  mgn_fifo_async #(
      .WIDTH (16),
      .ADDR_W(3)
  ) u_fifo_async (
      .wr_clk  (clk_a),
      .wr_rst_n(rst_a_n),
      .wr_valid(af_wr_valid),
      .wr_ready(af_wr_ready),
      .wr_data (af_wr_data),
      .rd_clk  (clk_b),
      .rd_rst_n(rst_b_n),
      .rd_valid(af_rd_valid),
      .rd_ready(af_rd_ready),
      .rd_data (af_rd_data)
  );

  // 300 x 40 bits maps to a 2 x 2 tile of 256x32 macros
  mgn_ram_1p #(
      .WIDTH (40),
      .DEPTH (300),
      .ADDR_W(9)
  ) u_ram_1p_big (
      .clk  (clk_a),
      .rst_n(rst_a_n),
      .en   (r1_en),
      .we   (r1_we),
      .addr (r1_addr),
      .wdata(r1_wdata),
      .rdata(r1_big_rdata)
  );

  mgn_ram_1p #(
      .WIDTH (40),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_ram_1p_small (
      .clk  (clk_a),
      .rst_n(rst_a_n),
      .en   (r1_en && r1_addr < 9'd64),
      .we   (r1_we),
      .addr (r1_addr[5:0]),
      .wdata(r1_wdata),
      .rdata(r1_small_rdata)
  );

  // 600 x 20 bits maps to two rows of 512x32 macros
  mgn_ram_2p #(
      .WIDTH (20),
      .DEPTH (600),
      .ADDR_W(10)
  ) u_ram_2p_big (
      .clk    (clk_a),
      .rst_n  (rst_a_n),
      .wr_en  (r2_wr_en),
      .wr_addr(r2_wr_addr),
      .wr_data(r2_wr_data),
      .rd_en  (r2_rd_en),
      .rd_addr(r2_rd_addr),
      .rd_data(r2_big_rd_data)
  );

  mgn_ram_2p #(
      .WIDTH (20),
      .DEPTH (128),
      .ADDR_W(7)
  ) u_ram_2p_small (
      .clk    (clk_a),
      .rst_n  (rst_a_n),
      .wr_en  (r2_wr_en && r2_wr_addr < 10'd128),
      .wr_addr(r2_wr_addr[6:0]),
      .wr_data(r2_wr_data),
      .rd_en  (r2_rd_en && r2_rd_addr < 10'd128),
      .rd_addr(r2_rd_addr[6:0]),
      .rd_data(r2_small_rd_data)
  );

endmodule
