// Reader invariants for the snapshot induction run, at any tick step
module mgn_snap_formal_reader (
    input  wire        clk_core,
    input  wire        core_rst_n,
    input  wire [47:0] tick_base,
    input  wire [47:0] cap_t0,
    input  wire        cap_start,
    input  wire [ 3:0] cap_step,
    input  wire [ 2:0] rd_state,
    input  wire        rd_restart,
    input  wire [ 3:0] rd_step,
    input  wire [47:0] rd_start,
    input  wire [47:0] setup_diff,
    input  wire [47:0] div_dividend,
    input  wire        div_low_bit,
    input  wire [ 2:0] div_rem,
    input  wire [17:0] div_quot,
    input  wire [ 4:0] div_count,
    input  wire [ 1:0] div_digit,
    input  wire [47:0] setup_sum,
    input  wire        issue_fire,
    input  wire [ 3:0] issue_span,
    input  wire [47:0] issue_tick,
    input  wire [14:0] issue_addr,
    input  wire [ 2:0] issue_lane,
    input  wire        cap_written,
    input  wire [47:0] cap_last,
    input  wire [47:0] commit_num,
    output wire        reader_ok
);

  localparam integer TICK_W = 48;
  localparam [2:0] ST_DIVIDE = 3'd2;
  localparam [2:0] ST_FINISH = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_OFFSET = 3'd6;
  localparam [TICK_W-1:0] TICK_CEILING = 48'h7FFF_FFFF_FFFF;

  `include "mgn_snap_formal_ticks.svh"

  // ticks from the harness's base (mgn_snap_formal)
  function automatic [TICK_W-1:0] rel(input [TICK_W-1:0] tick);
    rel = tick - tick_base;
  endfunction

  // The dividend as the divider took it, the quotient digits at full width
  // and the full sample number of the next word to fetch.
  reg  [TICK_W-1:0] dividend_q;
  reg  [TICK_W-1:0] quotient_q;
  reg  [TICK_W-1:0] number_q;

  wire [TICK_W-1:0] dividend_taken = (rd_step == 4'd10) ? {1'b0, setup_sum[TICK_W-1:1]} : setup_sum;
  wire [TICK_W-1:0] first_number = (rd_step == 4'd1) ? div_dividend : quotient_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      dividend_q <= {TICK_W{1'b0}};
      quotient_q <= {TICK_W{1'b0}};
      number_q   <= {TICK_W{1'b0}};
    end else begin
      if (rd_state == ST_OFFSET) begin
        dividend_q <= dividend_taken;
        quotient_q <= {TICK_W{1'b0}};
      end
      if (rd_state == ST_DIVIDE && rd_step != 4'd1) begin
        quotient_q <= {quotient_q[TICK_W-3:0], div_digit};
      end
      if (rd_state == ST_FINISH) begin
        number_q <= first_number;
      end else if (issue_fire) begin
        number_q <= number_q + {44'd0, issue_span};
      end
    end
  end

  // The reader still works from the T0 it took in setup. The start offset is
  // taken modulo 2^48, as the reader takes it.
  wire same_session = !rd_restart && !cap_start;
  wire [TICK_W-1:0] start_offset = rd_start - cap_t0 + {44'd0, rd_step - 4'd1};
  // The divider's relations at each step count, written with constant
  // shifts: after c steps the top 2c bits of the dividend equal five times
  // the quotient so far plus the remainder.
  reg radix_ok;
  integer count;

  always @(*) begin
    radix_ok = div_count <= 5'd24 && div_rem < 3'd5 &&
        (rd_step != 4'd10 || div_low_bit == start_offset[0]);
    for (count = 0; count <= 24; count = count + 1) begin
      if (div_count == count[4:0]) begin
        radix_ok = radix_ok && div_dividend == dividend_q << (2 * count) &&
            {4'd0, dividend_q >> (TICK_W - 2 * count)} ==
            ({4'd0, quotient_q} << 2) + {4'd0, quotient_q} + {49'd0, div_rem} &&
            quotient_q >> (2 * count) == {TICK_W{1'b0}} &&
            ((div_quot ^ quotient_q[17:0]) & ((18'd1 << (2 * count)) - 18'd1)) == 18'd0;
      end
    end
  end

  wire [TICK_W+3:0] number_span = wide_ticks(rd_step, number_q);
  wire step_ok = rd_step == 4'd1 || rd_step == 4'd5 || rd_step == 4'd10;
  wire offset_ok = setup_diff == rd_start - cap_t0 && rd_step == cap_step;
  wire taken_ok = start_offset[TICK_W-1] == 1'b0 && rd_step == cap_step &&
      dividend_q == ((rd_step == 4'd10) ? {1'b0, start_offset[TICK_W-1:1]} : start_offset);
  wire plain_ok = div_dividend == dividend_q;
  wire issue_ok = rd_step == cap_step && issue_tick == cap_t0 + ticks(rd_step, number_q) &&
      number_q[17:0] == {issue_addr, issue_lane} && number_span[TICK_W+3:TICK_W] == 4'd0;

  wire divider_on = (rd_state == ST_DIVIDE || rd_state == ST_FINISH) && same_session;
  wire ok_reader_step = step_ok;
  wire ok_reader_offset = !(rd_state == ST_OFFSET && same_session) || offset_ok;
  wire ok_reader_taken = !divider_on || taken_ok;
  wire ok_reader_plain = !(divider_on && rd_step == 4'd1) || plain_ok;
  wire ok_reader_radix = !(divider_on && rd_step != 4'd1) || radix_ok;
  wire ok_reader_count = rd_state != ST_DIVIDE || div_count <= 5'd23;
  wire ok_reader_finish = !(rd_state == ST_FINISH && rd_step != 4'd1) || div_count == 5'd24;
  wire ok_reader_issue = !(rd_state == ST_RUN && same_session) || issue_ok;

  assign reader_ok = ok_reader_step && ok_reader_offset && ok_reader_taken && ok_reader_plain &&
      ok_reader_radix && ok_reader_count && ok_reader_finish && ok_reader_issue;

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      inv_reader_step : assert (ok_reader_step);
      inv_reader_offset : assert (ok_reader_offset);
      inv_reader_taken : assert (ok_reader_taken);
      inv_reader_plain : assert (ok_reader_plain);
      inv_reader_radix : assert (ok_reader_radix);
      inv_reader_count : assert (ok_reader_count);
      inv_reader_finish : assert (ok_reader_finish);
      inv_reader_issue : assert (ok_reader_issue);
    end
  end

  // Distance to the newest written sample, in ticks and in samples. It follows
  // from the issue and capture invariants within one state, and it hands the
  // replay proof a multiple of one variable, where comparing two multiples of
  // R took the solvers minutes. Measured from the base, a window that runs
  // on past 2^48 ticks from it wraps its issue tick below T0, so the lemma
  // holds only for ticks at or above T0, which are the only ones read.
  wire [TICK_W+3:0] tick_distance = {4'd0, rel(cap_last)} - {4'd0, rel(issue_tick)};
  wire [TICK_W+3:0] sample_distance = {4'd0, commit_num} - 52'd1 - {4'd0, number_q};
  reg  [TICK_W+3:0] scaled_distance;

  always @(*) begin
`ifdef SNAP_STEP
    scaled_distance = sample_distance * `SNAP_STEP;
`else
    case (rd_step)
      4'd10: scaled_distance = (sample_distance << 3) + (sample_distance << 1);
      4'd5: scaled_distance = (sample_distance << 2) + sample_distance;
      default: scaled_distance = sample_distance;
    endcase
`endif
  end

  wire in_window = rd_state == ST_RUN && same_session && rel(issue_tick) >= rel(cap_t0);

  // R times a difference is the difference of the multiples. This holds for
  // any values and has its own job, so the other jobs may assume it. With
  // the multiples written as in the exact lemmas, the distance lemma then
  // needs no multiplier reasoning of its own.
  wire [TICK_W+3:0] commit_span = wide_ticks(rd_step, commit_num);
`ifdef SNAP_STEP
  wire [TICK_W+3:0] step_wide = {48'd0, `SNAP_STEP};
`else
  wire [TICK_W+3:0] step_wide = {48'd0, rd_step};
`endif
  wire scale_linear = scaled_distance == commit_span - step_wide - number_span;

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      lemma_reader_scale : assert (scale_linear);
      lemma_reader_exact :
      assert (!in_window || {4'd0, rel(issue_tick)} == {4'd0, rel(cap_t0)} + number_span);
      lemma_reader_distance :
      assert (!(in_window && cap_written) || tick_distance == scaled_distance);
    end
  end

  // A granted read lies in the window. Its read check found the tick at or
  // after the oldest held tick in tick order, and the oldest held tick is
  // never before T0 and lies, like LAST_TICK, less than 2^47 ticks from the
  // base, so a tick that wrapped below T0 from the base fails that check.
  always @(posedge clk_core) begin
    if (core_rst_n) begin
      lemma_reader_in_window : assert (!issue_fire || in_window);
    end
  end

endmodule
