// R times a sample distance equals the difference of the multiples, in the
// widths and with the operators of the replay harness
module mgn_snap_formal_scale (
    input wire        clk_core,
    input wire [47:0] commit_num,
    input wire [47:0] number
);

  localparam integer TICK_W = 48;

  wire [TICK_W+3:0] sample_distance = {4'd0, commit_num} - 52'd1 - {4'd0, number};
  wire [TICK_W+3:0] scaled_distance = sample_distance * `SNAP_STEP;
  wire [TICK_W+3:0] commit_span = {4'd0, commit_num} * `SNAP_STEP;
  wire [TICK_W+3:0] number_span = {4'd0, number} * `SNAP_STEP;
  wire [TICK_W+3:0] step_wide = {48'd0, `SNAP_STEP};

  always @(posedge clk_core) begin
    scale_linear : assert (scaled_distance == commit_span - step_wide - number_span);
  end

endmodule
