// FIFO invariants and RAM wrapper control checks, bound to every instance

module mgn_fifo_sync_chk #(
    parameter int WIDTH  = 8,
    parameter int ADDR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [ ADDR_W:0] fifo_count_q
);

  localparam int Depth = 1 << ADDR_W;

  logic push;
  logic pop;

  // Withdrawal allowed in this cycle. Only the checker of a block whose producer may drop a word
  // drives this net, by a hierarchical assignment (mgn_ctl_writer_chk). It floats on every other
  // FIFO, where the producer must hold its word until it is taken.
  wire  in_withdraw;
  logic withdraw_ok;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;
  assign withdraw_ok = (in_withdraw === 1'b1);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // occupancy
  count_in_range :
  assert property (fifo_count_q <= Depth)
  else $error("mgn_fifo_sync: count %0d above depth %0d", fifo_count_q, Depth);

  no_overflow :
  assert property (fifo_count_q == Depth |-> !in_ready)
  else $error("mgn_fifo_sync: ready while full");

  no_underflow :
  assert property (fifo_count_q == 0 |-> !out_valid)
  else $error("mgn_fifo_sync: valid while empty");

  count_tracks :
  assert property (##1 fifo_count_q == $past(fifo_count_q) + $past(push) - $past(pop))
  else $error("mgn_fifo_sync: count does not follow push and pop");

  // handshakes
  out_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("mgn_fifo_sync: output changed before it was taken");

  in_stable :
  assert property (in_valid && !in_ready |=> in_valid && $stable(in_data) || !in_valid && $past(withdraw_ok))
  else $error("mgn_fifo_sync: producer dropped or changed a word before it was taken");

endmodule

module mgn_fifo_async_chk #(
    parameter int WIDTH  = 8,
    parameter int ADDR_W = 2
) (
    input logic             wr_clk,
    input logic             wr_side_rst_n,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic [WIDTH-1:0] wr_data,
    input logic [ ADDR_W:0] wr_bin_q,
    input logic [ ADDR_W:0] wr_gray_q,
    input logic [ ADDR_W:0] wr_rd_gray_sync,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_side_rst_n,
    input logic             rd_wr_run,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic [ ADDR_W:0] rd_bin_q,
    input logic [ ADDR_W:0] rd_gray_q,
    input logic [ ADDR_W:0] rd_wr_gray_sync
);

  // edge times below in picoseconds
  timeunit 1ps; timeprecision 1ps;

  localparam int Depth = 1 << ADDR_W;
  localparam int PtrW = ADDR_W + 1;

  function automatic logic [PtrW-1:0] gray_to_bin(input logic [PtrW-1:0] gray);
    logic [PtrW-1:0] bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int bit_index = PtrW - 2; bit_index >= 0; bit_index--) begin
      bin[bit_index] = bin[bit_index+1] ^ gray[bit_index];
    end
    return bin;
  endfunction

  logic [PtrW-1:0] wr_fill;
  logic [PtrW-1:0] rd_fill;

  assign wr_fill = wr_bin_q - gray_to_bin(wr_rd_gray_sync);
  assign rd_fill = gray_to_bin(rd_wr_gray_sync) - rd_bin_q;

  // write side
  wr_no_overflow :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) wr_fill <= Depth)
  else $error("mgn_fifo_async: write side holds %0d entries, depth %0d", wr_fill, Depth);

  wr_full_blocks :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) wr_fill == Depth |-> !wr_ready)
  else $error("mgn_fifo_async: ready while full");

  wr_gray_matches :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n)
      wr_gray_q == (wr_bin_q ^ (wr_bin_q >> 1)))
  else $error("mgn_fifo_async: write gray pointer does not match its binary");

  wr_gray_one_bit :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) ##1 $countones(
      wr_gray_q ^ $past(wr_gray_q)
  ) <= 1)
  else $error("mgn_fifo_async: write gray pointer changed in more than one bit");

  wr_stable :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_data
  ))
  else
    $error("mgn_fifo_async: producer dropped or changed a word before it was taken at %0t", $time);

  // read side
  rd_no_underflow :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n || !rd_wr_run) rd_fill <= Depth)
  else $error("mgn_fifo_async: read pointer passed the write pointer");

  rd_empty_blocks :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n || !rd_wr_run) rd_fill == 0 |-> !rd_valid)
  else $error("mgn_fifo_async: valid while empty");

  rd_gray_one_bit :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n || !rd_wr_run) ##1 $countones(
      rd_gray_q ^ $past(rd_gray_q)
  ) <= 1)
  else $error("mgn_fifo_async: read gray pointer changed in more than one bit");

  rd_stable :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n || !rd_wr_run)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_data
  ))
  else $error("mgn_fifo_async: output changed before it was taken");

  // The read side changes only on rd_clk edges unless its own reset input is
  // asserted, so a write-side reset must reach it through a synchronizer.
  // The write side may be reset at once by either reset.
  time wr_edge_time = 0;
  time rd_edge_time = 0;

  always @(posedge wr_clk) wr_edge_time = $time;
  always @(posedge rd_clk) rd_edge_time = $time;

  always @(wr_ready) begin
    if (wr_side_rst_n === 1'b1 && $time != wr_edge_time) begin
      $error("mgn_fifo_async: wr_ready changed between wr_clk edges at %0t", $time);
    end
  end

  always @(rd_valid) begin
    if (rd_rst_n === 1'b1 && $time != rd_edge_time) begin
      $error("mgn_fifo_async: rd_valid changed between rd_clk edges at %0t", $time);
    end
  end

  always @(rd_data) begin
    if (rd_rst_n === 1'b1 && rd_valid === 1'b1 && $time != rd_edge_time) begin
      $error("mgn_fifo_async: rd_data changed between rd_clk edges at %0t", $time);
    end
  end

endmodule

module mgn_ram_1p_chk (
    input logic clk,
    input logic rst_n,
    input logic en,
    input logic we,
    input logic ram_read_s1
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst_n !== 1'b1);

  // control known out of reset
  write_known :
  assert property (!$isunknown(en && we))
  else $error("mgn_ram_1p: write enable unknown at %0t", $time);

  read_valid_known :
  assert property (!$isunknown(ram_read_s1))
  else $error("mgn_ram_1p: read valid unknown at %0t", $time);

endmodule

module mgn_ram_2p_chk #(
    parameter int USE_MACRO = 0
) (
    input logic clk,
    input logic rst_n,
    input logic wr_en,
    input logic ram_read_s1
);

  logic array_write;

  // The macro build writes from the held write, which lives in the wrapper's
  // g_macro block, so we reach it by an upward name. The flop build writes
  // the array straight from wr_en.
  generate
    if (USE_MACRO != 0) begin : g_held_write
      assign array_write = g_macro.write_pend_q;
    end else begin : g_direct_write
      assign array_write = wr_en;
    end
  endgenerate

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst_n !== 1'b1);

  // control known out of reset
  write_known :
  assert property (!$isunknown(array_write))
  else $error("mgn_ram_2p: write enable to the array unknown at %0t", $time);

  read_valid_known :
  assert property (!$isunknown(ram_read_s1))
  else $error("mgn_ram_2p: read valid unknown at %0t", $time);

endmodule

bind mgn_fifo_sync mgn_fifo_sync_chk #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_fifo_sync_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .in_data     (in_data),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_data    (out_data),
    .fifo_count_q(fifo_count_q)
);

bind mgn_fifo_async mgn_fifo_async_chk #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_fifo_async_chk (
    .wr_clk         (wr_clk),
    .wr_side_rst_n  (wr_side_rst_n),
    .wr_valid       (wr_valid),
    .wr_ready       (wr_ready),
    .wr_data        (wr_data),
    .wr_bin_q       (wr_bin_q),
    .wr_gray_q      (wr_gray_q),
    .wr_rd_gray_sync(wr_rd_gray_sync),
    .rd_clk         (rd_clk),
    .rd_rst_n       (rd_rst_n),
    .rd_side_rst_n  (rd_side_rst_n),
    .rd_wr_run      (rd_wr_run),
    .rd_valid       (rd_valid),
    .rd_ready       (rd_ready),
    .rd_data        (rd_data),
    .rd_bin_q       (rd_bin_q),
    .rd_gray_q      (rd_gray_q),
    .rd_wr_gray_sync(rd_wr_gray_q)
);

bind mgn_ram_1p mgn_ram_1p_chk u_ram_1p_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .en         (en),
    .we         (we),
    .ram_read_s1(ram_read_s1)
);

bind mgn_ram_2p mgn_ram_2p_chk #(
    .USE_MACRO(USE_MACRO)
) u_ram_2p_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .wr_en      (wr_en),
    .ram_read_s1(ram_read_s1)
);
