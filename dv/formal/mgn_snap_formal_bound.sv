// Replay reader end-of-read and cancel bounds, on one reader with free capture
module mgn_snap_formal_bound (
    input wire         clk,
    input wire         rst_n,
    input wire         req,
    input wire [ 47:0] req_tick,
    input wire [ 23:0] req_len,
    input wire         cancel,
    input wire         out_ready,
    input wire         cap_running,
    input wire         cap_session,
    input wire         cap_rearm_wait,
    input wire         cap_written,
    input wire [ 47:0] cap_t0,
    input wire [  3:0] cap_tick_step,
    input wire [ 47:0] cap_last_tick,
    input wire [ 47:0] cap_oldest_tick,
    input wire         cap_start,
    input wire         rd_grant,
    input wire [127:0] bank_rdata
);

  localparam integer LEN_W = 24;
  localparam integer COUNT_W = 26;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_DIVIDE = 3'd2;
  localparam [2:0] ST_FINISH = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_ERROR = 3'd5;
  localparam [2:0] ST_OFFSET = 3'd6;

  wire       out_valid;
  wire       out_last;
  wire [1:0] out_err;
  wire       rd_want;
  wire       busy;
  wire       waiting;

  mgn_snap_reader u_reader (
      .clk            (clk),
      .rst_n          (rst_n),
      .req            (req),
      .req_tick       (req_tick),
      .req_len        (req_len),
      .cancel         (cancel),
      .out_valid      (out_valid),
      .out_ready      (out_ready),
      .out_i          (),
      .out_q          (),
      .out_last       (out_last),
      .out_err        (out_err),
      .cap_running    (cap_running),
      .cap_session    (cap_session),
      .cap_rearm_wait (cap_rearm_wait),
      .cap_written    (cap_written),
      .cap_t0         (cap_t0),
      .cap_tick_step  (cap_tick_step),
      .cap_last_tick  (cap_last_tick),
      .cap_oldest_tick(cap_oldest_tick),
      .cap_start      (cap_start),
      .rd_want        (rd_want),
      .rd_addr        (),
      .rd_grant       (rd_grant),
      .bank_rdata     (bank_rdata),
      .busy           (busy),
      .waiting        (waiting),
      .remain         (),
      .last_err       ()
  );

  // reset in the first cycle only
  reg formal_init_q = 1'b1;

  always @(posedge clk) formal_init_q <= 1'b0;

  always @(*) begin
    assume (rst_n == !formal_init_q);
    assume (cap_tick_step == 4'd1 || cap_tick_step == 4'd5 || cap_tick_step == 4'd10);
  end

  // probes
  wire [2:0] state = u_reader.rd_state_q;
  wire [3:0] step = u_reader.rd_step_q;
  wire [LEN_W-1:0] length = u_reader.rd_len_q;
  wire [4:0] div_count = u_reader.div_count_q;
  wire [LEN_W-1:0] issue_remain = u_reader.issue_remain_q;
  wire [LEN_W-1:0] out_remain = u_reader.out_remain_q;
  wire [2:0] issue_lane = u_reader.issue_lane_q;
  wire err_pending = u_reader.rd_err_pending_q;
  wire flight_s1 = u_reader.flight_s1_q;
  wire flight_s2 = u_reader.flight_s2_q;
  wire [2:0] flight_lane_s1 = u_reader.flight_lane_s1_q;
  wire [2:0] flight_lane_s2 = u_reader.flight_lane_s2_q;
  wire [1:0] buf_count = u_reader.buf_count_q;
  wire buf_head = u_reader.buf_head_q;
  wire buf_tail = u_reader.buf_tail_q;
  wire [2:0] head_lane = u_reader.buf_lane_q[buf_head];
  wire [2:0] second_lane = u_reader.buf_lane_q[!buf_head];

  // A cycle in which the reader is held up from outside: capture has not
  // written what it needs, it lost its bank, or the consumer is not ready.
  wire setup_wait = state == ST_SETUP && cap_running && !(cap_session && !cap_rearm_wait);
  wire stall = waiting || setup_wait || (rd_want && !rd_grant) || (out_valid && !out_ready);

  // read tracking
  wire accept = !busy && req && req_len != {LEN_W{1'b0}} && !cancel;
  reg tracking_q;
  reg clean_q;
  reg [COUNT_W-1:0] elapsed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      clean_q    <= 1'b0;
      elapsed_q  <= {COUNT_W{1'b0}};
    end else if (accept) begin
      tracking_q <= 1'b1;
      clean_q    <= 1'b1;
      elapsed_q  <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end else begin
      if (!busy) tracking_q <= 1'b0;
      if (busy && stall) clean_q <= 1'b0;
      if (elapsed_q != {COUNT_W{1'b1}}) elapsed_q <= elapsed_q + 1'b1;
    end
  end

  // Cycles from the request to the first RUN cycle, and the bound on the
  // cycles from the request to the first idle cycle.
  wire [COUNT_W-1:0] run_start = (step == 4'd1) ? 26'd5 : 26'd28;
  wire [COUNT_W-1:0] flow_end = run_start + 26'd3 + {2'd0, length};
  wire [COUNT_W-1:0] end_bound = flow_end + 26'd1;
  wire [COUNT_W-1:0] run_time = elapsed_q - run_start;

  wire watched = tracking_q && clean_q && busy;

  // samples of the words in the pipeline
  wire [4:0] pipe_span = (buf_count != 2'd0 ? 5'd8 - {2'd0, head_lane} : 5'd0) +
      (buf_count == 2'd2 ? 5'd8 - {2'd0, second_lane} : 5'd0) +
      (flight_s1 ? 5'd8 - {2'd0, flight_lane_s1} : 5'd0) +
      (flight_s2 ? 5'd8 - {2'd0, flight_lane_s2} : 5'd0);
  wire [4:0] newest_span = flight_s1 ? 5'd8 - {2'd0, flight_lane_s1} :
      flight_s2 ? 5'd8 - {2'd0, flight_lane_s2} :
      buf_count == 2'd2 ? 5'd8 - {2'd0, second_lane} :
      buf_count == 2'd1 ? 5'd8 - {2'd0, head_lane} : 5'd0;
  wire [LEN_W-1:0] in_pipe = out_remain - issue_remain;
  wire pipe_empty = buf_count == 2'd0 && !flight_s1 && !flight_s2;
  wire [4:0] head_left = 5'd8 - {2'd0, head_lane};

  // the bound and the cancel
  reg cancel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cancel_q <= 1'b0;
    else cancel_q <= cancel;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      read_ends_in_time : assert (!watched || elapsed_q < end_bound);
      cancel_ends_read : assert (!cancel_q || (!busy && !out_valid && out_err == 2'd0));
    end
  end

  // Induction helpers. The pipeline ones hold in any read, the timing ones in
  // a read that has not been held up since its request.
  wire run = state == ST_RUN;

  always @(posedge clk) begin
    if (rst_n) begin
      inv_slots : assert ({1'b0, buf_count} + {2'd0, flight_s1} + {2'd0, flight_s2} <= 3'd2);
      inv_buffer_order : assert (buf_tail == (buf_head ^ buf_count[0]));
      inv_length : assert (!busy || length != {LEN_W{1'b0}});
      inv_pipe_quiet : assert (run || pipe_empty);
      inv_setup_clean :
      assert (!(state == ST_SETUP || state == ST_OFFSET || state == ST_DIVIDE ||
                state == ST_FINISH) || !err_pending);
      inv_setup_remain :
      assert (!(state == ST_SETUP || state == ST_OFFSET || state == ST_DIVIDE ||
                state == ST_FINISH) || out_remain == length);
      inv_step :
      assert (state <= ST_OFFSET && (step == 4'd1 || step == 4'd5 || step == 4'd10));
      inv_accounting :
      assert (!run || (out_remain >= issue_remain && (issue_remain == {LEN_W{1'b0}} ?
              ((pipe_empty && out_remain == {LEN_W{1'b0}}) ||
               ({19'd0, pipe_span - newest_span} < out_remain &&
                out_remain <= {19'd0, pipe_span})) : in_pipe == {19'd0, pipe_span})));
      inv_later_lanes : assert (!(buf_count == 2'd2) || second_lane == 3'd0);
      inv_flight_lanes :
      assert (!(flight_s1 && (flight_s2 || buf_count != 2'd0)) || flight_lane_s1 == 3'd0);
      inv_flight2_lanes : assert (!(flight_s2 && buf_count != 2'd0) || flight_lane_s2 == 3'd0);
      inv_issue_lane :
      assert (!(run && (!pipe_empty || out_remain != issue_remain)) || issue_lane == 3'd0);

      time_setup : assert (!(watched && state == ST_SETUP) || elapsed_q == 26'd1);
      time_offset : assert (!(watched && state == ST_OFFSET) || elapsed_q == 26'd2);
      time_divide :
      assert (!(watched && state == ST_DIVIDE) ||
              (step == 4'd1 ? elapsed_q == 26'd3 :
               (div_count <= 5'd23 && elapsed_q == 26'd3 + {21'd0, div_count})));
      time_finish :
      assert (!(watched && state == ST_FINISH) ||
              (elapsed_q == run_start - 26'd1 && (step == 4'd1 || div_count == 5'd24)));
      time_ramp :
      assert (!(watched && run && elapsed_q < run_start + 26'd3) ||
              (elapsed_q >= run_start && out_remain == length && buf_count == 2'd0 &&
               (run_time != 26'd0 || (pipe_empty && issue_remain == length && !err_pending)) &&
               (run_time != 26'd1 || (!flight_s2 && (flight_s1 != err_pending))) &&
               (run_time != 26'd2 || (flight_s2 && (flight_s1 || err_pending ||
                                                    issue_remain == {LEN_W{1'b0}})))));
      time_flow :
      assert (!(watched && run && elapsed_q >= run_start + 26'd3) ||
              (out_remain != {LEN_W{1'b0}} && (err_pending && pipe_empty ?
               elapsed_q + {2'd0, out_remain} <= flow_end :
               (elapsed_q + {2'd0, out_remain} == flow_end && buf_count != 2'd0))));
      time_gaps :
      assert (!(watched && run && elapsed_q >= run_start + 26'd3 && buf_count == 2'd1) ||
              ((!flight_s1 || flight_s2 || head_left >= 5'd2 ||
                {19'd0, head_left} >= out_remain) &&
               (flight_s1 || flight_s2 || issue_remain == {LEN_W{1'b0}} || err_pending ||
                head_left >= 5'd3)));
      time_error : assert (!(watched && state == ST_ERROR) || elapsed_q <= flow_end);
    end
  end

  // reachability
  always @(posedge clk) begin
    if (rst_n) begin
      cover_last_sample : cover (watched && out_valid && out_ready && out_last);
      cover_late_error : cover (watched && state == ST_ERROR && elapsed_q == flow_end);
      cover_cancel : cover (cancel_q && tracking_q && clean_q);
    end
  end

endmodule
