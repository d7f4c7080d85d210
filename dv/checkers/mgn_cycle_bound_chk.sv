// Cycle count from a start event to its end, held to a bound

// A start restarts the count from zero and wins over a stop in the same cycle, so
// a checker that must not restart a running count masks its start with counting.
module mgn_cycle_bound_chk #(
    parameter int    Bound   = 0,
    parameter string Waiting = "",
    parameter string Since   = ""
) (
    input  logic clk_core,
    input  logic core_rst_n,
    input  logic start,
    input  logic stop,
    input  logic check,
    output logic counting
);

  int cycles_q;

  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      counting <= 1'b0;
      cycles_q <= 0;
    end else if (start) begin
      counting <= 1'b1;
      cycles_q <= 0;
    end else if (stop) begin
      counting <= 1'b0;
    end else if (counting) begin
      cycles_q <= cycles_q + 1;
    end
  end

  held :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      !counting || !check || cycles_q <= Bound)
  else $error("%s %0d cycles after %s", Waiting, cycles_q + 1, Since);

  cover_checked :
  cover property (@(posedge clk_core) disable iff (!core_rst_n) counting && check);

endmodule
