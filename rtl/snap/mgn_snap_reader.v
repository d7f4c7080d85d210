// Snapshot replay reader. A window request is turned into the first sample
// number and tick of the current session by a small divider, then the reader
// fetches words ahead of its output, checking every read against the capture
// ticks in the read cycle, and streams one sample per clock. Errors are raised
// only after the samples of words already fetched have been delivered.

module mgn_snap_reader (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         req,
    input  wire [ 47:0] req_tick,
    input  wire [ 23:0] req_len,
    input  wire         cancel,
    output wire         out_valid,
    input  wire         out_ready,
    output wire [  1:0] out_i,
    output wire [  1:0] out_q,
    output wire         out_last,
    output wire [  1:0] out_err,
    input  wire         cap_running,
    input  wire         cap_session,
    input  wire         cap_rearm_wait,
    input  wire         cap_written,
    input  wire [ 47:0] cap_t0,
    input  wire [  3:0] cap_tick_step,
    input  wire [ 47:0] cap_last_tick,
    input  wire [ 47:0] cap_oldest_tick,
    input  wire         cap_start,
    output wire         rd_want,
    output wire [ 14:0] rd_addr,
    input  wire         rd_grant,
    input  wire [127:0] bank_rdata,
    output wire         busy,
    output wire         waiting,
    output wire [ 23:0] remain,
    output wire [  1:0] last_err
);

  `include "mgn_defs.vh"
  `include "mgn_tick.vh"

  localparam integer TICK_W = MGN_TICK_W;
  localparam integer LEN_W = 24;
  localparam integer ADDR_W = 15;
  localparam integer NUM_W = 18;
  localparam [4:0] DIV_LAST = 5'd23;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_DIVIDE = 3'd2;
  localparam [2:0] ST_FINISH = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_ERROR = 3'd5;
  localparam [2:0] ST_OFFSET = 3'd6;

  localparam [1:0] ERR_LAPPED = 2'd1;
  localparam [1:0] ERR_NO_DATA = 2'd2;
  localparam [1:0] ERR_GAP = 2'd3;

  reg  [       2:0] rd_state_q;
  reg  [TICK_W-1:0] rd_start_q;
  reg  [ LEN_W-1:0] rd_len_q;
  reg  [       3:0] rd_step_q;
  reg               rd_restart_q;
  reg  [       1:0] rd_err_code_q;
  reg               rd_err_pending_q;
  reg  [       1:0] rd_last_err_q;

  // session check
  wire              setup_session = cap_session && !cap_rearm_wait;
  wire              setup_waits = (rd_state_q == ST_SETUP) && cap_running && !setup_session;

  // setup: the start tick less T0, then plus R - 1, modulo 2^48; a sum that
  // is before zero in tick order means the window reaches back before the
  // session
  reg  [TICK_W-1:0] setup_diff_q;
  wire [TICK_W-1:0] setup_sum = setup_diff_q + {44'd0, rd_step_q - 4'd1};
  wire [TICK_W-1:0] setup_dividend = setup_sum;
  wire              setup_before_session = !mgn_tick_at_or_after(setup_sum, {TICK_W{1'b0}});

  // radix-4 divide by 5; for a 10-tick step the dividend is halved first
  reg  [TICK_W-1:0] div_dividend_q;
  reg               div_low_bit_q;
  reg  [       2:0] div_rem_q;
  reg  [ NUM_W-1:0] div_quot_q;
  reg  [       4:0] div_count_q;

  wire [       4:0] div_partial = {div_rem_q, div_dividend_q[TICK_W-1-:2]};
  reg  [       1:0] div_digit;
  reg  [       2:0] div_rem_next;

  // remainders stay below 5, so three bits of the difference are enough
  always @(*) begin
    if (div_partial >= 5'd15) begin
      div_digit    = 2'd3;
      div_rem_next = div_partial[2:0] - 3'd7;
    end else if (div_partial >= 5'd10) begin
      div_digit    = 2'd2;
      div_rem_next = div_partial[2:0] - 3'd2;
    end else if (div_partial >= 5'd5) begin
      div_digit    = 2'd1;
      div_rem_next = div_partial[2:0] - 3'd5;
    end else begin
      div_digit    = 2'd0;
      div_rem_next = div_partial[2:0];
    end
  end

  // first sample of the window: tick = start + (step - 1 - remainder)
  reg [3:0] finish_remainder;

  always @(*) begin
    case (rd_step_q)
      4'd10:   finish_remainder = {div_rem_q, div_low_bit_q};
      4'd5:    finish_remainder = {1'b0, div_rem_q};
      default: finish_remainder = 4'd0;
    endcase
  end

  wire [3:0] finish_offset = rd_step_q - 4'd1 - finish_remainder;
  wire [TICK_W-1:0] finish_tick = rd_start_q + {44'd0, finish_offset};
  wire [NUM_W-1:0] finish_number = (rd_step_q == 4'd1) ? div_dividend_q[NUM_W-1:0] : div_quot_q;

  // issue side
  reg [TICK_W-1:0] issue_tick_q;
  reg [ADDR_W-1:0] issue_addr_q;
  reg [2:0] issue_lane_q;
  reg [LEN_W-1:0] issue_remain_q;

  // in flight and buffer
  reg flight_s1_q;
  reg [2:0] flight_lane_s1_q;
  reg [1:0] flight_bank_s1_q;
  reg flight_s2_q;
  reg [2:0] flight_lane_s2_q;
  reg [1:0] flight_bank_s2_q;
  reg [31:0] buf_word_q[0:1];
  reg [2:0] buf_lane_q[0:1];
  reg buf_head_q;
  reg buf_tail_q;
  reg [1:0] buf_count_q;
  reg [LEN_W-1:0] out_remain_q;

  wire [1:0] slots_used = buf_count_q + {1'b0, flight_s1_q} + {1'b0, flight_s2_q};
  wire run = (rd_state_q == ST_RUN);
  wire issue_wants = run && !rd_err_pending_q && (issue_remain_q != 0) && (slots_used < 2'd2);

  // read-cycle checks against capture, in tick order
  wire check_restart = rd_restart_q || cap_start;
  wire check_lapped = cap_written && !mgn_tick_at_or_after(issue_tick_q, cap_oldest_tick);
  wire check_unwritten = !cap_written || !mgn_tick_at_or_after(cap_last_tick, issue_tick_q);
  wire check_ok = !check_restart && !check_lapped && !check_unwritten;
  wire issue_fire = issue_wants && check_ok && rd_grant;

  reg [1:0] check_err;

  always @(*) begin
    if (check_restart) check_err = ERR_GAP;
    else if (check_lapped) check_err = ERR_LAPPED;
    else if (check_unwritten && !cap_running) check_err = ERR_NO_DATA;
    else check_err = 2'd0;
  end

  wire issue_error = issue_wants && (check_err != 2'd0);

  // samples covered by this word and the tick of the next word's first sample
  wire [3:0] issue_span = 4'd8 - {1'b0, issue_lane_q};
  wire [LEN_W-1:0] issue_span_wide = {20'd0, issue_span};
  wire [LEN_W-1:0] issue_covered = (issue_remain_q < issue_span_wide) ? issue_remain_q : issue_span_wide;
  reg [7:0] issue_advance;

  always @(*) begin
    case (rd_step_q)
      4'd10:   issue_advance = {issue_span, 3'b000} + {3'b000, issue_span, 1'b0};
      4'd5:    issue_advance = {2'b00, issue_span, 2'b00} + {4'd0, issue_span};
      default: issue_advance = {4'd0, issue_span};
    endcase
  end

  // output side
  wire           buf_has = (buf_count_q != 2'd0);
  wire    [31:0] head_word = buf_word_q[buf_head_q];
  wire    [ 2:0] head_lane = buf_lane_q[buf_head_q];
  wire    [ 3:0] head_sample = head_word[{head_lane, 2'b00}+:4];
  wire           out_fire = run && buf_has && out_ready;
  wire           out_is_last = (out_remain_q == {{(LEN_W - 1) {1'b0}}, 1'b1});
  wire           head_pop = out_fire && ((head_lane == 3'd7) || out_is_last);
  wire           flight_arrive = flight_s2_q && run;
  wire           drained = !buf_has && !flight_s1_q && !flight_s2_q;

  integer        entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state_q       <= ST_IDLE;
      rd_start_q       <= {TICK_W{1'b0}};
      rd_len_q         <= {LEN_W{1'b0}};
      rd_step_q        <= 4'd1;
      rd_restart_q     <= 1'b0;
      rd_err_code_q    <= 2'd0;
      rd_err_pending_q <= 1'b0;
      rd_last_err_q    <= 2'd0;
      setup_diff_q     <= {TICK_W{1'b0}};
      div_dividend_q   <= {TICK_W{1'b0}};
      div_low_bit_q    <= 1'b0;
      div_rem_q        <= 3'd0;
      div_quot_q       <= {NUM_W{1'b0}};
      div_count_q      <= 5'd0;
      issue_tick_q     <= {TICK_W{1'b0}};
      issue_addr_q     <= {ADDR_W{1'b0}};
      issue_lane_q     <= 3'd0;
      issue_remain_q   <= {LEN_W{1'b0}};
      flight_s1_q      <= 1'b0;
      flight_lane_s1_q <= 3'd0;
      flight_bank_s1_q <= 2'd0;
      flight_s2_q      <= 1'b0;
      flight_lane_s2_q <= 3'd0;
      flight_bank_s2_q <= 2'd0;
      buf_head_q       <= 1'b0;
      buf_tail_q       <= 1'b0;
      buf_count_q      <= 2'd0;
      out_remain_q     <= {LEN_W{1'b0}};
      for (entry = 0; entry < 2; entry = entry + 1) begin
        buf_word_q[entry] <= 32'd0;
        buf_lane_q[entry] <= 3'd0;
      end
    end else begin
      rd_restart_q     <= rd_restart_q || cap_start;

      // read pipeline
      flight_s1_q      <= issue_fire;
      flight_lane_s1_q <= issue_lane_q;
      flight_bank_s1_q <= issue_addr_q[1:0];
      flight_s2_q      <= flight_s1_q;
      flight_lane_s2_q <= flight_lane_s1_q;
      flight_bank_s2_q <= flight_bank_s1_q;

      // buffer
      if (flight_arrive) begin
        buf_word_q[buf_tail_q] <= bank_rdata[{flight_bank_s2_q, 5'd0}+:32];
        buf_lane_q[buf_tail_q] <= flight_lane_s2_q;
        buf_tail_q             <= !buf_tail_q;
      end
      if (out_fire && !head_pop) begin
        buf_lane_q[buf_head_q] <= head_lane + 3'd1;
      end
      if (head_pop) begin
        buf_head_q <= !buf_head_q;
      end
      buf_count_q <= buf_count_q + {1'b0, flight_arrive} - {1'b0, head_pop};
      if (out_fire) begin
        out_remain_q <= out_remain_q - 1'b1;
      end

      // issue
      if (issue_fire) begin
        issue_addr_q   <= issue_addr_q + 1'b1;
        issue_lane_q   <= 3'd0;
        issue_tick_q   <= issue_tick_q + {40'd0, issue_advance};
        issue_remain_q <= issue_remain_q - issue_covered;
      end
      if (issue_error) begin
        rd_err_pending_q <= 1'b1;
        rd_err_code_q    <= check_err;
      end

      case (rd_state_q)
        ST_IDLE: begin
          if (req) begin
            out_remain_q <= req_len;
          end
          if (req && (req_len != {LEN_W{1'b0}})) begin
            rd_state_q       <= ST_SETUP;
            rd_start_q       <= req_tick;
            rd_len_q         <= req_len;
            rd_err_pending_q <= 1'b0;
          end
        end

        ST_SETUP: begin
          rd_restart_q <= 1'b0;
          rd_step_q    <= cap_tick_step;
          setup_diff_q <= rd_start_q - cap_t0;
          // A re-armed capture hides the old session until its first sample.
          if (setup_session) begin
            rd_state_q <= ST_OFFSET;
          end else if (!cap_running) begin
            rd_err_code_q <= ERR_NO_DATA;
            rd_last_err_q <= ERR_NO_DATA;
            rd_state_q    <= ST_ERROR;
          end
        end

        ST_OFFSET: begin
          if (setup_before_session) begin
            rd_err_code_q <= ERR_GAP;
            rd_last_err_q <= ERR_GAP;
            rd_state_q    <= ST_ERROR;
          end else begin
            div_dividend_q <= (rd_step_q == 4'd10) ? {1'b0, setup_dividend[TICK_W-1:1]} :
                setup_dividend;
            div_low_bit_q <= setup_dividend[0];
            div_rem_q <= 3'd0;
            div_count_q <= 5'd0;
            rd_state_q <= ST_DIVIDE;
          end
        end

        ST_DIVIDE: begin
          if (rd_step_q == 4'd1) begin
            rd_state_q <= ST_FINISH;
          end else begin
            div_dividend_q <= {div_dividend_q[TICK_W-3:0], 2'b00};
            div_rem_q      <= div_rem_next;
            div_quot_q     <= {div_quot_q[NUM_W-3:0], div_digit};
            div_count_q    <= div_count_q + 5'd1;
            if (div_count_q == DIV_LAST) begin
              rd_state_q <= ST_FINISH;
            end
          end
        end

        ST_FINISH: begin
          issue_tick_q <= finish_tick;
          issue_addr_q <= finish_number[NUM_W-1:3];
          issue_lane_q <= finish_number[2:0];
          issue_remain_q <= rd_len_q;
          rd_state_q <= ST_RUN;
        end

        ST_RUN: begin
          if (out_fire && out_is_last) begin
            rd_state_q <= ST_IDLE;
          end else if (rd_err_pending_q && drained) begin
            rd_last_err_q <= rd_err_code_q;
            rd_state_q    <= ST_ERROR;
          end
        end

        ST_ERROR: rd_state_q <= ST_IDLE;

        default: rd_state_q <= ST_IDLE;
      endcase

      if (cancel && rd_state_q != ST_ERROR) begin
        rd_state_q       <= ST_IDLE;
        rd_err_pending_q <= 1'b0;
        flight_s1_q      <= 1'b0;
        flight_s2_q      <= 1'b0;
        buf_count_q      <= 2'd0;
        buf_head_q       <= 1'b0;
        buf_tail_q       <= 1'b0;
        issue_remain_q   <= {LEN_W{1'b0}};
        out_remain_q     <= {LEN_W{1'b0}};
      end
    end
  end

  assign out_valid = run && buf_has;
  assign out_i = head_sample[1:0];
  assign out_q = head_sample[3:2];
  assign out_last = out_is_last;
  assign out_err = (rd_state_q == ST_ERROR) ? rd_err_code_q : 2'd0;
  assign rd_want = issue_wants && check_ok;
  assign rd_addr = issue_addr_q;
  assign busy = (rd_state_q != ST_IDLE);
  assign waiting = setup_waits ||
      (issue_wants && !check_restart && !check_lapped && check_unwritten && cap_running);
  assign remain = out_remain_q;
  assign last_err = rd_last_err_q;

endmodule
