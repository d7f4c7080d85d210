// Ticks of a sample count at a rate's step, for the snapshot replay harnesses

  function automatic [TICK_W-1:0] ticks(input [3:0] rate_step, input [TICK_W-1:0] count);
    begin
`ifdef SNAP_STEP
      ticks = count * `SNAP_STEP;
`else
      case (rate_step)
        4'd10: ticks = {count[TICK_W-4:0], 3'd0} + {count[TICK_W-2:0], 1'b0};
        4'd5: ticks = {count[TICK_W-3:0], 2'd0} + count;
        default: ticks = count;
      endcase
`endif
    end
  endfunction

  function automatic [TICK_W+3:0] wide_ticks(input [3:0] rate_step, input [TICK_W-1:0] count);
    reg [TICK_W+3:0] wide_count;
    begin
      wide_count = {4'd0, count};
`ifdef SNAP_STEP
      wide_ticks = wide_count * `SNAP_STEP;
`else
      case (rate_step)
        4'd10: wide_ticks = (wide_count << 3) + (wide_count << 1);
        4'd5: wide_ticks = (wide_count << 2) + wide_count;
        default: wide_ticks = wide_count;
      endcase
`endif
    end
  endfunction
