// Side-peak monitor of the BOC channels. We watch every dump as it leaves the
// queue, beside the engine, and add the powers of the very early, very late
// and prompt sums of each counted dump into the channel's window, held in a
// small RAM. When a window closes, the side sums are compared with the prompt
// sum and its margin, and a win raises an event and, unless the channel is
// under override, asks mgn_trk for a code jump toward that side. After a
// request the channel's dumps are ignored until the jump shows up in a dump,
// because the dumps queued before it still see the side peak.
module mgn_lpa_spm (
    input  wire         clk,
    input  wire         rst_n,
    // queue head
    input  wire         head_pop,
    input  wire [409:0] head_data,
    input  wire [ 95:0] trk_gen,
    // configuration
    input  wire [767:0] cfg_spm,
    input  wire [ 23:0] cfg_override,
    // jump requests
    output reg          lpa_jump_valid,
    output reg  [  4:0] lpa_jump_ch,
    output reg  [  3:0] lpa_jump_gen,
    output reg          lpa_jump_dir,
    // events and status
    output reg          event_side_peak,
    output wire [239:0] status_spm,
    output wire         spm_ready
);

  `include "mgn_defs.vh"
  `include "mgn_lpa_defs.vh"

  localparam [2:0] SPM_IDLE = 3'd0;
  localparam [2:0] SPM_READ = 3'd1;
  localparam [2:0] SPM_LOAD = 3'd2;
  localparam [2:0] SPM_SQUARE = 3'd3;
  localparam [2:0] SPM_SCALE = 3'd4;
  localparam [2:0] SPM_COMPARE = 3'd5;
  localparam [2:0] SPM_WRITE = 3'd6;
  localparam integer STEP_W = 3;
  localparam integer SAT_W = LPA_NORM_W;

  reg        [                2:0] spm_state_q;
  reg        [         STEP_W-1:0] spm_step_q;

  // dump in hand
  reg        [       MGN_CH_W-1:0] spm_ch_q;
  reg        [      MGN_GEN_W-1:0] spm_gen_q;
  reg                              spm_lost_q;
  reg                              spm_was_open_q;
  reg        [ LPA_SPM_BYTE_W-1:0] spm_window_q;
  reg        [ LPA_SPM_BYTE_W-1:0] spm_margin_q;
  reg        [     MGN_CORR_W-1:0] spm_value_q       [             0:5];

  // window
  reg        [    LPA_SHIFT_W-1:0] spm_shift_q;
  reg        [ LPA_SPM_BYTE_W-1:0] spm_count_q;
  reg        [  LPA_SPM_SUM_W-1:0] spm_sum_ve_q;
  reg        [  LPA_SPM_SUM_W-1:0] spm_sum_vl_q;
  reg        [  LPA_SPM_SUM_W-1:0] spm_sum_p_q;
  reg        [  LPA_SPM_CMP_W-1:0] spm_scaled_q;
  reg        [   MGN_CHANNELS-1:0] spm_open_q;
  reg        [   MGN_CHANNELS-1:0] spm_await_q;
  reg        [      MGN_GEN_W-1:0] spm_await_gen_q   [0:MGN_CHANNELS-1];

  // squares
  reg signed [          SAT_W-1:0] spm_mul_a_q;
  reg signed [LPA_SPM_POWER_W-1:0] spm_mul_p_q;

  // status per channel
  reg        [ LPA_SPM_BYTE_W-1:0] spm_events_q      [0:MGN_CHANNELS-1];
  reg        [   MGN_CHANNELS-1:0] spm_dir_q;
  reg        [   MGN_CHANNELS-1:0] spm_override_q;

  wire       [       MGN_CH_W-1:0] head_ch;
  wire       [      MGN_GEN_W-1:0] head_gen;
  wire                             head_stale;
  wire       [               31:0] head_cfg;
  wire                             head_counts;
  wire                             spm_start;

  wire       [   LPA_SPM_WD_W-1:0] spm_ram_rdata;
  wire       [   LPA_SPM_WD_W-1:0] spm_ram_wdata;
  wire                             spm_ram_en;
  wire                             spm_ram_we;
  wire       [       MGN_CH_W-1:0] spm_ram_addr;

  wire                             spm_restart;
  wire       [    LPA_SHIFT_W-1:0] spm_first_shift;
  wire       [         STEP_W-1:0] spm_operand_index;
  wire       [     MGN_CORR_W-1:0] spm_operand;
  wire       [  LPA_SPM_SUM_W-1:0] spm_power;
  wire       [  LPA_SPM_SUM_W-1:0] spm_sum_p_next;
  wire       [ LPA_SPM_BYTE_W-1:0] spm_count_next;
  wire       [ LPA_SPM_BYTE_W-1:0] spm_window_min;
  wire       [  LPA_SPM_CMP_W-1:0] spm_side_ve;
  wire       [  LPA_SPM_CMP_W-1:0] spm_side_vl;
  wire                             spm_win_ve;
  wire                             spm_win_vl;
  wire                             spm_win;
  wire                             spm_pick_vl;
  wire                             spm_ch_override;
  wire                             spm_request;
  wire                             head_awaits;

  integer                          index;
  integer                          await_index;

  // sign-folded magnitude, so one compare tests the range of a signed value
  function [MGN_CORR_W-1:0] fold;
    input [MGN_CORR_W-1:0] value;
    begin
      fold = value ^ {MGN_CORR_W{value[MGN_CORR_W-1]}};
    end
  endfunction

  // smallest shift that brings every first-dump sum into 13 bits
  function [LPA_SHIFT_W-1:0] first_shift;
    input [MGN_CORR_W-1:0] folded;
    integer s;
    begin
      first_shift = LPA_SPM_SHIFT_MAX[LPA_SHIFT_W-1:0];
      for (s = LPA_SPM_SHIFT_MAX - 1; s >= 0; s = s - 1) begin
        if ((folded >> (LPA_SPM_FIRST_W - 1 + s)) == {MGN_CORR_W{1'b0}}) begin
          first_shift = s[LPA_SHIFT_W-1:0];
        end
      end
    end
  endfunction

  // shifted sum saturated to 15 bits
  function [SAT_W-1:0] saturate;
    input [MGN_CORR_W-1:0] value;
    input [LPA_SHIFT_W-1:0] shift;
    reg [MGN_CORR_W-1:0] shifted;
    begin
      shifted = $signed(value) >>> shift;
      if ((fold(shifted) >> (SAT_W - 1)) == {MGN_CORR_W{1'b0}}) begin
        saturate = shifted[SAT_W-1:0];
      end else if (shifted[MGN_CORR_W-1]) begin
        saturate = {1'b1, {(SAT_W - 1) {1'b0}}};
      end else begin
        saturate = {1'b0, {(SAT_W - 1) {1'b1}}};
      end
    end
  endfunction

  // queue head
  assign head_ch = head_data[LPA_DUMP_CH_LSB+:MGN_CH_W];
  assign head_gen = head_data[LPA_DUMP_GEN_LSB+:MGN_GEN_W];
  assign head_stale = (trk_gen[head_ch*MGN_GEN_W+:MGN_GEN_W] != head_gen);
  assign head_cfg = cfg_spm[head_ch*32+:32];
  assign head_awaits = spm_await_q[head_ch] & ~head_data[LPA_DUMP_FLAGS_LSB+LPA_FLAG_JUMP]
      & (head_gen == spm_await_gen_q[head_ch]);
  assign head_counts = ~head_stale & head_cfg[LPA_SPM_ON] & head_data[LPA_DUMP_BOC]
      & ~head_data[LPA_DUMP_FLAGS_LSB+LPA_FLAG_GAP] & ~head_data[LPA_DUMP_FLAGS_LSB+LPA_FLAG_JUMP]
      & ~head_awaits;
  assign spm_ready = (spm_state_q == SPM_IDLE);
  assign spm_start = head_pop & head_counts & spm_ready;

  // window RAM
  assign spm_ram_en = spm_start | (spm_state_q == SPM_WRITE);
  assign spm_ram_we = (spm_state_q == SPM_WRITE);
  assign spm_ram_addr = spm_start ? head_ch : spm_ch_q;
  assign spm_ram_wdata = {
    spm_gen_q, spm_shift_q, spm_count_q, spm_sum_p_q, spm_sum_vl_q, spm_sum_ve_q
  };

  mgn_ram_1p #(
      .WIDTH (LPA_SPM_WD_W),
      .DEPTH (MGN_CHANNELS),
      .ADDR_W(MGN_CH_W)
  ) u_window (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (spm_ram_en),
      .we   (spm_ram_we),
      .addr (spm_ram_addr),
      .wdata(spm_ram_wdata),
      .rdata(spm_ram_rdata)
  );

  // window start
  assign spm_restart = ~spm_was_open_q | spm_lost_q
      | (spm_ram_rdata[LPA_SPM_WD_GEN_LSB+:MGN_GEN_W] != spm_gen_q);
  assign spm_first_shift = first_shift(
      fold(
          spm_value_q[0]
      ) | fold(
          spm_value_q[1]
      ) | fold(
          spm_value_q[2]
      ) | fold(
          spm_value_q[3]
      ) | fold(
          spm_value_q[4]
      ) | fold(
          spm_value_q[5])
  );

  // squares and sums
  assign spm_operand_index = (spm_step_q > 3'd5) ? 3'd5 : spm_step_q;
  assign spm_operand = spm_value_q[spm_operand_index];
  assign spm_power = {{(LPA_SPM_SUM_W - LPA_SPM_POWER_W) {1'b0}}, spm_mul_p_q};
  assign spm_sum_p_next = spm_sum_p_q + spm_power;
  assign spm_count_next = spm_count_q + 1'b1;
  assign spm_window_min = (spm_window_q == {LPA_SPM_BYTE_W{1'b0}}) ? 8'd1 : spm_window_q;

  // comparison
  assign spm_side_ve = {1'b0, spm_sum_ve_q, 8'd0};
  assign spm_side_vl = {1'b0, spm_sum_vl_q, 8'd0};
  assign spm_win_ve = (spm_side_ve > spm_scaled_q);
  assign spm_win_vl = (spm_side_vl > spm_scaled_q);
  assign spm_win = spm_win_ve | spm_win_vl;
  assign spm_pick_vl = spm_win_vl & (~spm_win_ve | (spm_sum_vl_q > spm_sum_ve_q));
  assign spm_ch_override = cfg_override[spm_ch_q];
  assign spm_request = (spm_state_q == SPM_COMPARE) & spm_win & ~spm_ch_override;

  genvar channel;
  generate
    for (channel = 0; channel < MGN_CHANNELS; channel = channel + 1) begin : g_status
      assign status_spm[channel*LPA_SPM_STATUS_W+:LPA_SPM_STATUS_W] = {
        spm_override_q[channel], spm_dir_q[channel], spm_events_q[channel]
      };
    end
  endgenerate

  // square pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spm_mul_p_q <= {LPA_SPM_POWER_W{1'b0}};
    end else begin
      spm_mul_p_q <= spm_mul_a_q * spm_mul_a_q;
    end
  end

  // window-open flags: a stale or uncounted dump empties the window at once
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spm_open_q <= {MGN_CHANNELS{1'b0}};
    end else begin
      if (spm_state_q == SPM_COMPARE) begin
        spm_open_q[spm_ch_q] <= 1'b0;
      end
      if (head_pop) begin
        spm_open_q[head_ch] <= spm_start;
      end
    end
  end

  // Wait for the jump: a dump with the JUMP flag or of another generation ends
  // the wait, and a new request starts one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spm_await_q <= {MGN_CHANNELS{1'b0}};
      for (await_index = 0; await_index < MGN_CHANNELS; await_index = await_index + 1) begin
        spm_await_gen_q[await_index] <= {MGN_GEN_W{1'b0}};
      end
    end else begin
      if (head_pop && !head_awaits) begin
        spm_await_q[head_ch] <= 1'b0;
      end
      if (spm_request) begin
        spm_await_q[spm_ch_q]     <= 1'b1;
        spm_await_gen_q[spm_ch_q] <= spm_gen_q;
      end
    end
  end

  // sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spm_state_q     <= SPM_IDLE;
      spm_step_q      <= {STEP_W{1'b0}};
      spm_ch_q        <= {MGN_CH_W{1'b0}};
      spm_gen_q       <= {MGN_GEN_W{1'b0}};
      spm_lost_q      <= 1'b0;
      spm_was_open_q  <= 1'b0;
      spm_window_q    <= {LPA_SPM_BYTE_W{1'b0}};
      spm_margin_q    <= {LPA_SPM_BYTE_W{1'b0}};
      spm_shift_q     <= {LPA_SHIFT_W{1'b0}};
      spm_count_q     <= {LPA_SPM_BYTE_W{1'b0}};
      spm_sum_ve_q    <= {LPA_SPM_SUM_W{1'b0}};
      spm_sum_vl_q    <= {LPA_SPM_SUM_W{1'b0}};
      spm_sum_p_q     <= {LPA_SPM_SUM_W{1'b0}};
      spm_scaled_q    <= {LPA_SPM_CMP_W{1'b0}};
      spm_mul_a_q     <= {SAT_W{1'b0}};
      spm_dir_q       <= {MGN_CHANNELS{1'b0}};
      spm_override_q  <= {MGN_CHANNELS{1'b0}};
      lpa_jump_valid  <= 1'b0;
      lpa_jump_ch     <= {MGN_CH_W{1'b0}};
      lpa_jump_gen    <= {MGN_GEN_W{1'b0}};
      lpa_jump_dir    <= 1'b0;
      event_side_peak <= 1'b0;
      for (index = 0; index < 6; index = index + 1) begin
        spm_value_q[index] <= {MGN_CORR_W{1'b0}};
      end
      for (index = 0; index < MGN_CHANNELS; index = index + 1) begin
        spm_events_q[index] <= {LPA_SPM_BYTE_W{1'b0}};
      end
    end else begin
      lpa_jump_valid  <= 1'b0;
      event_side_peak <= 1'b0;

      case (spm_state_q)
        SPM_IDLE: begin
          if (spm_start) begin
            spm_ch_q       <= head_ch;
            spm_gen_q      <= head_gen;
            spm_lost_q     <= head_data[LPA_DUMP_LOST];
            spm_was_open_q <= spm_open_q[head_ch];
            spm_window_q   <= head_cfg[LPA_SPM_WINDOW_LSB+:LPA_SPM_BYTE_W];
            spm_margin_q   <= head_cfg[LPA_SPM_MARGIN_LSB+:LPA_SPM_BYTE_W];
            spm_value_q[0] <= head_data[LPA_DUMP_VEI_LSB+:MGN_CORR_W];
            spm_value_q[1] <= head_data[LPA_DUMP_VEQ_LSB+:MGN_CORR_W];
            spm_value_q[2] <= head_data[LPA_DUMP_VLI_LSB+:MGN_CORR_W];
            spm_value_q[3] <= head_data[LPA_DUMP_VLQ_LSB+:MGN_CORR_W];
            spm_value_q[4] <= head_data[LPA_DUMP_PI_LSB+:MGN_CORR_W];
            spm_value_q[5] <= head_data[LPA_DUMP_PQ_LSB+:MGN_CORR_W];
            spm_state_q    <= SPM_READ;
          end
        end

        SPM_READ: spm_state_q <= SPM_LOAD;

        SPM_LOAD: begin
          if (spm_restart) begin
            spm_shift_q  <= spm_first_shift;
            spm_count_q  <= {LPA_SPM_BYTE_W{1'b0}};
            spm_sum_ve_q <= {LPA_SPM_SUM_W{1'b0}};
            spm_sum_vl_q <= {LPA_SPM_SUM_W{1'b0}};
            spm_sum_p_q  <= {LPA_SPM_SUM_W{1'b0}};
          end else begin
            spm_shift_q  <= spm_ram_rdata[LPA_SPM_WD_SHIFT_LSB+:LPA_SHIFT_W];
            spm_count_q  <= spm_ram_rdata[LPA_SPM_WD_N_LSB+:LPA_SPM_BYTE_W];
            spm_sum_ve_q <= spm_ram_rdata[LPA_SPM_WD_VE_LSB+:LPA_SPM_SUM_W];
            spm_sum_vl_q <= spm_ram_rdata[LPA_SPM_WD_VL_LSB+:LPA_SPM_SUM_W];
            spm_sum_p_q  <= spm_ram_rdata[LPA_SPM_WD_P_LSB+:LPA_SPM_SUM_W];
          end
          spm_step_q  <= {STEP_W{1'b0}};
          spm_state_q <= SPM_SQUARE;
        end

        // operands for steps 0 to 5, each product added two steps later
        SPM_SQUARE: begin
          spm_step_q <= spm_step_q + 1'b1;
          if (spm_step_q <= 3'd5) begin
            spm_mul_a_q <= saturate(spm_operand, spm_shift_q);
          end
          case (spm_step_q)
            3'd2, 3'd3: spm_sum_ve_q <= spm_sum_ve_q + spm_power;
            3'd4, 3'd5: spm_sum_vl_q <= spm_sum_vl_q + spm_power;
            3'd6: spm_sum_p_q <= spm_sum_p_next;
            3'd7: begin
              spm_sum_p_q  <= spm_sum_p_next;
              spm_scaled_q <= {{(LPA_SPM_CMP_W - LPA_SPM_SUM_W) {1'b0}}, spm_sum_p_next};
              spm_count_q  <= spm_count_next;
              spm_step_q   <= {STEP_W{1'b0}};
              spm_state_q  <= (spm_count_next >= spm_window_min) ? SPM_SCALE : SPM_WRITE;
            end
            default: begin
            end
          endcase
        end

        // (256 + MARGIN) x S_P, most significant margin bit first
        SPM_SCALE: begin
          spm_step_q <= spm_step_q + 1'b1;
          spm_scaled_q <= (spm_scaled_q << 1)
              + (spm_margin_q[3'd7-spm_step_q]
                 ? {{(LPA_SPM_CMP_W - LPA_SPM_SUM_W) {1'b0}}, spm_sum_p_q}
                 : {LPA_SPM_CMP_W{1'b0}});
          if (spm_step_q == 3'd7) begin
            spm_state_q <= SPM_COMPARE;
          end
        end

        SPM_COMPARE: begin
          if (spm_win) begin
            event_side_peak <= 1'b1;
            if (spm_events_q[spm_ch_q] != {LPA_SPM_BYTE_W{1'b1}}) begin
              spm_events_q[spm_ch_q] <= spm_events_q[spm_ch_q] + 1'b1;
            end
            spm_dir_q[spm_ch_q]      <= spm_pick_vl;
            spm_override_q[spm_ch_q] <= spm_ch_override;
            lpa_jump_valid           <= ~spm_ch_override;
            lpa_jump_ch              <= spm_ch_q;
            lpa_jump_gen             <= spm_gen_q;
            lpa_jump_dir             <= spm_pick_vl;
          end
          spm_state_q <= SPM_WRITE;
        end

        SPM_WRITE: spm_state_q <= SPM_IDLE;

        default: spm_state_q <= SPM_IDLE;
      endcase
    end
  end

endmodule
