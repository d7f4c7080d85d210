// Level histogram of one stream: 16 bins each for I and Q over a window.
// A completed window is copied to the read-out set unless firmware still
// holds the previous one, in which case it is dropped.
module mgn_fe_hist (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         sample_valid,
    input  wire [  3:0] bin_i,
    input  wire [  3:0] bin_q,
    input  wire [ 19:0] window,
    input  wire         restart,
    input  wire         release_held,
    output reg          held,
    output reg          done,
    output wire [639:0] readout,
    output wire [ 19:0] fill
);

  localparam integer BINS = 16;
  localparam integer COUNT_W = 20;

  reg  [COUNT_W-1:0] count_i_q     [0:BINS-1];
  reg  [COUNT_W-1:0] count_q_q     [0:BINS-1];
  reg  [COUNT_W-1:0] readout_i_q   [0:BINS-1];
  reg  [COUNT_W-1:0] readout_q_q   [0:BINS-1];
  reg  [COUNT_W-1:0] window_fill_q;

  wire [COUNT_W-1:0] count_base_i  [0:BINS-1];
  wire [COUNT_W-1:0] count_base_q  [0:BINS-1];
  wire [COUNT_W-1:0] fill_base;
  wire               hist_on;
  wire               hist_count;
  wire               window_last;
  wire               window_copy;

  // A restart counts the sample of its own cycle as the first of the new
  // window, so the settings write that causes it loses no sample.
  assign hist_on     = (window != {COUNT_W{1'b0}});
  assign hist_count  = sample_valid && hist_on;
  assign fill_base   = restart ? {COUNT_W{1'b0}} : window_fill_q;
  assign window_last = (fill_base + 1'b1 == window);
  assign window_copy = hist_count && window_last && !held;

  assign fill        = window_fill_q;

  // working counts
  integer bin;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_fill_q <= {COUNT_W{1'b0}};
      for (bin = 0; bin < BINS; bin = bin + 1) begin
        count_i_q[bin] <= {COUNT_W{1'b0}};
        count_q_q[bin] <= {COUNT_W{1'b0}};
      end
    end else if (hist_count && window_last) begin
      window_fill_q <= {COUNT_W{1'b0}};
      for (bin = 0; bin < BINS; bin = bin + 1) begin
        count_i_q[bin] <= {COUNT_W{1'b0}};
        count_q_q[bin] <= {COUNT_W{1'b0}};
      end
    end else if (hist_count) begin
      window_fill_q <= fill_base + 1'b1;
      for (bin = 0; bin < BINS; bin = bin + 1) begin
        count_i_q[bin] <= count_base_i[bin] + {{(COUNT_W - 1) {1'b0}}, bin_i == bin[3:0]};
        count_q_q[bin] <= count_base_q[bin] + {{(COUNT_W - 1) {1'b0}}, bin_q == bin[3:0]};
      end
    end else if (restart) begin
      window_fill_q <= {COUNT_W{1'b0}};
      for (bin = 0; bin < BINS; bin = bin + 1) begin
        count_i_q[bin] <= {COUNT_W{1'b0}};
        count_q_q[bin] <= {COUNT_W{1'b0}};
      end
    end
  end

  // read-out copy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bin = 0; bin < BINS; bin = bin + 1) begin
        readout_i_q[bin] <= {COUNT_W{1'b0}};
        readout_q_q[bin] <= {COUNT_W{1'b0}};
      end
    end else if (window_copy) begin
      for (bin = 0; bin < BINS; bin = bin + 1) begin
        readout_i_q[bin] <= count_base_i[bin] + {{(COUNT_W - 1) {1'b0}}, bin_i == bin[3:0]};
        readout_q_q[bin] <= count_base_q[bin] + {{(COUNT_W - 1) {1'b0}}, bin_q == bin[3:0]};
      end
    end
  end

  // held flag, a copy wins over a release in the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= window_copy;
      if (window_copy) begin
        held <= 1'b1;
      end else if (release_held) begin
        held <= 1'b0;
      end
    end
  end

  genvar index;
  generate
    for (index = 0; index < BINS; index = index + 1) begin : g_base
      assign count_base_i[index] = restart ? {COUNT_W{1'b0}} : count_i_q[index];
      assign count_base_q[index] = restart ? {COUNT_W{1'b0}} : count_q_q[index];
    end
    for (index = 0; index < BINS; index = index + 1) begin : g_readout
      assign readout[index*COUNT_W+:COUNT_W]        = readout_i_q[index];
      assign readout[(BINS+index)*COUNT_W+:COUNT_W] = readout_q_q[index];
    end
  endgenerate

endmodule
