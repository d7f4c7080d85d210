// Tap FIFO in a two-port RAM, with a four-entry flop queue in front of the
// reader to hide the two-cycle read. The count covers RAM, reads in flight
// and the queue, so it is exact for the frame-issue threshold. A flush must
// stay high for four cycles, because it empties the queue by popping it.
module mgn_gpc_fifo #(
    parameter integer WIDTH  = 42,
    parameter integer ADDR_W = 9
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush,
    input  wire             in_valid,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output reg  [ ADDR_W:0] count,
    output wire             overflow
);

  localparam integer DEPTH = 1 << ADDR_W;
  localparam [ADDR_W:0] FULL = DEPTH[ADDR_W:0];

  reg [ADDR_W-1:0] wr_ptr;
  reg [ADDR_W-1:0] rd_ptr;
  reg [ADDR_W:0] ram_count;
  reg [1:0] read_pipe;
  wire [WIDTH-1:0] ram_rdata;
  wire [2:0] queue_count;
  wire queue_ready;

  // a read is issued only when the queue has room for every read in flight
  wire [2:0] queue_promised = queue_count + {2'd0, read_pipe[0]} + {2'd0, read_pipe[1]};
  wire ram_read = (ram_count != {(ADDR_W + 1) {1'b0}}) && (queue_promised < 3'd4) && !flush;
  wire ram_write = in_valid && !flush;
  wire queue_pop = out_valid && (out_ready || flush);

  assign overflow = in_valid && (ram_count == FULL);

  mgn_ram_2p #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr),
      .wr_data(in_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr),
      .rd_data(ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr    <= {ADDR_W{1'b0}};
      rd_ptr    <= {ADDR_W{1'b0}};
      ram_count <= {(ADDR_W + 1) {1'b0}};
      read_pipe <= 2'b00;
    end else if (flush) begin
      wr_ptr    <= {ADDR_W{1'b0}};
      rd_ptr    <= {ADDR_W{1'b0}};
      ram_count <= {(ADDR_W + 1) {1'b0}};
      read_pipe <= 2'b00;
    end else begin
      read_pipe <= {read_pipe[0], ram_read};
      if (ram_write) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (ram_read) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      if (ram_write && !ram_read) begin
        ram_count <= ram_count + 1'b1;
      end else if (ram_read && !ram_write) begin
        ram_count <= ram_count - 1'b1;
      end
    end
  end

  mgn_fifo_sync #(
      .WIDTH (WIDTH),
      .ADDR_W(2)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pipe[1] && !flush),
      .in_ready (queue_ready),
      .in_data  (ram_rdata),
      .out_valid(out_valid),
      .out_ready(out_ready || flush),
      .out_data (out_data),
      .count    (queue_count)
  );

  // total entries held
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {(ADDR_W + 1) {1'b0}};
    end else if (flush) begin
      count <= {(ADDR_W + 1) {1'b0}};
    end else begin
      count <= count + {{ADDR_W{1'b0}}, ram_write} - {{ADDR_W{1'b0}}, queue_pop};
    end
  end

  wire unused_ready = queue_ready;

endmodule
