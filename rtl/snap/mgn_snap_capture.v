// Snapshot capture: quantizes the selected stream to 2+2 bits and packs eight
// samples a word. It keeps the session bookkeeping that the readers compare
// against: the session's first tick and rate, the tick of the newest written
// sample and the oldest tick still held. A gap or tick jump starts a new session.

module mgn_snap_capture (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fe_a_out_valid,
    input  wire [ 7:0] fe_a_out_i,
    input  wire [ 7:0] fe_a_out_q,
    input  wire [47:0] fe_a_out_tick,
    input  wire        fe_a_out_gap,
    input  wire [ 1:0] fe_a_rate,
    input  wire        fe_b_out_valid,
    input  wire [ 7:0] fe_b_out_i,
    input  wire [ 7:0] fe_b_out_q,
    input  wire [47:0] fe_b_out_tick,
    input  wire        fe_b_out_gap,
    input  wire [ 1:0] fe_b_rate,
    input  wire [ 7:0] cfg_thresh,
    input  wire        cfg_arm,
    input  wire        cfg_stop,
    input  wire        cfg_mode,
    input  wire        cfg_stream,
    output wire        cap_wr_en,
    output wire [14:0] cap_wr_addr,
    output wire [31:0] cap_wr_data,
    output wire        cap_running,
    output wire        cap_session,
    output wire        cap_rearm_wait,
    output wire        cap_written,
    output wire        cap_wrapped,
    output wire        cap_full,
    output wire        cap_stream,
    output wire [ 1:0] cap_rate,
    output wire [ 3:0] cap_tick_step,
    output wire [15:0] cap_tag,
    output wire [47:0] cap_t0,
    output wire [47:0] cap_last_tick,
    output wire [47:0] cap_oldest_tick,
    output wire [47:0] cap_wrap_tick,
    output wire [14:0] cap_wr_ptr,
    output wire        cap_start,
    output wire        cap_evt_full,
    output wire        cap_evt_restart
);

  `include "mgn_defs.vh"

  localparam integer TICK_W = 48;
  localparam integer ADDR_W = 15;
  localparam [ADDR_W-1:0] ADDR_LAST = {ADDR_W{1'b1}};
  localparam [2:0] LANE_LAST = 3'd7;

  // lap span in ticks: (2^18 - 1) samples
  localparam [TICK_W-1:0] SPAN_R1 = 48'd262143;
  localparam [TICK_W-1:0] SPAN_R5 = 48'd1310715;
  localparam [TICK_W-1:0] SPAN_R10 = 48'd2621430;

  // selected stream
  reg               cap_stream_q;
  reg               cap_mode_q;

  wire              in_valid = cap_stream_q ? fe_b_out_valid : fe_a_out_valid;
  wire [       7:0] in_i = cap_stream_q ? fe_b_out_i : fe_a_out_i;
  wire [       7:0] in_q = cap_stream_q ? fe_b_out_q : fe_a_out_q;
  wire [TICK_W-1:0] in_tick = cap_stream_q ? fe_b_out_tick : fe_a_out_tick;
  wire              in_gap = cap_stream_q ? fe_b_out_gap : fe_a_out_gap;
  wire [       1:0] in_rate = cap_stream_q ? fe_b_rate : fe_a_rate;

  reg  [       3:0] in_step;

  always @(*) begin
    case (in_rate)
      MGN_RATE_2M: in_step = 4'd10;
      MGN_RATE_4M: in_step = 4'd5;
      default:     in_step = 4'd1;
    endcase
  end

  // quantizer
  wire [7:0] in_abs_i = in_i[7] ? (~in_i + 8'd1) : in_i;
  wire [7:0] in_abs_q = in_q[7] ? (~in_q + 8'd1) : in_q;
  wire [3:0] in_code = {in_q[7], (in_abs_q >= cfg_thresh), in_i[7], (in_abs_i >= cfg_thresh)};

  // session state
  reg cap_running_q;
  reg cap_need_start_q;
  reg cap_session_q;
  reg cap_written_q;
  reg cap_wrapped_q;
  reg cap_full_q;
  reg [1:0] cap_rate_q;
  reg [3:0] cap_step_q;
  reg [15:0] cap_tag_q;
  reg [TICK_W-1:0] cap_t0_q;
  reg [TICK_W-1:0] cap_expect_q;
  reg [TICK_W-1:0] cap_last_tick_q;
  reg [TICK_W-1:0] cap_oldest_q;
  reg [TICK_W-1:0] cap_wrap_tick_q;
  reg [ADDR_W-1:0] cap_ptr_q;
  reg [2:0] cap_lane_q;
  reg [31:0] cap_word_q;
  reg [TICK_W-1:0] cap_first_tick_q;
  reg cap_start_q;
  reg cap_evt_full_q;
  reg cap_evt_restart_q;

  // write stage
  reg wr_en_q;
  reg [ADDR_W-1:0] wr_addr_q;
  reg [31:0] wr_data_q;
  reg [TICK_W-1:0] wr_first_tick_q;
  reg [TICK_W-1:0] wr_last_tick_q;

  wire cap_take = cap_running_q && in_valid;
  wire cap_restart = cap_take && (cap_need_start_q || in_gap || (in_tick != cap_expect_q));
  wire cap_append = cap_take && !cap_restart;
  wire cap_complete = cap_append && (cap_lane_q == LANE_LAST);
  wire [31:0] cap_word_next = cap_word_q | ({28'd0, in_code} << {cap_lane_q, 2'b00});
  wire wr_last_word = wr_en_q && (wr_addr_q == ADDR_LAST);

  reg [TICK_W-1:0] wr_span;

  always @(*) begin
    case (cap_step_q)
      4'd10:   wr_span = SPAN_R10;
      4'd5:    wr_span = SPAN_R5;
      default: wr_span = SPAN_R1;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_stream_q      <= 1'b0;
      cap_mode_q        <= 1'b0;
      cap_running_q     <= 1'b0;
      cap_need_start_q  <= 1'b0;
      cap_session_q     <= 1'b0;
      cap_written_q     <= 1'b0;
      cap_wrapped_q     <= 1'b0;
      cap_full_q        <= 1'b0;
      cap_rate_q        <= 2'd0;
      cap_step_q        <= 4'd1;
      cap_tag_q         <= 16'd0;
      cap_t0_q          <= {TICK_W{1'b0}};
      cap_expect_q      <= {TICK_W{1'b0}};
      cap_last_tick_q   <= {TICK_W{1'b0}};
      cap_oldest_q      <= {TICK_W{1'b0}};
      cap_wrap_tick_q   <= {TICK_W{1'b0}};
      cap_ptr_q         <= {ADDR_W{1'b0}};
      cap_lane_q        <= 3'd0;
      cap_word_q        <= 32'd0;
      cap_first_tick_q  <= {TICK_W{1'b0}};
      cap_start_q       <= 1'b0;
      cap_evt_full_q    <= 1'b0;
      cap_evt_restart_q <= 1'b0;
      wr_en_q           <= 1'b0;
      wr_addr_q         <= {ADDR_W{1'b0}};
      wr_data_q         <= 32'd0;
      wr_first_tick_q   <= {TICK_W{1'b0}};
      wr_last_tick_q    <= {TICK_W{1'b0}};
    end else begin
      cap_start_q       <= cap_restart;
      cap_evt_restart_q <= cap_restart && !cap_need_start_q;
      cap_evt_full_q    <= 1'b0;

      // write stage
      wr_en_q           <= cap_complete;
      if (cap_complete) begin
        wr_addr_q       <= cap_ptr_q;
        wr_data_q       <= cap_word_next;
        wr_first_tick_q <= cap_first_tick_q;
        wr_last_tick_q  <= in_tick;
      end

      // word commit
      if (wr_en_q && !cap_restart) begin
        cap_written_q   <= 1'b1;
        cap_last_tick_q <= wr_last_tick_q;
        if (cap_wrapped_q || wr_last_word) begin
          cap_oldest_q <= wr_last_tick_q - wr_span;
        end
        if (wr_last_word) begin
          cap_wrapped_q <= 1'b1;
        end
        if (wr_addr_q == {ADDR_W{1'b0}}) begin
          cap_wrap_tick_q <= wr_first_tick_q;
        end
      end

      // sample intake
      if (cap_restart) begin
        cap_need_start_q <= 1'b0;
        cap_session_q    <= 1'b1;
        cap_written_q    <= 1'b0;
        cap_wrapped_q    <= 1'b0;
        cap_rate_q       <= in_rate;
        cap_step_q       <= in_step;
        cap_tag_q        <= cap_tag_q + 16'd1;
        cap_t0_q         <= in_tick;
        cap_oldest_q     <= in_tick;
        cap_expect_q     <= in_tick + {44'd0, in_step};
        cap_ptr_q        <= {ADDR_W{1'b0}};
        cap_lane_q       <= 3'd1;
        cap_word_q       <= {28'd0, in_code};
        cap_first_tick_q <= in_tick;
      end else if (cap_append) begin
        cap_expect_q <= in_tick + {44'd0, cap_step_q};
        cap_lane_q   <= cap_lane_q + 3'd1;
        if (cap_lane_q == 3'd0) begin
          cap_first_tick_q <= in_tick;
        end
        if (cap_complete) begin
          cap_word_q <= 32'd0;
          cap_ptr_q  <= cap_ptr_q + 1'b1;
        end else begin
          cap_word_q <= cap_word_next;
        end
      end

      // One-shot capture takes no sample after the last word is complete,
      // and reports full once that word is written.
      if (cap_complete && cap_mode_q && (cap_ptr_q == ADDR_LAST)) begin
        cap_running_q <= 1'b0;
      end
      if (wr_last_word && cap_mode_q) begin
        cap_full_q     <= 1'b1;
        cap_evt_full_q <= 1'b1;
      end
      if (cfg_stop) begin
        cap_running_q <= 1'b0;
        cap_lane_q    <= 3'd0;
        cap_word_q    <= 32'd0;
      end else if (cfg_arm) begin
        cap_running_q    <= 1'b1;
        cap_need_start_q <= 1'b1;
        cap_full_q       <= 1'b0;
        cap_stream_q     <= cfg_stream;
        cap_mode_q       <= cfg_mode;
      end
    end
  end

  assign cap_wr_en       = wr_en_q;
  assign cap_wr_addr     = wr_addr_q;
  assign cap_wr_data     = wr_data_q;
  assign cap_running     = cap_running_q;
  assign cap_session     = cap_session_q;
  assign cap_rearm_wait  = cap_running_q && cap_need_start_q;
  assign cap_written     = cap_written_q;
  assign cap_wrapped     = cap_wrapped_q;
  assign cap_full        = cap_full_q;
  assign cap_stream      = cap_stream_q;
  assign cap_rate        = cap_rate_q;
  assign cap_tick_step   = cap_step_q;
  assign cap_tag         = cap_tag_q;
  assign cap_t0          = cap_t0_q;
  assign cap_last_tick   = cap_last_tick_q;
  assign cap_oldest_tick = cap_oldest_q;
  assign cap_wrap_tick   = cap_wrap_tick_q;
  assign cap_wr_ptr      = cap_ptr_q;
  assign cap_start       = cap_start_q;
  assign cap_evt_full    = cap_evt_full_q;
  assign cap_evt_restart = cap_evt_restart_q;

endmodule
