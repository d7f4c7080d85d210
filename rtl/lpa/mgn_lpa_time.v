// Receiver time base. Arming rounds the start tick up to 9 modulo 10 with a
// sequential remainder, then offers one epoch tick at a time to tracking and
// steps it by the period when tracking reports the epoch latched. Both stay
// on the 9-modulo-10 grid across the tick wrap (mgn_tick.vh).
module mgn_lpa_time (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire        arm,
    input  wire [47:0] start_tick,
    input  wire [31:0] period,
    input  wire        gap_a,
    input  wire        gap_b,
    input  wire        broken_clear,
    input  wire        trk_epoch_done,
    output wire [47:0] lpa_epoch_tick,
    output wire        lpa_epoch_arm,
    output wire [47:0] epoch_last,
    output wire [31:0] epoch_count,
    output wire        broken,
    output wire        epoch_event,
    output wire        broken_event
);

  `include "mgn_defs.vh"
  `include "mgn_lpa_defs.vh"
  `include "mgn_tick.vh"

  localparam integer MOD_W = 4;

  reg                   time_rounding_q;
  reg                   time_armed_q;
  reg  [MGN_TICK_W-1:0] time_start_q;
  reg  [MGN_TICK_W-1:0] time_next_q;
  reg  [MGN_TICK_W-1:0] time_last_q;
  reg  [          31:0] time_count_q;
  reg                   time_broken_q;

  wire                  time_mod_done;
  wire [MGN_TICK_W-1:0] time_mod_quot;
  wire [     MOD_W-1:0] time_mod_rem;
  wire [          31:0] time_period;
  wire [MGN_TICK_W-1:0] time_step;
  wire                  time_epoch;
  wire                  time_gap;

  assign time_period = (period == 32'd0) ? 32'd1 : period;
  assign time_step = {{(MGN_TICK_W - 35) {1'b0}}, time_period, 3'b000}
      + {{(MGN_TICK_W - 33) {1'b0}}, time_period, 1'b0};
  assign time_epoch = time_armed_q & trk_epoch_done;
  assign time_gap = gap_a | gap_b;

  assign lpa_epoch_tick = time_next_q;
  assign lpa_epoch_arm = time_armed_q;
  assign epoch_last = time_last_q;
  assign epoch_count = time_count_q;
  assign broken = time_broken_q;
  assign epoch_event = time_epoch;
  assign broken_event = time_gap;

  mgn_lpa_div #(
      .NUM_W(MGN_TICK_W),
      .DEN_W(MOD_W)
  ) u_mod (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (arm),
      .numerator  (start_tick),
      .denominator(LPA_EPOCH_MOD[MOD_W-1:0]),
      .done       (time_mod_done),
      .quotient   (time_mod_quot),
      .remainder  (time_mod_rem)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_rounding_q <= 1'b0;
      time_armed_q    <= 1'b0;
      time_start_q    <= {MGN_TICK_W{1'b0}};
      time_next_q     <= {MGN_TICK_W{1'b0}};
      time_last_q     <= {MGN_TICK_W{1'b0}};
      time_count_q    <= 32'd0;
      time_broken_q   <= 1'b0;
    end else begin
      // arming
      if (!enable) begin
        time_rounding_q <= 1'b0;
        time_armed_q    <= 1'b0;
      end else if (arm) begin
        time_rounding_q <= 1'b1;
        time_armed_q    <= 1'b0;
        time_start_q    <= start_tick;
      end else if (time_rounding_q && time_mod_done) begin
        time_rounding_q <= 1'b0;
        time_armed_q    <= 1'b1;
        time_next_q     <= mgn_tick_grid_add(time_start_q,
                                             {{(MGN_TICK_W - MOD_W) {1'b0}}, 4'd9 - time_mod_rem});
      end else if (time_epoch) begin
        time_next_q <= mgn_tick_grid_add(time_next_q, time_step);
      end

      // completed epochs
      if (time_epoch) begin
        time_last_q  <= time_next_q;
        time_count_q <= time_count_q + 1'b1;
      end

      // broken flag: a new gap wins over a clearing write
      if (time_gap) begin
        time_broken_q <= 1'b1;
      end else if (broken_clear) begin
        time_broken_q <= 1'b0;
      end
    end
  end

endmodule
