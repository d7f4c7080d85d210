// Per-channel bookkeeping of the loop-assist engine. We note which channels
// have been seen and with which generation, and the generation that an
// OVERRIDE change began, and tell the engine whether the dump in hand
// reseeds its channel and whether that generation keeps its bit sync.
module mgn_lpa_chan (
    input  wire        clk,
    input  wire        rst_n,
    // dump in hand
    input  wire        load,
    input  wire [ 4:0] dump_ch,
    input  wire [ 3:0] dump_gen,
    output wire        reseed,
    output wire        carry,
    // generations from OVERRIDE changes and hand-offs
    input  wire [95:0] trk_gen,
    input  wire        bump_valid,
    input  wire [ 4:0] bump_ch,
    input  wire        taken_valid,
    input  wire [ 4:0] taken_ch,
    // status
    output wire [23:0] status_seen,
    output wire [95:0] status_gen
);

  `include "mgn_defs.vh"
  `include "mgn_lpa_defs.vh"

  reg  [          MGN_CHANNELS-1:0] chan_seen_q;
  reg  [MGN_CHANNELS*MGN_GEN_W-1:0] chan_gen_q;
  reg  [MGN_CHANNELS*MGN_GEN_W-1:0] chan_ovr_gen_q;
  reg  [          MGN_CHANNELS-1:0] chan_ovr_valid_q;

  wire [             MGN_GEN_W-1:0] bump_gen_next;

  assign reseed = ~chan_seen_q[dump_ch] | (chan_gen_q[dump_ch*MGN_GEN_W+:MGN_GEN_W] != dump_gen);

  // a generation that only an OVERRIDE change started keeps its bit sync
  assign carry = chan_ovr_valid_q[dump_ch] & chan_seen_q[dump_ch]
      & (chan_ovr_gen_q[dump_ch*MGN_GEN_W+:MGN_GEN_W] == dump_gen);
  assign bump_gen_next = (chan_ovr_valid_q[bump_ch]
      ? chan_ovr_gen_q[bump_ch*MGN_GEN_W+:MGN_GEN_W]
      : trk_gen[bump_ch*MGN_GEN_W+:MGN_GEN_W]) + 1'b1;

  assign status_seen = chan_seen_q;
  assign status_gen = chan_gen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_seen_q      <= {MGN_CHANNELS{1'b0}};
      chan_gen_q       <= {(MGN_CHANNELS * MGN_GEN_W) {1'b0}};
      chan_ovr_gen_q   <= {(MGN_CHANNELS * MGN_GEN_W) {1'b0}};
      chan_ovr_valid_q <= {MGN_CHANNELS{1'b0}};
    end else begin
      if (load && reseed) begin
        chan_ovr_valid_q[dump_ch] <= 1'b0;
        chan_seen_q[dump_ch] <= 1'b1;
        chan_gen_q[dump_ch*MGN_GEN_W+:MGN_GEN_W] <= dump_gen;
      end

      // a bump in the cycle of a reseed or a hand-off wins
      if (taken_valid) begin
        chan_ovr_valid_q[taken_ch] <= 1'b0;
      end
      if (bump_valid) begin
        chan_ovr_gen_q[bump_ch*MGN_GEN_W+:MGN_GEN_W] <= bump_gen_next;
        chan_ovr_valid_q[bump_ch] <= 1'b1;
      end
    end
  end

endmodule
