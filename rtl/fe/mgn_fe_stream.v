// One front-end stream: mode decode, DC removal, NCO mixer, the decimators
// of mgn_fe_decim and the 8-bit output, all on clk_core.
// A restart (gap, missing sample or settings write) zeroes the NCO phase and
// the decimator history before the next processed sample, and the first
// output after it carries the gap flag. Restarts caused by a reset or by a
// change of rate, band or IF also set the flush flag on that output, and
// these causes are ORed until it leaves. The output register is the notch
// input, which mgn_icm also taps.
module mgn_fe_stream (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         entry_valid,
    input  wire         entry_gap,
    input  wire         entry_fresh,
    input  wire [ 47:0] entry_tick,
    input  wire [  3:0] entry_phase,
    input  wire [ 10:0] entry_sample,
    input  wire         cfg_enable,
    input  wire [  1:0] cfg_rate,
    input  wire [ 31:0] cfg_if_freq,
    input  wire [  3:0] cfg_dc_shift,
    input  wire         cfg_dc_clear,
    input  wire         cfg_restart,
    input  wire         cfg_flush,
    input  wire [ 19:0] hist_window,
    input  wire         hist_restart,
    input  wire         hist_release,
    output reg          out_valid,
    output reg  [  7:0] out_i,
    output reg  [  7:0] out_q,
    output reg  [ 47:0] out_tick,
    output reg          out_gap,
    output reg          out_flush,
    output wire         miss,
    output wire [ 21:0] dc_i,
    output wire [ 21:0] dc_q,
    output wire         hist_held,
    output wire         hist_done,
    output wire [639:0] hist_readout,
    output wire [ 19:0] hist_fill
);

  `include "mgn_defs.vh"

  localparam integer LEVEL_W = 5;
  localparam integer DC_W = 22;
  localparam integer DC_Y_W = 10;
  localparam integer TRIG_W = 8;
  localparam integer PROD_W = DC_Y_W + TRIG_W;
  localparam integer CIC_W = 18;
  localparam integer HB_W = 28;
  localparam integer NCO_W = 32;
  localparam integer INDEX_W = 9;
  localparam [1:0] RATE_OFF = 2'd3;

  // sample fields
  wire [MGN_RAW_W-1:0] raw_i = entry_sample[3:0];
  wire [MGN_RAW_W-1:0] raw_q = entry_sample[7:4];
  wire [MGN_MODE_W-1:0] raw_mode = entry_sample[9:8];
  wire raw_valid = entry_sample[10];

  function [MGN_RAW_W-1:0] decode_code(input [MGN_RAW_W-1:0] raw, input [MGN_MODE_W-1:0] mode);
    begin
      case (mode)
        2'd0: decode_code = {4{raw[0]}};
        2'd1: decode_code = {{2{raw[1]}}, raw[1:0]};
        2'd2: decode_code = {raw[2], raw[2:0]};
        default: decode_code = raw;
      endcase
    end
  endfunction

  function signed [LEVEL_W-1:0] decode_level(input [MGN_RAW_W-1:0] code,
                                             input [MGN_MODE_W-1:0] mode);
    begin
      decode_level = $signed({code, 1'b1}) <<< (2'd3 - mode);
    end
  endfunction

  function signed [7:0] round_sat8(input signed [HB_W-1:0] value, input integer shift);
    reg signed [HB_W-1:0] rounded;
    begin
      rounded = (value + (28'sd1 <<< (shift - 1))) >>> shift;
      if (rounded > 28'sd127) round_sat8 = 8'sd127;
      else if (rounded < -28'sd128) round_sat8 = -8'sd128;
      else round_sat8 = rounded[7:0];
    end
  endfunction

  // restart control
  wire stream_on = cfg_enable && (cfg_rate != RATE_OFF);
  wire sample_take = entry_valid && raw_valid && stream_on;
  reg  restart_pending_q;
  wire restart_now = restart_pending_q || entry_gap || cfg_restart;

  assign miss = entry_valid && !raw_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_pending_q <= 1'b1;
    end else if (entry_valid) begin
      restart_pending_q <= !sample_take;
    end else if (cfg_restart) begin
      restart_pending_q <= 1'b1;
    end
  end

  // flush causes, held until a sample carries them into the pipeline
  reg flush_pending_q;
  wire flush_in_flight;
  // A settings write discards the samples in the pipeline. When one of them
  // carries an earlier flush, the flush moves on to the next run.
  wire flush_now = flush_pending_q || (entry_valid && entry_fresh) || cfg_flush ||
      (cfg_restart && flush_in_flight);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pending_q <= 1'b1;
    end else begin
      flush_pending_q <= flush_now && !sample_take;
    end
  end

  // decode
  wire [MGN_RAW_W-1:0] code_i = decode_code(raw_i, raw_mode);
  wire [MGN_RAW_W-1:0] code_q = decode_code(raw_q, raw_mode);
  wire signed [LEVEL_W-1:0] level_i = decode_level(code_i, raw_mode);
  wire signed [LEVEL_W-1:0] level_q = decode_level(code_q, raw_mode);

  mgn_fe_hist u_hist (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample_valid(entry_valid && raw_valid),
      .bin_i       ({~code_i[3], code_i[2:0]}),
      .bin_q       ({~code_q[3], code_q[2:0]}),
      .window      (hist_window),
      .restart     (hist_restart),
      .release_held(hist_release),
      .held        (hist_held),
      .done        (hist_done),
      .readout     (hist_readout),
      .fill        (hist_fill)
  );

  // DC removal
  reg signed [DC_W-1:0] dc_acc_i_q;
  reg signed [DC_W-1:0] dc_acc_q_q;
  wire dc_on = (cfg_dc_shift != 4'd0);
  wire signed [DC_W-1:0] dc_base_i = cfg_dc_clear ? {DC_W{1'b0}} : dc_acc_i_q;
  wire signed [DC_W-1:0] dc_base_q = cfg_dc_clear ? {DC_W{1'b0}} : dc_acc_q_q;
  wire signed [DC_W-1:0] dc_target_i = {
    {(DC_W - LEVEL_W - 16) {level_i[LEVEL_W-1]}}, level_i, 16'd0
  };
  wire signed [DC_W-1:0] dc_target_q = {
    {(DC_W - LEVEL_W - 16) {level_q[LEVEL_W-1]}}, level_q, 16'd0
  };
  wire signed [DC_W-1:0] dc_step_i = (dc_target_i - dc_base_i) >>> cfg_dc_shift;
  wire signed [DC_W-1:0] dc_step_q = (dc_target_q - dc_base_q) >>> cfg_dc_shift;
  wire signed [DC_Y_W-1:0] dc_scaled_i = {level_i[LEVEL_W-1], level_i, 4'd0};
  wire signed [DC_Y_W-1:0] dc_scaled_q = {level_q[LEVEL_W-1], level_q, 4'd0};
  wire signed [DC_Y_W-1:0] dc_est_i = dc_on ? dc_base_i[DC_W-1-:DC_Y_W] : {DC_Y_W{1'b0}};
  wire signed [DC_Y_W-1:0] dc_est_q = dc_on ? dc_base_q[DC_W-1-:DC_Y_W] : {DC_Y_W{1'b0}};
  wire signed [DC_Y_W-1:0] dc_y_i = dc_scaled_i - dc_est_i;
  wire signed [DC_Y_W-1:0] dc_y_q = dc_scaled_q - dc_est_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_acc_i_q <= {DC_W{1'b0}};
      dc_acc_q_q <= {DC_W{1'b0}};
    end else if (sample_take && dc_on) begin
      dc_acc_i_q <= dc_base_i + dc_step_i;
      dc_acc_q_q <= dc_base_q + dc_step_q;
    end else if (cfg_dc_clear) begin
      dc_acc_i_q <= {DC_W{1'b0}};
      dc_acc_q_q <= {DC_W{1'b0}};
    end
  end

  assign dc_i = dc_acc_i_q;
  assign dc_q = dc_acc_q_q;

  // NCO
  reg  [NCO_W-1:0] nco_phase_q;
  wire [NCO_W-1:0] nco_phase_use = restart_now ? {NCO_W{1'b0}} : nco_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_phase_q <= {NCO_W{1'b0}};
    end else if (sample_take) begin
      nco_phase_q <= nco_phase_use + cfg_if_freq;
    end
  end

  // stage 1: decoded, DC-free sample and table index
  reg s1_valid;
  reg s1_restart;
  reg s1_flush;
  reg signed [DC_Y_W-1:0] s1_y_i;
  reg signed [DC_Y_W-1:0] s1_y_q;
  reg [INDEX_W-1:0] s1_index;
  reg [MGN_TICK_W-1:0] s1_tick;
  reg [3:0] s1_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid   <= 1'b0;
      s1_restart <= 1'b0;
      s1_flush   <= 1'b0;
    end else begin
      s1_valid   <= sample_take;
      s1_restart <= restart_now;
      s1_flush   <= flush_now;
    end
  end

  always @(posedge clk) begin
    if (sample_take) begin
      s1_y_i   <= dc_y_i;
      s1_y_q   <= dc_y_q;
      s1_index <= nco_phase_use[NCO_W-1-:INDEX_W];
      s1_tick  <= entry_tick;
      s1_phase <= entry_phase;
    end
  end

  // stage 2: sine and cosine from the quarter table
  wire [1:0] s1_quadrant = s1_index[8:7];
  wire [6:0] s1_offset = s1_index[6:0];
  wire [6:0] rom_up_magnitude;
  wire [6:0] rom_down_magnitude;

  mgn_fe_sine_rom u_rom_up (
      .index    (s1_offset),
      .magnitude(rom_up_magnitude)
  );

  mgn_fe_sine_rom u_rom_down (
      .index    (~s1_offset),
      .magnitude(rom_down_magnitude)
  );

  wire [6:0] sin_magnitude = s1_quadrant[0] ? rom_down_magnitude : rom_up_magnitude;
  wire [6:0] cos_magnitude = s1_quadrant[0] ? rom_up_magnitude : rom_down_magnitude;
  wire sin_negative = s1_quadrant[1];
  wire cos_negative = s1_quadrant[1] ^ s1_quadrant[0];

  reg s2_valid;
  reg s2_restart;
  reg s2_flush;
  reg signed [DC_Y_W-1:0] s2_y_i;
  reg signed [DC_Y_W-1:0] s2_y_q;
  reg signed [TRIG_W-1:0] s2_sin;
  reg signed [TRIG_W-1:0] s2_cos;
  reg [MGN_TICK_W-1:0] s2_tick;
  reg [3:0] s2_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid   <= 1'b0;
      s2_restart <= 1'b0;
      s2_flush   <= 1'b0;
    end else begin
      s2_valid   <= s1_valid && !cfg_restart;
      s2_restart <= s1_restart;
      s2_flush   <= s1_flush;
    end
  end

  always @(posedge clk) begin
    if (s1_valid) begin
      s2_y_i   <= s1_y_i;
      s2_y_q   <= s1_y_q;
      s2_sin   <= sin_negative ? -$signed({1'b0, sin_magnitude}) : $signed({1'b0, sin_magnitude});
      s2_cos   <= cos_negative ? -$signed({1'b0, cos_magnitude}) : $signed({1'b0, cos_magnitude});
      s2_tick  <= s1_tick;
      s2_phase <= s1_phase;
    end
  end

  // stage 3: products
  reg s3_valid;
  reg s3_restart;
  reg s3_flush;
  reg signed [PROD_W-1:0] s3_i_cos;
  reg signed [PROD_W-1:0] s3_q_sin;
  reg signed [PROD_W-1:0] s3_q_cos;
  reg signed [PROD_W-1:0] s3_i_sin;
  reg [MGN_TICK_W-1:0] s3_tick;
  reg [3:0] s3_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid   <= 1'b0;
      s3_restart <= 1'b0;
      s3_flush   <= 1'b0;
    end else begin
      s3_valid   <= s2_valid && !cfg_restart;
      s3_restart <= s2_restart;
      s3_flush   <= s2_flush;
    end
  end

  always @(posedge clk) begin
    if (s2_valid) begin
      s3_i_cos <= s2_y_i * s2_cos;
      s3_q_sin <= s2_y_q * s2_sin;
      s3_q_cos <= s2_y_q * s2_cos;
      s3_i_sin <= s2_y_i * s2_sin;
      s3_tick  <= s2_tick;
      s3_phase <= s2_phase;
    end
  end

  // stage 4: rotation by minus the NCO phase, rounded
  wire signed [PROD_W-1:0] mix_sum_i = s3_i_cos + s3_q_sin + 18'sd64;
  wire signed [PROD_W-1:0] mix_sum_q = s3_q_cos - s3_i_sin + 18'sd64;
  wire signed [PROD_W-1:0] mix_i = mix_sum_i >>> 7;
  wire signed [PROD_W-1:0] mix_q = mix_sum_q >>> 7;

  reg s4_valid;
  reg s4_restart;
  reg s4_flush;
  // The rounded mixer output fits 11 bits, and we keep it sign-extended to
  // the CIC width.
  reg signed [CIC_W-1:0] s4_m_i;
  reg signed [CIC_W-1:0] s4_m_q;
  reg [MGN_TICK_W-1:0] s4_tick;
  reg [3:0] s4_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid   <= 1'b0;
      s4_restart <= 1'b0;
      s4_flush   <= 1'b0;
    end else begin
      s4_valid   <= s3_valid && !cfg_restart;
      s4_restart <= s3_restart;
      s4_flush   <= s3_flush;
    end
  end

  always @(posedge clk) begin
    if (s3_valid) begin
      s4_m_i   <= mix_i;
      s4_m_q   <= mix_q;
      s4_tick  <= s3_tick;
      s4_phase <= s3_phase;
    end
  end

  // stages 5 to 10: decimators
  wire s6_valid;
  wire s6_gap;
  wire s6_flush;
  wire signed [CIC_W-1:0] s6_cic_i;
  wire signed [CIC_W-1:0] s6_cic_q;
  wire [MGN_TICK_W-1:0] s6_tick;
  wire s10_valid;
  wire s10_gap;
  wire s10_flush;
  wire signed [HB_W-1:0] s10_hb_i;
  wire signed [HB_W-1:0] s10_hb_q;
  wire [MGN_TICK_W-1:0] s10_tick;
  wire decim_flush_in_flight;

  mgn_fe_decim u_decim (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_rate       (cfg_rate),
      .cfg_restart    (cfg_restart),
      .in_valid       (s4_valid),
      .in_restart     (s4_restart),
      .in_flush       (s4_flush),
      .in_i           (s4_m_i),
      .in_q           (s4_m_q),
      .in_tick        (s4_tick),
      .in_phase       (s4_phase),
      .cic_out_valid  (s6_valid),
      .cic_out_gap    (s6_gap),
      .cic_out_flush  (s6_flush),
      .cic_out_i      (s6_cic_i),
      .cic_out_q      (s6_cic_q),
      .cic_out_tick   (s6_tick),
      .hb_out_valid   (s10_valid),
      .hb_out_gap     (s10_gap),
      .hb_out_flush   (s10_flush),
      .hb_out_i       (s10_hb_i),
      .hb_out_q       (s10_hb_q),
      .hb_out_tick    (s10_tick),
      .flush_in_flight(decim_flush_in_flight)
  );

  // flushes still inside the pipeline
  assign flush_in_flight = (s1_valid && s1_flush) || (s2_valid && s2_flush) ||
      (s3_valid && s3_flush) || (s4_valid && s4_flush) || decim_flush_in_flight;

  // rate select and output register
  wire hb_on = (cfg_rate == MGN_RATE_2M);
  wire signed [HB_W-1:0] full_rate_i = {{(HB_W - CIC_W) {s4_m_i[CIC_W-1]}}, s4_m_i};
  wire signed [HB_W-1:0] full_rate_q = {{(HB_W - CIC_W) {s4_m_q[CIC_W-1]}}, s4_m_q};
  wire signed [HB_W-1:0] cic_rate_i = {{(HB_W - CIC_W) {s6_cic_i[CIC_W-1]}}, s6_cic_i};
  wire signed [HB_W-1:0] cic_rate_q = {{(HB_W - CIC_W) {s6_cic_q[CIC_W-1]}}, s6_cic_q};
  reg select_valid;
  reg select_gap;
  reg select_flush;
  reg signed [7:0] select_i;
  reg signed [7:0] select_q;
  reg [MGN_TICK_W-1:0] select_tick;

  always @(*) begin
    case (cfg_rate)
      MGN_RATE_20M: begin
        select_valid = s4_valid;
        select_gap   = s4_restart;
        select_flush = s4_restart && s4_flush;
        select_i     = round_sat8(full_rate_i, 2);
        select_q     = round_sat8(full_rate_q, 2);
        select_tick  = s4_tick;
      end
      MGN_RATE_4M: begin
        select_valid = s6_valid;
        select_gap   = s6_gap;
        select_flush = s6_flush;
        select_i     = round_sat8(cic_rate_i, 7);
        select_q     = round_sat8(cic_rate_q, 7);
        select_tick  = s6_tick;
      end
      default: begin
        select_valid = s10_valid && hb_on;
        select_gap   = s10_gap;
        select_flush = s10_flush;
        select_i     = round_sat8(s10_hb_i, 16);
        select_q     = round_sat8(s10_hb_q, 16);
        select_tick  = s10_tick;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_gap   <= 1'b0;
      out_flush <= 1'b0;
      out_i     <= 8'd0;
      out_q     <= 8'd0;
      out_tick  <= {MGN_TICK_W{1'b0}};
    end else begin
      out_valid <= select_valid && !cfg_restart;
      out_gap   <= select_valid && !cfg_restart && select_gap;
      out_flush <= select_valid && !cfg_restart && select_flush;
      if (select_valid && !cfg_restart) begin
        out_i    <= select_i;
        out_q    <= select_q;
        out_tick <= select_tick;
      end
    end
  end

endmodule
