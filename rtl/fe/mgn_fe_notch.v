// One adaptive complex notch. The sample is mixed down by the notch NCO, a
// one-pole high-pass removes the DC of the mixed signal and the result is
// mixed back up, so the only recursion is one addition per sample. The
// frequency follows the tone by sign-sign steps taken from the sample eight
// places back, which lets samples arrive in back-to-back cycles.
module mgn_fe_notch #(
    parameter integer SIDE_W = 49
) (
    input  wire              clk,
    input  wire              rst_n,
    // settings
    input  wire              engage,
    input  wire              seed,
    input  wire [      31:0] seed_freq,
    input  wire              freeze,
    input  wire [       3:0] shift,
    input  wire [       4:0] step,
    input  wire              flush,
    output wire [      31:0] freq,
    // samples
    input  wire              in_valid,
    input  wire              in_keep,
    input  wire              in_gap,
    input  wire [SIDE_W-1:0] in_side,
    input  wire [      15:0] in_i,
    input  wire [      15:0] in_q,
    output reg               out_valid,
    output reg               out_keep,
    output reg  [SIDE_W-1:0] out_side,
    output reg  [      15:0] out_i,
    output reg  [      15:0] out_q
);

  localparam integer NCO_W = 32;
  localparam integer INDEX_W = 10;
  localparam integer DATA_W = 16;
  localparam integer TRIG_W = 16;
  localparam integer PROD_W = DATA_W + TRIG_W;
  localparam integer ACC_W = 25;
  localparam integer GEN_W = 3;
  localparam integer SEQ_W = 4;
  localparam integer HISTORY = 16;
  localparam integer SIGN_DELAY = 8;
  localparam [3:0] COUNT_FULL = 4'd8;

  function signed [DATA_W-1:0] round15(input signed [PROD_W:0] value);
    reg signed [PROD_W:0] rounded;
    begin
      rounded = (value + 33'sd16384) >>> 15;
      if (rounded > 33'sd32767) round15 = 16'sh7fff;
      else if (rounded < -33'sd32768) round15 = 16'sh8000;
      else round15 = rounded[DATA_W-1:0];
    end
  endfunction

  function signed [DATA_W-1:0] sat16(input signed [ACC_W-1:0] value);
    begin
      if (value > 25'sd32767) sat16 = 16'sh7fff;
      else if (value < -25'sd32768) sat16 = 16'sh8000;
      else sat16 = value[DATA_W-1:0];
    end
  endfunction

  // seed held until the next sample
  reg             seed_pending_q;
  reg [NCO_W-1:0] seed_freq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_pending_q <= 1'b0;
      seed_freq_q    <= {NCO_W{1'b0}};
    end else if (seed) begin
      seed_pending_q <= 1'b1;
      seed_freq_q    <= seed_freq;
    end else if (in_valid) begin
      seed_pending_q <= 1'b0;
    end
  end

  // NCO, start and adaptation at the sample's arrival
  reg  [  NCO_W-1:0] phase_q;
  reg  [  NCO_W-1:0] freq_q;
  reg                engaged_q;
  reg  [        3:0] count_q;
  reg  [  SEQ_W-1:0] seq_q;
  reg  [  GEN_W-1:0] gen_q;
  reg  [HISTORY-1:0] sign_pos_q;
  reg  [HISTORY-1:0] sign_neg_q;

  wire               start = engage && (!engaged_q || seed_pending_q || in_gap);
  wire [  NCO_W-1:0] phase_use = seed_pending_q ? {NCO_W{1'b0}} : phase_q;
  wire [  NCO_W-1:0] freq_use = seed_pending_q ? seed_freq_q : freq_q;
  wire [        3:0] count_use = start ? 4'd0 : count_q;
  wire [  SEQ_W-1:0] seq_use = start ? {SEQ_W{1'b0}} : seq_q;
  wire [  GEN_W-1:0] gen_use = start ? gen_q + 1'b1 : gen_q;
  wire [  SEQ_W-1:0] seq_back = seq_use - SIGN_DELAY[SEQ_W-1:0];
  wire               adapt = engage && (count_use == COUNT_FULL) && !freeze;
  wire [  NCO_W-1:0] step_value = {{(NCO_W - 1) {1'b0}}, 1'b1} << step;
  reg  [  NCO_W-1:0] freq_delta;

  always @(*) begin
    freq_delta = {NCO_W{1'b0}};
    if (adapt && sign_pos_q[seq_back]) freq_delta = step_value;
    else if (adapt && sign_neg_q[seq_back]) freq_delta = -step_value;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q   <= {NCO_W{1'b0}};
      freq_q    <= {NCO_W{1'b0}};
      engaged_q <= 1'b0;
      count_q   <= 4'd0;
      seq_q     <= {SEQ_W{1'b0}};
      gen_q     <= {GEN_W{1'b0}};
    end else if (in_valid) begin
      engaged_q <= engage;
      gen_q     <= gen_use;
      if (engage) begin
        phase_q <= phase_use + freq_use;
        freq_q  <= freq_use + freq_delta;
        count_q <= (count_use == COUNT_FULL) ? COUNT_FULL : count_use + 1'b1;
        seq_q   <= seq_use + 1'b1;
      end else begin
        phase_q <= phase_use;
        freq_q  <= freq_use;
        count_q <= 4'd0;
        seq_q   <= {SEQ_W{1'b0}};
      end
    end
  end

  assign freq = freq_q;

  // stage 1: table index
  reg                      s1_valid;
  reg                      s1_keep;
  reg                      s1_start;
  reg                      s1_engaged;
  reg        [  GEN_W-1:0] s1_gen;
  reg        [  SEQ_W-1:0] s1_seq;
  reg        [ SIDE_W-1:0] s1_side;
  reg        [INDEX_W-1:0] s1_index;
  reg signed [ DATA_W-1:0] s1_u_i;
  reg signed [ DATA_W-1:0] s1_u_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_keep  <= 1'b0;
    end else begin
      s1_valid <= in_valid;
      s1_keep  <= in_valid && in_keep && !flush;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      s1_start   <= start;
      s1_engaged <= engage;
      s1_gen     <= gen_use;
      s1_seq     <= seq_use;
      s1_side    <= in_side;
      s1_index   <= phase_use[NCO_W-1-:INDEX_W];
      s1_u_i     <= in_i;
      s1_u_q     <= in_q;
    end
  end

  // stage 2: sine and cosine from the quarter table
  wire [ 1:0] s1_quadrant = s1_index[9:8];
  wire [ 7:0] s1_offset = s1_index[7:0];
  wire [14:0] rom_up_magnitude;
  wire [14:0] rom_down_magnitude;

  mgn_fe_notch_rom u_rom_up (
      .index    (s1_offset),
      .magnitude(rom_up_magnitude)
  );

  mgn_fe_notch_rom u_rom_down (
      .index    (~s1_offset),
      .magnitude(rom_down_magnitude)
  );

  wire       [      14:0] sin_magnitude = s1_quadrant[0] ? rom_down_magnitude : rom_up_magnitude;
  wire       [      14:0] cos_magnitude = s1_quadrant[0] ? rom_up_magnitude : rom_down_magnitude;
  wire                    sin_negative = s1_quadrant[1];
  wire                    cos_negative = s1_quadrant[1] ^ s1_quadrant[0];

  reg                     s2_valid;
  reg                     s2_keep;
  reg                     s2_start;
  reg                     s2_engaged;
  reg        [ GEN_W-1:0] s2_gen;
  reg        [ SEQ_W-1:0] s2_seq;
  reg        [SIDE_W-1:0] s2_side;
  reg signed [DATA_W-1:0] s2_u_i;
  reg signed [DATA_W-1:0] s2_u_q;
  reg signed [TRIG_W-1:0] s2_cos;
  reg signed [TRIG_W-1:0] s2_sin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_keep  <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_keep  <= s1_keep && !flush;
    end
  end

  always @(posedge clk) begin
    if (s1_valid) begin
      s2_start   <= s1_start;
      s2_engaged <= s1_engaged;
      s2_gen     <= s1_gen;
      s2_seq     <= s1_seq;
      s2_side    <= s1_side;
      s2_u_i     <= s1_u_i;
      s2_u_q     <= s1_u_q;
      s2_sin     <= sin_negative ? -$signed({1'b0, sin_magnitude}) : $signed({1'b0, sin_magnitude});
      s2_cos     <= cos_negative ? -$signed({1'b0, cos_magnitude}) : $signed({1'b0, cos_magnitude});
    end
  end

  // stage 3: mix-down products
  reg                     s3_valid;
  reg                     s3_keep;
  reg                     s3_start;
  reg                     s3_engaged;
  reg        [ GEN_W-1:0] s3_gen;
  reg        [ SEQ_W-1:0] s3_seq;
  reg        [SIDE_W-1:0] s3_side;
  reg signed [DATA_W-1:0] s3_u_i;
  reg signed [DATA_W-1:0] s3_u_q;
  reg signed [TRIG_W-1:0] s3_cos;
  reg signed [TRIG_W-1:0] s3_sin;
  reg signed [PROD_W-1:0] s3_i_cos;
  reg signed [PROD_W-1:0] s3_q_sin;
  reg signed [PROD_W-1:0] s3_q_cos;
  reg signed [PROD_W-1:0] s3_i_sin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_keep  <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s3_keep  <= s2_keep && !flush;
    end
  end

  always @(posedge clk) begin
    if (s2_valid) begin
      s3_start   <= s2_start;
      s3_engaged <= s2_engaged;
      s3_gen     <= s2_gen;
      s3_seq     <= s2_seq;
      s3_side    <= s2_side;
      s3_u_i     <= s2_u_i;
      s3_u_q     <= s2_u_q;
      s3_cos     <= s2_cos;
      s3_sin     <= s2_sin;
      s3_i_cos   <= s2_u_i * s2_cos;
      s3_q_sin   <= s2_u_q * s2_sin;
      s3_q_cos   <= s2_u_q * s2_cos;
      s3_i_sin   <= s2_u_i * s2_sin;
    end
  end

  // stage 4: rounded mixed-down sample
  reg                     s4_valid;
  reg                     s4_keep;
  reg                     s4_start;
  reg                     s4_engaged;
  reg        [ GEN_W-1:0] s4_gen;
  reg        [ SEQ_W-1:0] s4_seq;
  reg        [SIDE_W-1:0] s4_side;
  reg signed [DATA_W-1:0] s4_u_i;
  reg signed [DATA_W-1:0] s4_u_q;
  reg signed [TRIG_W-1:0] s4_cos;
  reg signed [TRIG_W-1:0] s4_sin;
  reg signed [DATA_W-1:0] s4_w_i;
  reg signed [DATA_W-1:0] s4_w_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s4_keep  <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
      s4_keep  <= s3_keep && !flush;
    end
  end

  always @(posedge clk) begin
    if (s3_valid) begin
      s4_start   <= s3_start;
      s4_engaged <= s3_engaged;
      s4_gen     <= s3_gen;
      s4_seq     <= s3_seq;
      s4_side    <= s3_side;
      s4_u_i     <= s3_u_i;
      s4_u_q     <= s3_u_q;
      s4_cos     <= s3_cos;
      s4_sin     <= s3_sin;
      s4_w_i     <= round15({s3_i_cos[PROD_W-1], s3_i_cos} + {s3_q_sin[PROD_W-1], s3_q_sin});
      s4_w_q     <= round15({s3_q_cos[PROD_W-1], s3_q_cos} - {s3_i_sin[PROD_W-1], s3_i_sin});
    end
  end

  // stage 5: high-pass in the rotating frame, v accumulates e
  reg signed  [ACC_W-1:0] acc_i_q;
  reg signed  [ACC_W-1:0] acc_q_q;
  wire signed [ACC_W-1:0] acc_i_use = s4_start ? {ACC_W{1'b0}} : acc_i_q;
  wire signed [ACC_W-1:0] acc_q_use = s4_start ? {ACC_W{1'b0}} : acc_q_q;
  wire signed [ACC_W-1:0] low_i = acc_i_use >>> shift;
  wire signed [ACC_W-1:0] low_q = acc_q_use >>> shift;
  wire signed [ACC_W-1:0] diff_i = {{(ACC_W - DATA_W) {s4_w_i[DATA_W-1]}}, s4_w_i} - low_i;
  wire signed [ACC_W-1:0] diff_q = {{(ACC_W - DATA_W) {s4_w_q[DATA_W-1]}}, s4_w_q} - low_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_i_q <= {ACC_W{1'b0}};
      acc_q_q <= {ACC_W{1'b0}};
    end else if (s4_valid) begin
      acc_i_q <= s4_engaged ? acc_i_use + diff_i : {ACC_W{1'b0}};
      acc_q_q <= s4_engaged ? acc_q_use + diff_q : {ACC_W{1'b0}};
    end
  end

  reg                     s5_valid;
  reg                     s5_keep;
  reg                     s5_engaged;
  reg        [ GEN_W-1:0] s5_gen;
  reg        [ SEQ_W-1:0] s5_seq;
  reg        [SIDE_W-1:0] s5_side;
  reg signed [DATA_W-1:0] s5_u_i;
  reg signed [DATA_W-1:0] s5_u_q;
  reg signed [TRIG_W-1:0] s5_cos;
  reg signed [TRIG_W-1:0] s5_sin;
  reg signed [DATA_W-1:0] s5_d_i;
  reg signed [DATA_W-1:0] s5_d_q;
  reg signed [DATA_W-1:0] s5_l_i;
  reg signed [DATA_W-1:0] s5_l_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
      s5_keep  <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
      s5_keep  <= s4_keep && !flush;
    end
  end

  always @(posedge clk) begin
    if (s4_valid) begin
      s5_engaged <= s4_engaged;
      s5_gen     <= s4_gen;
      s5_seq     <= s4_seq;
      s5_side    <= s4_side;
      s5_u_i     <= s4_u_i;
      s5_u_q     <= s4_u_q;
      s5_cos     <= s4_cos;
      s5_sin     <= s4_sin;
      s5_d_i     <= sat16(diff_i);
      s5_d_q     <= sat16(diff_q);
      s5_l_i     <= sat16(low_i);
      s5_l_q     <= sat16(low_q);
    end
  end

  // stage 6: mix-up and adaptation products
  reg                     s6_valid;
  reg                     s6_keep;
  reg                     s6_engaged;
  reg        [ GEN_W-1:0] s6_gen;
  reg        [ SEQ_W-1:0] s6_seq;
  reg        [SIDE_W-1:0] s6_side;
  reg signed [DATA_W-1:0] s6_u_i;
  reg signed [DATA_W-1:0] s6_u_q;
  reg signed [PROD_W-1:0] s6_i_cos;
  reg signed [PROD_W-1:0] s6_q_sin;
  reg signed [PROD_W-1:0] s6_q_cos;
  reg signed [PROD_W-1:0] s6_i_sin;
  reg signed [PROD_W-1:0] s6_q_low_i;
  reg signed [PROD_W-1:0] s6_i_low_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_valid <= 1'b0;
      s6_keep  <= 1'b0;
    end else begin
      s6_valid <= s5_valid;
      s6_keep  <= s5_keep && !flush;
    end
  end

  always @(posedge clk) begin
    if (s5_valid) begin
      s6_engaged <= s5_engaged;
      s6_gen     <= s5_gen;
      s6_seq     <= s5_seq;
      s6_side    <= s5_side;
      s6_u_i     <= s5_u_i;
      s6_u_q     <= s5_u_q;
      s6_i_cos   <= s5_d_i * s5_cos;
      s6_q_sin   <= s5_d_q * s5_sin;
      s6_q_cos   <= s5_d_q * s5_cos;
      s6_i_sin   <= s5_d_i * s5_sin;
      s6_q_low_i <= s5_d_q * s5_l_i;
      s6_i_low_q <= s5_d_i * s5_l_q;
    end
  end

  // stage 7: output and adaptation sign
  wire signed [DATA_W-1:0] y_i = round15(
      {s6_i_cos[PROD_W-1], s6_i_cos} - {s6_q_sin[PROD_W-1], s6_q_sin}
  );
  wire signed [DATA_W-1:0] y_q = round15(
      {s6_q_cos[PROD_W-1], s6_q_cos} + {s6_i_sin[PROD_W-1], s6_i_sin}
  );
  wire signed [PROD_W:0] adapt_term = {s6_q_low_i[PROD_W-1], s6_q_low_i} -
      {s6_i_low_q[PROD_W-1], s6_i_low_q};
  wire sign_write = s6_valid && s6_engaged && (s6_gen == gen_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      out_keep   <= 1'b0;
      sign_pos_q <= {HISTORY{1'b0}};
      sign_neg_q <= {HISTORY{1'b0}};
    end else begin
      out_valid <= s6_valid;
      out_keep  <= s6_keep && !flush;
      if (sign_write) begin
        sign_pos_q[s6_seq] <= !adapt_term[PROD_W] && (adapt_term != {(PROD_W + 1) {1'b0}});
        sign_neg_q[s6_seq] <= adapt_term[PROD_W];
      end
    end
  end

  always @(posedge clk) begin
    if (s6_valid) begin
      out_side <= s6_side;
      out_i    <= s6_engaged ? y_i : s6_u_i;
      out_q    <= s6_engaged ? y_q : s6_u_q;
    end
  end

endmodule
