// Core-side entry register and tick counter of the front end.
// Each FIFO entry gets the tick of the entry before it plus one plus the
// drop count it carries. The tick modulo 10 is kept in a small counter of
// its own, because the decimators need it and we do not divide the tick.
module mgn_fe_tick #(
    parameter integer ENTRY_W = 75
) (
    input  wire               clk_core,
    input  wire               core_rst_n,
    input  wire               fifo_valid,
    input  wire [ENTRY_W-1:0] fifo_data,
    output reg                entry_valid,
    output reg                entry_gap,
    output reg                entry_fresh,
    output reg  [       47:0] entry_tick,
    output reg  [        3:0] entry_phase,
    output reg  [       10:0] entry_a,
    output reg  [       10:0] entry_b,
    output reg  [       47:0] entry_drops,
    output reg                entry_overflow
);

  `include "mgn_defs.vh"

  // entry fields, the order mgn_fe_capture packs them in
  localparam integer SAMPLE_W = 1 + MGN_MODE_W + 2 * MGN_RAW_W;
  localparam integer ENTRY_A_LSB = 0;
  localparam integer ENTRY_B_LSB = SAMPLE_W;
  localparam integer ENTRY_DROP_LSB = 2 * SAMPLE_W;
  localparam integer ENTRY_MOD10_LSB = ENTRY_DROP_LSB + MGN_TICK_W;
  localparam integer ENTRY_FRESH = ENTRY_MOD10_LSB + 4;

  // 2^48 is 6 modulo 10, so a wrap of the tick moves the phase by 4
  localparam [4:0] WRAP_PHASE_STEP = 5'd4;

  reg  [MGN_TICK_W-1:0] tick_next_q;
  reg  [           3:0] tick_next_phase_q;

  wire [MGN_TICK_W-1:0] fifo_drops;
  wire [           3:0] fifo_drop_phase;
  wire                  fifo_fresh;
  wire [  MGN_TICK_W:0] tick_sum;
  wire [MGN_TICK_W-1:0] tick_this;
  wire [           3:0] phase_this;
  wire                  tick_this_last;
  wire [           3:0] phase_after;

  // Values reach at most 23. Subtracting 20 or 10 is adding 12 or 6 in the
  // low four bits, which is exact because the result is below 10.
  function [3:0] mod10_small(input [4:0] value);
    begin
      if (value >= 5'd20) mod10_small = value[3:0] + 4'd12;
      else if (value >= 5'd10) mod10_small = value[3:0] + 4'd6;
      else mod10_small = value[3:0];
    end
  endfunction

  assign fifo_drops = fifo_data[ENTRY_DROP_LSB+:MGN_TICK_W];
  assign fifo_drop_phase = fifo_data[ENTRY_MOD10_LSB+:4];
  assign fifo_fresh = fifo_data[ENTRY_FRESH];

  // tick and phase of the entry being taken
  assign tick_sum = {1'b0, tick_next_q} + {1'b0, fifo_drops};
  assign tick_this = tick_sum[MGN_TICK_W-1:0];
  assign phase_this = mod10_small(
      {1'b0, tick_next_phase_q} + {1'b0, fifo_drop_phase} +
                                       (tick_sum[MGN_TICK_W] ? WRAP_PHASE_STEP : 5'd0)
  );
  assign tick_this_last = &tick_this;
  assign phase_after = mod10_small(
      {1'b0, phase_this} + 5'd1 + (tick_this_last ? WRAP_PHASE_STEP : 5'd0)
  );

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tick_next_q       <= {MGN_TICK_W{1'b0}};
      tick_next_phase_q <= 4'd0;
      entry_valid       <= 1'b0;
      entry_gap         <= 1'b0;
      entry_fresh       <= 1'b0;
      entry_tick        <= {MGN_TICK_W{1'b0}};
      entry_phase       <= 4'd0;
      entry_a           <= {SAMPLE_W{1'b0}};
      entry_b           <= {SAMPLE_W{1'b0}};
      entry_drops       <= {MGN_TICK_W{1'b0}};
      entry_overflow    <= 1'b0;
    end else begin
      entry_valid    <= fifo_valid;
      entry_overflow <= fifo_valid && (fifo_drops != {MGN_TICK_W{1'b0}});
      if (fifo_valid) begin
        tick_next_q       <= tick_this + 1'b1;
        tick_next_phase_q <= phase_after;
        entry_gap         <= fifo_fresh || (fifo_drops != {MGN_TICK_W{1'b0}});
        entry_fresh       <= fifo_fresh;
        entry_tick        <= tick_this;
        entry_phase       <= phase_this;
        entry_a           <= fifo_data[ENTRY_A_LSB+:SAMPLE_W];
        entry_b           <= fifo_data[ENTRY_B_LSB+:SAMPLE_W];
        entry_drops       <= fifo_drops;
      end
    end
  end

endmodule
