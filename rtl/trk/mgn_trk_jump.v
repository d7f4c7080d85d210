// Code NCO step and code jumps of one lane's three channels. A jump moves the
// code phase by one subcarrier half-period, a slice of at most 2^27 per
// sample added to or held back from the sample's code step, so the prompt
// never moves more than one chip step per sample and CODE_FREQ is untouched.

module mgn_trk_jump (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        req_valid,
    input  wire [ 1:0] req_slot,
    input  wire        req_dir,
    input  wire        req_running,
    output wire        req_refused,
    input  wire [ 2:0] cancel,
    input  wire [ 2:0] clear,
    input  wire [ 1:0] step_slot,
    input  wire        step_take,
    input  wire [31:0] step_code,
    input  wire [31:0] step_code_freq,
    input  wire [ 3:0] step_boc_k,
    output wire [31:0] step_code_next,
    output wire        step_chip,
    output wire        step_slewed,
    output wire        step_begin
);

  `include "mgn_defs.vh"
  `include "mgn_trk_defs.vh"

  localparam integer LANE_CH = 3;
  localparam integer REST_W = MGN_NCO_W + 1;

  // half-period J = round(2^32 / BOC_K), 2^32 without a subcarrier
  function [REST_W-1:0] half_period(input [3:0] boc_k);
    begin
      case (boc_k)
        4'd0, 4'd1: half_period = 33'h1_0000_0000;
        4'd2: half_period = 33'd2147483648;
        4'd3: half_period = 33'd1431655765;
        4'd4: half_period = 33'd1073741824;
        4'd5: half_period = 33'd858993459;
        4'd6: half_period = 33'd715827883;
        4'd7: half_period = 33'd613566757;
        4'd8: half_period = 33'd536870912;
        4'd9: half_period = 33'd477218588;
        4'd10: half_period = 33'd429496730;
        4'd11: half_period = 33'd390451572;
        4'd12: half_period = 33'd357913941;
        4'd13: half_period = 33'd330382100;
        4'd14: half_period = 33'd306783378;
        default: half_period = 33'd286331153;
      endcase
    end
  endfunction

  function [REST_W-1:0] smaller(input [REST_W-1:0] left, input [REST_W-1:0] right);
    begin
      smaller = (left < right) ? left : right;
    end
  endfunction

  reg [LANE_CH-1:0] pend_q;
  reg [LANE_CH-1:0] active_q;
  reg [LANE_CH-1:0] dir_q;
  reg [1:0] wait_q[0:LANE_CH-1];
  reg [REST_W-1:0] rest_q[0:LANE_CH-1];

  wire [3:0] pend_wide = {1'b0, pend_q};
  wire [3:0] active_wide = {1'b0, active_q};
  wire [3:0] dir_wide = {1'b0, dir_q};
  wire [3:0] busy_wide = pend_wide | active_wide;

  // request
  wire req_ok = req_valid && req_running && !busy_wide[req_slot];

  // slice of the sample
  wire [1:0] step_wait = `TRK_PICK3(wait_q, step_slot);
  wire step_start = step_take && pend_wide[step_slot] && (step_wait == 2'd0);
  wire step_on = step_take && (active_wide[step_slot] || step_start);
  wire step_late = dir_wide[step_slot];
  wire [REST_W-1:0] step_rest = active_wide[step_slot] ?
  `TRK_PICK3(rest_q, step_slot)
  : half_period(
      step_boc_k
  );
  wire [REST_W-1:0] step_freq_wide = {1'b0, step_code_freq};
  wire [REST_W-1:0] step_headroom = step_late ? step_freq_wide : (33'h1_0000_0000 - step_freq_wide);
  wire [REST_W-1:0] step_slice = step_on ? smaller(
      step_rest, smaller(TRK_JUMP_SLEW_MAX, step_headroom)
  ) : {REST_W{1'b0}};
  wire [REST_W-1:0] step_rest_next = step_rest - step_slice;

  // The slice is at most 2^32 - CODE_FREQ toward VE and at most CODE_FREQ toward
  // VL, so the sum stays in [0, 2^33) and carries at most one chip step.
  wire [REST_W:0] step_base = {2'b00, step_code} + {2'b00, step_code_freq};
  wire [REST_W:0] step_sum = step_late ? step_base - {1'b0, step_slice} :
      step_base + {1'b0, step_slice};

  integer ch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q   <= {LANE_CH{1'b0}};
      active_q <= {LANE_CH{1'b0}};
      dir_q    <= {LANE_CH{1'b0}};
      for (ch = 0; ch < LANE_CH; ch = ch + 1) begin
        wait_q[ch] <= 2'd0;
        rest_q[ch] <= {REST_W{1'b0}};
      end
    end else begin
      for (ch = 0; ch < LANE_CH; ch = ch + 1) begin
        if (wait_q[ch] != 2'd0) begin
          wait_q[ch] <= wait_q[ch] - 2'd1;
        end
      end

      if (step_on) begin
        pend_q[step_slot]   <= 1'b0;
        active_q[step_slot] <= (step_rest_next != {REST_W{1'b0}});
        rest_q[step_slot]   <= step_rest_next;
      end

      if (req_ok) begin
        pend_q[req_slot] <= 1'b1;
        dir_q[req_slot]  <= req_dir;
        wait_q[req_slot] <= TRK_JUMP_DELAY[1:0];
      end

      for (ch = 0; ch < LANE_CH; ch = ch + 1) begin
        if (cancel[ch] || clear[ch]) begin
          pend_q[ch] <= 1'b0;
        end
        if (clear[ch]) begin
          active_q[ch] <= 1'b0;
        end
      end
    end
  end

  assign req_refused    = req_valid && !req_ok;
  assign step_code_next = step_sum[MGN_NCO_W-1:0];
  assign step_chip      = step_sum[MGN_NCO_W];
  assign step_slewed    = step_on;
  assign step_begin     = step_start;

endmodule
