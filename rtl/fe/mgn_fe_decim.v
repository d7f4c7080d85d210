// CIC and half-band decimation of one front-end stream, after the mixer.
// The CIC integrators run on every mixed sample below 20.46 Msps and the
// combs emit every fifth one (4.092 Msps). At 2.046 Msps an 11-tap half-band
// filter halves that again. A restart zeroes the history of both filters,
// and the gap and flush flags ride on the next sample each filter emits.
module mgn_fe_decim (
    input  wire               clk,
    input  wire               rst_n,
    input  wire        [ 1:0] cfg_rate,
    input  wire               cfg_restart,
    input  wire               in_valid,
    input  wire               in_restart,
    input  wire               in_flush,
    input  wire signed [17:0] in_i,
    input  wire signed [17:0] in_q,
    input  wire        [47:0] in_tick,
    input  wire        [ 3:0] in_phase,
    output wire               cic_out_valid,
    output wire               cic_out_gap,
    output wire               cic_out_flush,
    output wire signed [17:0] cic_out_i,
    output wire signed [17:0] cic_out_q,
    output wire        [47:0] cic_out_tick,
    output wire               hb_out_valid,
    output wire               hb_out_gap,
    output wire               hb_out_flush,
    output wire signed [27:0] hb_out_i,
    output wire signed [27:0] hb_out_q,
    output wire        [47:0] hb_out_tick,
    output wire               flush_in_flight
);

  `include "mgn_defs.vh"

  localparam integer CIC_W = 18;
  localparam integer HB_TAPS = 11;
  localparam integer HB_PAIR_W = CIC_W + 1;
  localparam integer HB_W = 28;
  localparam [3:0] PHASE_CIC_A = 4'd4;
  localparam [3:0] PHASE_CIC_B = 4'd9;
  localparam [3:0] PHASE_HB = 4'd9;

  // stage 5: CIC integrators, idle at 20.46 Msps
  wire cic_on = (cfg_rate != MGN_RATE_20M);
  wire cic_take = in_valid && cic_on && !cfg_restart;
  reg signed [CIC_W-1:0] cic_i_int1_q;
  reg signed [CIC_W-1:0] cic_i_int2_q;
  reg signed [CIC_W-1:0] cic_i_int3_q;
  reg signed [CIC_W-1:0] cic_q_int1_q;
  reg signed [CIC_W-1:0] cic_q_int2_q;
  reg signed [CIC_W-1:0] cic_q_int3_q;
  wire signed [CIC_W-1:0] cic_i_int1_next = (in_restart ? {CIC_W{1'b0}} : cic_i_int1_q) + in_i;
  wire signed [CIC_W-1:0] cic_i_int2_next = (in_restart ? {CIC_W{1'b0}} : cic_i_int2_q) + cic_i_int1_next;
  wire signed [CIC_W-1:0] cic_i_int3_next = (in_restart ? {CIC_W{1'b0}} : cic_i_int3_q) + cic_i_int2_next;
  wire signed [CIC_W-1:0] cic_q_int1_next = (in_restart ? {CIC_W{1'b0}} : cic_q_int1_q) + in_q;
  wire signed [CIC_W-1:0] cic_q_int2_next = (in_restart ? {CIC_W{1'b0}} : cic_q_int2_q) + cic_q_int1_next;
  wire signed [CIC_W-1:0] cic_q_int3_next = (in_restart ? {CIC_W{1'b0}} : cic_q_int3_q) + cic_q_int2_next;

  reg s5_valid;
  reg s5_restart;
  reg s5_flush;
  reg s5_decimate;
  reg signed [CIC_W-1:0] s5_int_i;
  reg signed [CIC_W-1:0] s5_int_q;
  reg [MGN_TICK_W-1:0] s5_tick;
  reg [3:0] s5_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cic_i_int1_q  <= {CIC_W{1'b0}};
      cic_i_int2_q  <= {CIC_W{1'b0}};
      cic_i_int3_q  <= {CIC_W{1'b0}};
      cic_q_int1_q <= {CIC_W{1'b0}};
      cic_q_int2_q <= {CIC_W{1'b0}};
      cic_q_int3_q <= {CIC_W{1'b0}};
      s5_valid    <= 1'b0;
      s5_restart  <= 1'b0;
      s5_flush    <= 1'b0;
    end else begin
      s5_valid   <= cic_take;
      s5_restart <= in_restart;
      s5_flush   <= in_flush;
      if (cic_take) begin
        cic_i_int1_q <= cic_i_int1_next;
        cic_i_int2_q <= cic_i_int2_next;
        cic_i_int3_q <= cic_i_int3_next;
        cic_q_int1_q <= cic_q_int1_next;
        cic_q_int2_q <= cic_q_int2_next;
        cic_q_int3_q <= cic_q_int3_next;
      end
    end
  end

  always @(posedge clk) begin
    if (cic_take) begin
      s5_int_i    <= cic_i_int3_next;
      s5_int_q    <= cic_q_int3_next;
      s5_decimate <= (in_phase == PHASE_CIC_A) || (in_phase == PHASE_CIC_B);
      s5_tick     <= in_tick;
      s5_phase    <= in_phase;
    end
  end

  // stage 6: CIC combs on every fifth sample
  reg signed [CIC_W-1:0] comb_i_q[0:2];
  reg signed [CIC_W-1:0] comb_q_q[0:2];
  reg cic_gap_q;
  reg cic_flush_q;
  wire signed [CIC_W-1:0] comb_i_base0 = s5_restart ? {CIC_W{1'b0}} : comb_i_q[0];
  wire signed [CIC_W-1:0] comb_i_base1 = s5_restart ? {CIC_W{1'b0}} : comb_i_q[1];
  wire signed [CIC_W-1:0] comb_i_base2 = s5_restart ? {CIC_W{1'b0}} : comb_i_q[2];
  wire signed [CIC_W-1:0] comb_q_base0 = s5_restart ? {CIC_W{1'b0}} : comb_q_q[0];
  wire signed [CIC_W-1:0] comb_q_base1 = s5_restart ? {CIC_W{1'b0}} : comb_q_q[1];
  wire signed [CIC_W-1:0] comb_q_base2 = s5_restart ? {CIC_W{1'b0}} : comb_q_q[2];
  wire signed [CIC_W-1:0] comb_i_1 = s5_int_i - comb_i_base0;
  wire signed [CIC_W-1:0] comb_i_2 = comb_i_1 - comb_i_base1;
  wire signed [CIC_W-1:0] comb_i_3 = comb_i_2 - comb_i_base2;
  wire signed [CIC_W-1:0] comb_q_1 = s5_int_q - comb_q_base0;
  wire signed [CIC_W-1:0] comb_q_2 = comb_q_1 - comb_q_base1;
  wire signed [CIC_W-1:0] comb_q_3 = comb_q_2 - comb_q_base2;
  wire comb_take = s5_valid && !cfg_restart;
  wire comb_emit = comb_take && s5_decimate;

  reg s6_valid;
  reg s6_gap;
  reg s6_flush;
  reg signed [CIC_W-1:0] s6_cic_i;
  reg signed [CIC_W-1:0] s6_cic_q;
  reg [MGN_TICK_W-1:0] s6_tick;
  reg [3:0] s6_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_i_q[0] <= {CIC_W{1'b0}};
      comb_i_q[1] <= {CIC_W{1'b0}};
      comb_i_q[2] <= {CIC_W{1'b0}};
      comb_q_q[0] <= {CIC_W{1'b0}};
      comb_q_q[1] <= {CIC_W{1'b0}};
      comb_q_q[2] <= {CIC_W{1'b0}};
      cic_gap_q   <= 1'b0;
      cic_flush_q <= 1'b0;
      s6_valid    <= 1'b0;
      s6_gap      <= 1'b0;
      s6_flush    <= 1'b0;
    end else begin
      s6_valid <= comb_emit;
      if (comb_emit) begin
        comb_i_q[0] <= s5_int_i;
        comb_i_q[1] <= comb_i_1;
        comb_i_q[2] <= comb_i_2;
        comb_q_q[0] <= s5_int_q;
        comb_q_q[1] <= comb_q_1;
        comb_q_q[2] <= comb_q_2;
        cic_gap_q   <= 1'b0;
        cic_flush_q <= 1'b0;
        s6_gap      <= cic_gap_q || s5_restart;
        s6_flush    <= cic_flush_q || (s5_restart && s5_flush);
      end else if (comb_take && s5_restart) begin
        comb_i_q[0] <= {CIC_W{1'b0}};
        comb_i_q[1] <= {CIC_W{1'b0}};
        comb_i_q[2] <= {CIC_W{1'b0}};
        comb_q_q[0] <= {CIC_W{1'b0}};
        comb_q_q[1] <= {CIC_W{1'b0}};
        comb_q_q[2] <= {CIC_W{1'b0}};
        cic_gap_q   <= 1'b1;
        cic_flush_q <= cic_flush_q || s5_flush;
      end
    end
  end

  always @(posedge clk) begin
    if (comb_emit) begin
      s6_cic_i <= comb_i_3;
      s6_cic_q <= comb_q_3;
      s6_tick  <= s5_tick;
      s6_phase <= s5_phase;
    end
  end

  // stages 7 to 10: half-band, only at 2.046 Msps
  wire hb_on = (cfg_rate == MGN_RATE_2M);
  wire hb_take = s6_valid && hb_on && !cfg_restart;
  reg signed [CIC_W-1:0] hb_line_i_q[0:HB_TAPS-1];
  reg signed [CIC_W-1:0] hb_line_q_q[0:HB_TAPS-1];
  reg hb_gap_q;
  reg hb_flush_q;

  reg s7_valid;
  reg s7_gap;
  reg s7_flush;
  reg [MGN_TICK_W-1:0] s7_tick;

  integer tap;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (tap = 0; tap < HB_TAPS; tap = tap + 1) begin
        hb_line_i_q[tap] <= {CIC_W{1'b0}};
        hb_line_q_q[tap] <= {CIC_W{1'b0}};
      end
      hb_gap_q   <= 1'b0;
      hb_flush_q <= 1'b0;
      s7_valid   <= 1'b0;
      s7_gap     <= 1'b0;
      s7_flush   <= 1'b0;
    end else begin
      s7_valid <= hb_take && (s6_phase == PHASE_HB);
      if (hb_take) begin
        hb_line_i_q[0] <= s6_cic_i;
        hb_line_q_q[0] <= s6_cic_q;
        for (tap = 1; tap < HB_TAPS; tap = tap + 1) begin
          hb_line_i_q[tap] <= s6_gap ? {CIC_W{1'b0}} : hb_line_i_q[tap-1];
          hb_line_q_q[tap] <= s6_gap ? {CIC_W{1'b0}} : hb_line_q_q[tap-1];
        end
        if (s6_phase == PHASE_HB) begin
          s7_gap     <= hb_gap_q || s6_gap;
          s7_flush   <= hb_flush_q || (s6_gap && s6_flush);
          hb_gap_q   <= 1'b0;
          hb_flush_q <= 1'b0;
        end else if (s6_gap) begin
          hb_gap_q   <= 1'b1;
          hb_flush_q <= hb_flush_q || s6_flush;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (hb_take) begin
      s7_tick <= s6_tick;
    end
  end

  // symmetric pairs
  reg s8_valid;
  reg s8_gap;
  reg s8_flush;
  reg signed [HB_PAIR_W-1:0] s8_outer_i;
  reg signed [HB_PAIR_W-1:0] s8_middle_i;
  reg signed [HB_PAIR_W-1:0] s8_inner_i;
  reg signed [HB_PAIR_W-1:0] s8_center_i;
  reg signed [HB_PAIR_W-1:0] s8_outer_q;
  reg signed [HB_PAIR_W-1:0] s8_middle_q;
  reg signed [HB_PAIR_W-1:0] s8_inner_q;
  reg signed [HB_PAIR_W-1:0] s8_center_q;
  reg [MGN_TICK_W-1:0] s8_tick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s8_valid <= 1'b0;
      s8_gap   <= 1'b0;
      s8_flush <= 1'b0;
    end else begin
      s8_valid <= s7_valid && !cfg_restart;
      s8_gap   <= s7_gap;
      s8_flush <= s7_flush;
    end
  end

  always @(posedge clk) begin
    if (s7_valid) begin
      s8_outer_i  <= hb_line_i_q[0] + hb_line_i_q[10];
      s8_middle_i <= hb_line_i_q[2] + hb_line_i_q[8];
      s8_inner_i  <= hb_line_i_q[4] + hb_line_i_q[6];
      s8_center_i <= {hb_line_i_q[5][CIC_W-1], hb_line_i_q[5]};
      s8_outer_q  <= hb_line_q_q[0] + hb_line_q_q[10];
      s8_middle_q <= hb_line_q_q[2] + hb_line_q_q[8];
      s8_inner_q  <= hb_line_q_q[4] + hb_line_q_q[6];
      s8_center_q <= {hb_line_q_q[5][CIC_W-1], hb_line_q_q[5]};
      s8_tick     <= s7_tick;
    end
  end

  // coefficient products by shift and add: 3, 25, 150, 256
  function signed [HB_W-1:0] widen(input signed [HB_PAIR_W-1:0] value);
    begin
      widen = {{(HB_W - HB_PAIR_W) {value[HB_PAIR_W-1]}}, value};
    end
  endfunction

  reg s9_valid;
  reg s9_gap;
  reg s9_flush;
  reg signed [HB_W-1:0] s9_outer_i;
  reg signed [HB_W-1:0] s9_middle_i;
  reg signed [HB_W-1:0] s9_inner_i;
  reg signed [HB_W-1:0] s9_center_i;
  reg signed [HB_W-1:0] s9_outer_q;
  reg signed [HB_W-1:0] s9_middle_q;
  reg signed [HB_W-1:0] s9_inner_q;
  reg signed [HB_W-1:0] s9_center_q;
  reg [MGN_TICK_W-1:0] s9_tick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s9_valid <= 1'b0;
      s9_gap   <= 1'b0;
      s9_flush <= 1'b0;
    end else begin
      s9_valid <= s8_valid && !cfg_restart;
      s9_gap   <= s8_gap;
      s9_flush <= s8_flush;
    end
  end

  always @(posedge clk) begin
    if (s8_valid) begin
      s9_outer_i <= (widen(s8_outer_i) <<< 1) + widen(s8_outer_i);
      s9_middle_i <= (widen(s8_middle_i) <<< 4) + (widen(s8_middle_i) <<< 3) + widen(s8_middle_i);
      s9_inner_i <= (widen(
          s8_inner_i
      ) <<< 7) + (widen(
          s8_inner_i
      ) <<< 4) + (widen(
          s8_inner_i
      ) <<< 2) + (widen(
          s8_inner_i
      ) <<< 1);
      s9_center_i <= widen(s8_center_i) <<< 8;
      s9_outer_q <= (widen(s8_outer_q) <<< 1) + widen(s8_outer_q);
      s9_middle_q <= (widen(s8_middle_q) <<< 4) + (widen(s8_middle_q) <<< 3) + widen(s8_middle_q);
      s9_inner_q <= (widen(
          s8_inner_q
      ) <<< 7) + (widen(
          s8_inner_q
      ) <<< 4) + (widen(
          s8_inner_q
      ) <<< 2) + (widen(
          s8_inner_q
      ) <<< 1);
      s9_center_q <= widen(s8_center_q) <<< 8;
      s9_tick <= s8_tick;
    end
  end

  // tap sum
  reg s10_valid;
  reg s10_gap;
  reg s10_flush;
  reg signed [HB_W-1:0] s10_hb_i;
  reg signed [HB_W-1:0] s10_hb_q;
  reg [MGN_TICK_W-1:0] s10_tick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s10_valid <= 1'b0;
      s10_gap   <= 1'b0;
      s10_flush <= 1'b0;
    end else begin
      s10_valid <= s9_valid && !cfg_restart;
      s10_gap   <= s9_gap;
      s10_flush <= s9_flush;
    end
  end

  always @(posedge clk) begin
    if (s9_valid) begin
      s10_hb_i <= s9_outer_i - s9_middle_i + s9_inner_i + s9_center_i;
      s10_hb_q <= s9_outer_q - s9_middle_q + s9_inner_q + s9_center_q;
      s10_tick <= s9_tick;
    end
  end

  // flushes still inside the filters
  assign flush_in_flight = (s5_valid && s5_flush) || (s6_valid && s6_flush) ||
      (s7_valid && s7_flush) || (s8_valid && s8_flush) || (s9_valid && s9_flush) ||
      (s10_valid && s10_flush);

  assign cic_out_valid = s6_valid;
  assign cic_out_gap = s6_gap;
  assign cic_out_flush = s6_flush;
  assign cic_out_i = s6_cic_i;
  assign cic_out_q = s6_cic_q;
  assign cic_out_tick = s6_tick;
  assign hb_out_valid = s10_valid;
  assign hb_out_gap = s10_gap;
  assign hb_out_flush = s10_flush;
  assign hb_out_i = s10_hb_i;
  assign hb_out_q = s10_hb_q;
  assign hb_out_tick = s10_tick;

endmodule
