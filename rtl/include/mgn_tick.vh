// Mindelo-GNSS tick order (doc/interface.rst, Tick order).
// Included inside the body of every module that compares or rounds ticks,
// after mgn_defs.vh; holds functions only.
//
// A tick counts modulo 2^48. Tick a is at or after tick b when the 48-bit
// difference a - b is below 2^47, which is the true order of the two while
// they lie less than 2^47 ticks (79 days) apart. No unit compares ticks with
// plain unsigned operators.

function mgn_tick_at_or_after;
  input [MGN_TICK_W-1:0] tick_a;
  input [MGN_TICK_W-1:0] tick_b;
  reg [MGN_TICK_W-1:0] tick_diff;
  begin
    tick_diff = tick_a - tick_b;
    mgn_tick_at_or_after = !tick_diff[MGN_TICK_W-1];
  end
endfunction

// tick + step on the grid of ticks that are 9 modulo 10, where every stream
// rate has a sample: 2^48 is 6 modulo 10, so a sum that passes 2^48 moves on
// by 6 to the next tick of the grid
function [MGN_TICK_W-1:0] mgn_tick_grid_add;
  input [MGN_TICK_W-1:0] tick;
  input [MGN_TICK_W-1:0] step;
  reg [MGN_TICK_W:0] tick_sum;
  begin
    tick_sum = {1'b0, tick} + {1'b0, step};
    mgn_tick_grid_add = tick_sum[MGN_TICK_W-1:0] +
        (tick_sum[MGN_TICK_W] ? {{(MGN_TICK_W - 3) {1'b0}}, 3'd6} : {MGN_TICK_W{1'b0}});
  end
endfunction
