// Synchronous FIFO with a flop array and a first-word-fall-through output
module mgn_fifo_sync #(
    parameter integer WIDTH  = 8,
    parameter integer ADDR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [ ADDR_W:0] count
);

  localparam integer DEPTH = 1 << ADDR_W;

  reg  [ WIDTH-1:0] fifo_mem      [0:DEPTH-1];
  reg  [ADDR_W-1:0] fifo_wr_ptr_q;
  reg  [ADDR_W-1:0] fifo_rd_ptr_q;
  reg  [  ADDR_W:0] fifo_count_q;

  wire              fifo_push;
  wire              fifo_pop;

  assign in_ready  = (fifo_count_q != DEPTH[ADDR_W:0]);
  assign out_valid = (fifo_count_q != {(ADDR_W + 1) {1'b0}});
  assign fifo_push = in_valid & in_ready;
  assign fifo_pop  = out_valid & out_ready;
  assign out_data  = fifo_mem[fifo_rd_ptr_q];
  assign count     = fifo_count_q;

  // storage
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr_q] <= in_data;
    end
  end

  // pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= {ADDR_W{1'b0}};
      fifo_rd_ptr_q <= {ADDR_W{1'b0}};
      fifo_count_q  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_count_q <= fifo_count_q + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count_q <= fifo_count_q - 1'b1;
      end
    end
  end

endmodule
