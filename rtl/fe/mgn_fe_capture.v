// Front-end capture on clk_fe: port registers, FIFO entries and drop count.
// An entry is written in every cycle the FIFO can take one. An entry that
// finds the FIFO full is counted as dropped instead, and the count rides on
// the next entry so that the core side can keep the tick exact.
module mgn_fe_capture #(
    parameter integer ENTRY_W = 75
) (
    input  wire               clk_fe,
    input  wire               fe_rst_n,
    input  wire               core_rst_n,
    input  wire [        3:0] fe_a_i,
    input  wire [        3:0] fe_a_q,
    input  wire [        1:0] fe_a_mode,
    input  wire               fe_a_valid,
    input  wire [        3:0] fe_b_i,
    input  wire [        3:0] fe_b_q,
    input  wire [        1:0] fe_b_mode,
    input  wire               fe_b_valid,
    output wire               cap_fifo_rst_n,
    output wire               cap_fifo_valid,
    input  wire               cap_fifo_ready,
    output wire [ENTRY_W-1:0] cap_fifo_data
);

  `include "mgn_defs.vh"

  // a sample is {valid, mode[1:0], q[3:0], i[3:0]}
  localparam integer SAMPLE_W = 1 + MGN_MODE_W + 2 * MGN_RAW_W;

  wire                  cap_write_rst_n;
  reg  [  SAMPLE_W-1:0] cap_a_q;
  reg  [  SAMPLE_W-1:0] cap_b_q;
  reg                   cap_fresh_q;
  reg  [MGN_TICK_W-1:0] cap_drop_count_q;
  reg  [           3:0] cap_drop_mod10_q;

  // Our own copy of the FIFO write-side reset. It is built from the same
  // inputs through the same two synchronizer stages as the one inside
  // mgn_fifo_async, and its input is synchronous to clk_fe, so both release
  // in the same cycle and no cycle in reset is mistaken for an overflow.
  mgn_rst_sync u_port_rst_sync (
      .clk      (clk_fe),
      .rst_n_in (fe_rst_n & core_rst_n),
      .rst_n_out(cap_fifo_rst_n)
  );

  mgn_rst_sync u_write_rst_sync (
      .clk      (clk_fe),
      .rst_n_in (cap_fifo_rst_n & core_rst_n),
      .rst_n_out(cap_write_rst_n)
  );

  // port registers
  always @(posedge clk_fe or negedge cap_fifo_rst_n) begin
    if (!cap_fifo_rst_n) begin
      cap_a_q <= {SAMPLE_W{1'b0}};
      cap_b_q <= {SAMPLE_W{1'b0}};
    end else begin
      cap_a_q <= {fe_a_valid, fe_a_mode, fe_a_q, fe_a_i};
      cap_b_q <= {fe_b_valid, fe_b_mode, fe_b_q, fe_b_i};
    end
  end

  // fresh flag and drop count
  always @(posedge clk_fe or negedge cap_write_rst_n) begin
    if (!cap_write_rst_n) begin
      cap_fresh_q      <= 1'b1;
      cap_drop_count_q <= {MGN_TICK_W{1'b0}};
      cap_drop_mod10_q <= 4'd0;
    end else if (cap_fifo_ready) begin
      cap_fresh_q      <= 1'b0;
      cap_drop_count_q <= {MGN_TICK_W{1'b0}};
      cap_drop_mod10_q <= 4'd0;
    end else begin
      cap_drop_count_q <= cap_drop_count_q + 1'b1;
      cap_drop_mod10_q <= (cap_drop_mod10_q == 4'd9) ? 4'd0 : cap_drop_mod10_q + 4'd1;
    end
  end

  assign cap_fifo_valid = cap_fifo_ready;
  assign cap_fifo_data  = {cap_fresh_q, cap_drop_mod10_q, cap_drop_count_q, cap_b_q, cap_a_q};

endmodule
