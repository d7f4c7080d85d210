// Bit-sync histograms of all channels in flops: 20 bins and a total per
// channel. An update counts one sign change at the given epoch and decides
// in the same cycle, so the decision pulse follows the update by one cycle.
// An aligned dump of a channel without a decision sets it at edge 0 with no
// decision pulse, because its dumps already end on symbol edges.
module mgn_lpa_bitsync (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire         update,
    input  wire         align,
    input  wire [  4:0] channel,
    input  wire [  4:0] epoch,
    input  wire [  7:0] count_min,
    output reg          decide,
    output reg  [  4:0] decide_ch,
    output reg  [  4:0] decide_ms,
    output reg          aligned,
    output wire [ 23:0] found,
    output wire [119:0] found_ms
);

  `include "mgn_defs.vh"
  `include "mgn_lpa_defs.vh"

  reg     [                LPA_BS_W-1:0] bs_bin_q      [0:MGN_CHANNELS*LPA_BS_BINS-1];
  reg     [                LPA_BS_W-1:0] bs_total_q    [            0:MGN_CHANNELS-1];
  reg     [            MGN_CHANNELS-1:0] bs_found_q;
  reg     [MGN_CHANNELS*LPA_EPOCH_W-1:0] bs_ms_q;

  wire    [                         8:0] bs_index;
  wire    [                LPA_BS_W-1:0] bs_bin_next;
  wire    [                LPA_BS_W-1:0] bs_total_next;
  wire    [                  LPA_BS_W:0] bs_bin_twice;
  wire                                   bs_min_met;
  wire                                   bs_decide;
  wire                                   bs_full;
  wire                                   bs_count;

  integer                                index;

  assign bs_index = channel * LPA_BS_BINS[8:0] + {4'd0, epoch};
  assign bs_count = update & ~bs_found_q[channel] & (epoch < LPA_BS_BINS[LPA_EPOCH_W-1:0]);
  assign bs_bin_next = bs_bin_q[bs_index] + 1'b1;
  assign bs_total_next = bs_total_q[channel] + 1'b1;
  assign bs_bin_twice = {bs_bin_next, 1'b0};
  assign bs_min_met = (bs_bin_next >= ((count_min == {LPA_BS_W{1'b0}}) ? 8'd1 : count_min));
  assign bs_decide = bs_min_met & (bs_bin_twice > {1'b0, bs_total_next});
  assign bs_full = (bs_total_next == {LPA_BS_W{1'b1}});

  assign found = bs_found_q;
  assign found_ms = bs_ms_q;

  // histograms
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < MGN_CHANNELS * LPA_BS_BINS; index = index + 1) begin
        bs_bin_q[index] <= {LPA_BS_W{1'b0}};
      end
      for (index = 0; index < MGN_CHANNELS; index = index + 1) begin
        bs_total_q[index] <= {LPA_BS_W{1'b0}};
      end
    end else if (clear) begin
      for (index = 0; index < LPA_BS_BINS; index = index + 1) begin
        bs_bin_q[channel*LPA_BS_BINS+index] <= {LPA_BS_W{1'b0}};
      end
      bs_total_q[channel] <= {LPA_BS_W{1'b0}};
    end else if (bs_count) begin
      if (bs_full && !bs_decide) begin
        for (index = 0; index < LPA_BS_BINS; index = index + 1) begin
          bs_bin_q[channel*LPA_BS_BINS+index] <= {LPA_BS_W{1'b0}};
        end
        bs_total_q[channel] <= {LPA_BS_W{1'b0}};
      end else begin
        bs_bin_q[bs_index]  <= bs_bin_next;
        bs_total_q[channel] <= bs_total_next;
      end
    end
  end

  // decisions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bs_found_q <= {MGN_CHANNELS{1'b0}};
      bs_ms_q    <= {(MGN_CHANNELS * LPA_EPOCH_W) {1'b0}};
      decide     <= 1'b0;
      decide_ch  <= {MGN_CH_W{1'b0}};
      decide_ms  <= {LPA_EPOCH_W{1'b0}};
      aligned    <= 1'b0;
    end else begin
      decide  <= 1'b0;
      aligned <= 1'b0;
      if (clear) begin
        bs_found_q[channel] <= 1'b0;
        bs_ms_q[channel*LPA_EPOCH_W+:LPA_EPOCH_W] <= {LPA_EPOCH_W{1'b0}};
      end else if (bs_count && bs_decide) begin
        bs_found_q[channel] <= 1'b1;
        bs_ms_q[channel*LPA_EPOCH_W+:LPA_EPOCH_W] <= epoch;
        decide <= 1'b1;
        decide_ch <= channel;
        decide_ms <= epoch;
      end else if (align && !bs_found_q[channel]) begin
        bs_found_q[channel] <= 1'b1;
        bs_ms_q[channel*LPA_EPOCH_W+:LPA_EPOCH_W] <= {LPA_EPOCH_W{1'b0}};
        aligned <= 1'b1;
      end
    end
  end

endmodule
