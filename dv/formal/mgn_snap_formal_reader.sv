// Reader invariants for the one-tick-step induction run
module mgn_snap_formal_reader (
    input wire        clk_core,
    input wire        core_rst_n,
    input wire [47:0] cap_t0,
    input wire        cap_start,
    input wire [ 2:0] rd_state,
    input wire        rd_restart,
    input wire [ 3:0] rd_step,
    input wire [47:0] rd_start,
    input wire [48:0] setup_diff,
    input wire [47:0] div_dividend,
    input wire [47:0] issue_tick,
    input wire [14:0] issue_addr,
    input wire [ 2:0] issue_lane
);

  localparam [2:0] ST_DIVIDE = 3'd2;
  localparam [2:0] ST_FINISH = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_OFFSET = 3'd6;

  // The reader still works from the T0 it took in setup.
  wire        same_session = !rd_restart && !cap_start;
  wire [47:0] start_offset = rd_start - cap_t0;
  wire [47:0] issue_offset = issue_tick - cap_t0;

  wire        offset_ok = setup_diff == {1'b0, rd_start} - {1'b0, cap_t0};
  wire        divide_ok = rd_start >= cap_t0 && div_dividend == start_offset;
  wire        issue_ok = issue_tick >= cap_t0 && issue_offset[17:0] == {issue_addr, issue_lane};

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      inv_reader_step : assert (rd_step == 4'd1);
      inv_reader_offset : assert (!(rd_state == ST_OFFSET && same_session) || offset_ok);
      inv_reader_divide :
      assert (!((rd_state == ST_DIVIDE || rd_state == ST_FINISH) && same_session) || divide_ok);
      inv_reader_issue : assert (!(rd_state == ST_RUN && same_session) || issue_ok);
    end
  end

endmodule
