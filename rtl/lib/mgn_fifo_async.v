// Dual-clock FIFO with gray-coded pointers.
// The write side is reset by either domain reset, the read side only by its
// own. A write-side reset reaches the read side as a synchronized flag that
// holds rd_valid low and clears the read pointer on rd_clk, so the read side
// never changes state between its own clock edges.
module mgn_fifo_async #(
    parameter integer WIDTH  = 8,
    parameter integer ADDR_W = 2
) (
    input  wire             wr_clk,
    input  wire             wr_rst_n,
    input  wire             wr_valid,
    output wire             wr_ready,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_clk,
    input  wire             rd_rst_n,
    output wire             rd_valid,
    input  wire             rd_ready,
    output wire [WIDTH-1:0] rd_data
);

  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer PTR_W = ADDR_W + 1;
  localparam [PTR_W-1:0] FULL_MASK = 3 << (PTR_W - 2);

  wire              fifo_rst_n;
  wire              wr_side_rst_n;
  wire              wr_core_rst_n;
  wire              rd_side_rst_n;
  reg               wr_run_q;
  wire              rd_wr_run;

  reg  [ WIDTH-1:0] fifo_mem          [0:DEPTH-1];

  reg  [ PTR_W-1:0] wr_bin_q;
  reg  [ PTR_W-1:0] wr_gray_q;
  reg  [ADDR_W-1:0] wr_addr_q;
  wire [ PTR_W-1:0] wr_bin_next;
  wire [ PTR_W-1:0] wr_rd_gray_sync;
  wire              wr_full;
  wire              wr_push;

  reg  [ PTR_W-1:0] rd_bin_q;
  reg  [ PTR_W-1:0] rd_gray_q;
  wire [ PTR_W-1:0] rd_bin_next;
  wire [ PTR_W-1:0] rd_wr_gray_sync;
  reg  [ PTR_W-1:0] rd_wr_gray_late_q;
  reg  [ PTR_W-1:0] rd_wr_gray_q;
  wire              rd_empty;
  wire              rd_pop;

  // resets of each side
  assign fifo_rst_n = wr_rst_n & rd_rst_n;

  mgn_rst_sync u_wr_rst_sync (
      .clk      (wr_clk),
      .rst_n_in (fifo_rst_n),
      .rst_n_out(wr_side_rst_n)
  );

  mgn_rst_sync u_wr_core_rst_sync (
      .clk      (wr_clk),
      .rst_n_in (rd_rst_n),
      .rst_n_out(wr_core_rst_n)
  );

  mgn_rst_sync u_rd_rst_sync (
      .clk      (rd_clk),
      .rst_n_in (rd_rst_n),
      .rst_n_out(rd_side_rst_n)
  );

  // A write-side reset reaches the read side only as rd_wr_run, which holds
  // rd_valid low and clears the read pointer. The write pointer jumps to
  // zero in that reset and may be sampled half-changed, so it crosses
  // through four stages against the flag's two. With the flag's path
  // bounded to half a read period, the read side stops before it can see
  // the jump. The read pointer is cleared to zero, not to the write pointer,
  // so the first entry written after the release is always kept.
  // A reset of the write side alone must last six rd_clk periods, so that
  // the cleared read pointer is what the write side samples afterwards.
  always @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_run_q <= 1'b0;
    end else begin
      wr_run_q <= 1'b1;
    end
  end

  mgn_sync2 u_wr_run_sync (
      .clk  (rd_clk),
      .rst_n(rd_side_rst_n),
      .d    (wr_run_q),
      .q    (rd_wr_run)
  );

  // write side
  assign wr_full = (wr_gray_q == (wr_rd_gray_sync ^ FULL_MASK));
  assign wr_ready = wr_side_rst_n & ~wr_full;
  assign wr_push = wr_valid & wr_ready;
  assign wr_bin_next = wr_bin_q + 1'b1;

  always @(posedge wr_clk) begin
    if (wr_push) begin
      fifo_mem[wr_addr_q] <= wr_data;
    end
  end

  // The array's write address copies the low pointer bits but is left out of
  // the write-side reset, which can land next to a wr_clk edge. Otherwise a
  // push in that edge could write into slot 0 while the read side still
  // holds it as unread. Here only slot wr_addr_q, which no reader sees as
  // written, can take a torn word. The copy is cleared on the clock while the
  // write side is held, so it is back in step before the next push.
  always @(posedge wr_clk or negedge wr_core_rst_n) begin
    if (!wr_core_rst_n) begin
      wr_addr_q <= {ADDR_W{1'b0}};
    end else if (wr_push) begin
      wr_addr_q <= wr_bin_next[ADDR_W-1:0];
    end else if (!wr_run_q) begin
      wr_addr_q <= {ADDR_W{1'b0}};
    end
  end

  always @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_bin_q  <= {PTR_W{1'b0}};
      wr_gray_q <= {PTR_W{1'b0}};
    end else if (wr_push) begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= wr_bin_next ^ (wr_bin_next >> 1);
    end
  end

  mgn_sync2 #(
      .WIDTH(PTR_W)
  ) u_rd_ptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_side_rst_n),
      .d    (rd_gray_q),
      .q    (wr_rd_gray_sync)
  );

  // read side
  assign rd_empty = (rd_gray_q == rd_wr_gray_q);
  assign rd_valid = rd_wr_run & ~rd_empty;
  assign rd_pop = rd_valid & rd_ready;
  assign rd_bin_next = rd_bin_q + 1'b1;
  assign rd_data = fifo_mem[rd_bin_q[ADDR_W-1:0]];

  always @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_bin_q  <= {PTR_W{1'b0}};
      rd_gray_q <= {PTR_W{1'b0}};
    end else if (!rd_wr_run) begin
      rd_bin_q  <= {PTR_W{1'b0}};
      rd_gray_q <= {PTR_W{1'b0}};
    end else if (rd_pop) begin
      rd_bin_q  <= rd_bin_next;
      rd_gray_q <= rd_bin_next ^ (rd_bin_next >> 1);
    end
  end

  mgn_sync2 #(
      .WIDTH(PTR_W)
  ) u_wr_ptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_side_rst_n),
      .d    (wr_gray_q),
      .q    (rd_wr_gray_sync)
  );

  // third and fourth stages of the write pointer
  always @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_wr_gray_late_q <= {PTR_W{1'b0}};
      rd_wr_gray_q      <= {PTR_W{1'b0}};
    end else begin
      rd_wr_gray_late_q <= rd_wr_gray_sync;
      rd_wr_gray_q      <= rd_wr_gray_late_q;
    end
  end

endmodule
