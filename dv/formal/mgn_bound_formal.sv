// Cycles spent in a phase, asserted to stay within a bound
module mgn_bound_formal #(
    parameter integer BOUND   = 0,
    parameter integer COUNT_W = 8,
    parameter integer CHECKED = 1
) (
    input  wire               clk_core,
    input  wire               core_rst_n,
    input  wire               phase_clear,
    input  wire               phase_end,
    input  wire               phase_begin,
    output reg                phase_on,
    output reg  [COUNT_W-1:0] phase_cycles
);

  // A clear ends the phase and zeroes the count, an end keeps the count and
  // a begin restarts it, in this order of priority.
  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      phase_on     <= 1'b0;
      phase_cycles <= {COUNT_W{1'b0}};
    end else if (phase_clear) begin
      phase_on     <= 1'b0;
      phase_cycles <= {COUNT_W{1'b0}};
    end else if (phase_end) begin
      phase_on <= 1'b0;
    end else if (phase_begin) begin
      phase_on     <= 1'b1;
      phase_cycles <= {COUNT_W{1'b0}};
    end else if (phase_on) begin
      phase_cycles <= phase_cycles + 1'b1;
    end
  end

  generate
    if (CHECKED != 0) begin : g_check
      always @(posedge clk_core) begin
        if (core_rst_n) begin
          bounded : assert (!phase_on || phase_cycles <= BOUND);
        end
      end
    end
  endgenerate

endmodule
