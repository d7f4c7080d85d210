// One chip step of a dual-LFSR or memory-code generator, with no state of its
// own. The acquisition core, the tracking slices and the seek engine keep their
// own state and step it through this logic. A step moves one chip, so in
// mode 2 with both codes it moves one slot, unless full_step asks for a pair.
// In mode 3 the chip is a bit of the current code word that the caller holds.

module mgn_cgen_step (
    input  wire [ 1:0] cfg_mode,
    input  wire [ 1:0] cfg_l2c_sel,
    input  wire [ 4:0] cfg_g1_len,
    input  wire [ 4:0] cfg_g2_len,
    input  wire [26:0] cfg_g1_taps,
    input  wire [26:0] cfg_g1_init,
    input  wire [26:0] cfg_g2_taps,
    input  wire [26:0] cfg_g2_init,
    input  wire [19:0] cfg_code_last,
    input  wire [19:0] cfg_g1_reset,
    input  wire        cfg_ovl_en,
    input  wire        cfg_ovl_mem,
    input  wire [11:0] cfg_ovl_len,
    input  wire [19:0] cfg_overlay,
    input  wire [31:0] mem_word,
    input  wire [31:0] ovl_word,
    input  wire        full_step,
    input  wire [26:0] state_g1,
    input  wire [26:0] state_g2,
    input  wire [19:0] state_index,
    input  wire [19:0] state_g1_count,
    input  wire        state_slot,
    input  wire [10:0] state_period,
    output reg         chip,
    output wire        ovl,
    output wire        pair_mode,
    output wire [26:0] next_g1,
    output wire [26:0] next_g2,
    output wire [19:0] next_index,
    output wire [19:0] next_g1_count,
    output wire        next_slot,
    output wire [10:0] next_period,
    output wire        wrap
);

  `include "mgn_defs.vh"

  localparam integer STAGES = 27;
  localparam [4:0] STAGES_LAST = 5'd27;
  localparam integer INDEX_W = 20;
  localparam integer PERIOD_W = MGN_OVL_PERIOD_W;
  localparam [1:0] L2C_BOTH = 2'd0;
  localparam [1:0] L2C_CL = 2'd2;

  // stage masks and output taps
  reg     [STAGES-1:0] step_g1_mask;
  reg     [STAGES-1:0] step_g2_mask;
  reg                  step_g1_out;
  reg                  step_g2_out;
  integer              stage;
  reg     [       4:0] stage_number;

  always @(*) begin
    step_g1_out = state_g1[0];
    step_g2_out = state_g2[0];
    for (stage = 0; stage < STAGES; stage = stage + 1) begin
      stage_number = stage[4:0] + 5'd1;
      step_g1_mask[stage] = (stage_number <= cfg_g1_len);
      step_g2_mask[stage] = (stage_number <= cfg_g2_len);
      if (stage_number == cfg_g1_len || (stage == STAGES - 1 && cfg_g1_len > STAGES_LAST)) begin
        step_g1_out = state_g1[stage];
      end
      if (stage_number == cfg_g2_len || (stage == STAGES - 1 && cfg_g2_len > STAGES_LAST)) begin
        step_g2_out = state_g2[stage];
      end
    end
  end

  wire step_g1_feedback = ^(state_g1 & cfg_g1_taps & step_g1_mask);
  wire step_g2_feedback = ^(state_g2 & cfg_g2_taps & step_g2_mask);
  wire [STAGES-1:0] step_g1_shifted = {state_g1[STAGES-2:0], step_g1_feedback};
  wire [STAGES-1:0] step_g2_shifted = {state_g2[STAGES-2:0], step_g2_feedback};

  // step plan; a full step shifts both registers even with both L2C codes
  wire step_pair = (cfg_mode == MGN_GEN_CMCL) && (cfg_l2c_sel == L2C_BOTH);
  wire step_by_slot = step_pair && !full_step;
  wire step_shift_g1 = !step_by_slot || !state_slot;
  wire step_shift_g2 = !step_by_slot || state_slot;
  wire step_next_index = !step_by_slot || state_slot;
  wire step_wrap = step_next_index && (state_index == cfg_code_last);
  wire [INDEX_W-1:0] step_g1_count_inc = state_g1_count + 1'b1;
  wire step_g1_short = step_shift_g1 && (cfg_g1_reset != 0) && (step_g1_count_inc == cfg_g1_reset);
  wire [PERIOD_W:0] step_period_inc = {1'b0, state_period} + 1'b1;
  wire step_period_wrap = (step_period_inc >= cfg_ovl_len);

  assign next_g1 = (step_wrap || step_g1_short) ? cfg_g1_init :
      (step_shift_g1 ? step_g1_shifted : state_g1);
  assign next_g2 = step_wrap ? cfg_g2_init : (step_shift_g2 ? step_g2_shifted : state_g2);
  assign next_index = step_wrap ? {INDEX_W{1'b0}} :
      (step_next_index ? state_index + 1'b1 : state_index);
  assign next_g1_count = (step_wrap || step_g1_short) ? {INDEX_W{1'b0}} :
      (step_shift_g1 ? step_g1_count_inc : state_g1_count);
  assign next_slot = !step_wrap && step_by_slot && !state_slot;
  assign next_period = !step_wrap ? state_period :
      (step_period_wrap ? {PERIOD_W{1'b0}} : step_period_inc[PERIOD_W-1:0]);

  // chip select
  always @(*) begin
    case (cfg_mode)
      MGN_GEN_GOLD: chip = step_g1_out ^ step_g2_out;
      MGN_GEN_CMCL: begin
        if (cfg_l2c_sel == L2C_BOTH) begin
          chip = state_slot ? step_g2_out : step_g1_out;
        end else if (cfg_l2c_sel == L2C_CL) begin
          chip = step_g2_out;
        end else begin
          chip = step_g1_out;
        end
      end
      MGN_GEN_MEM: chip = mem_word[state_index[4:0]];
      default: chip = step_g1_out;
    endcase
  end

  // register overlay bits above 19 read zero
  wire [31:0] step_overlay_wide = {12'd0, cfg_overlay};
  wire step_ovl_register = (cfg_ovl_len != 0) && (state_period[PERIOD_W-1:5] == 0) &&
      step_overlay_wide[state_period[4:0]];
  wire step_ovl_memory = ovl_word[state_period[4:0]];

  assign ovl       = cfg_ovl_en && (cfg_ovl_mem ? step_ovl_memory : step_ovl_register);
  assign pair_mode = step_pair;
  assign wrap      = step_wrap;

endmodule
