// Seek engine of one tracking lane. It runs its own copy of a channel's
// generator from the initial states, one chip per clock, keeping the last
// five replica values and the epoch step count, until the generator stands
// three chips past the prompt's start position. Near index 0 it starts one
// code period early so that the late taps see the end of the previous period.

module mgn_cgen_seek (
    input  wire        clk,
    input  wire        rst_n,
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
    input  wire [ 4:0] cfg_ovl_len,
    input  wire [19:0] cfg_overlay,
    input  wire [19:0] cfg_epoch_steps,
    input  wire        seek_start,
    input  wire [19:0] seek_chip,
    input  wire [ 4:0] seek_period,
    input  wire        seek_pilot,
    input  wire [ 1:0] seek_slot_sel,
    input  wire        seek_cancel,
    output wire        seek_busy,
    output wire        seek_done,
    output wire [26:0] seek_g1,
    output wire [26:0] seek_g2,
    output wire [19:0] seek_index,
    output wire [19:0] seek_g1_count,
    output wire        seek_slot,
    output wire [ 4:0] seek_gen_period,
    output wire [ 9:0] seek_hist,
    output wire [20:0] seek_epoch,
    output wire [19:0] seek_prompt_index,
    output wire [ 4:0] seek_prompt_period
);

  `include "mgn_defs.vh"
  `include "mgn_trk_defs.vh"

  localparam [1:0] SEEK_IDLE = 2'd0;
  localparam [1:0] SEEK_WALK = 2'd1;
  localparam [1:0] SEEK_TAIL = 2'd2;
  localparam [1:0] SEEK_DONE = 2'd3;
  localparam [1:0] TAIL_STEPS = 2'd2;
  localparam [1:0] SLOT_CM = 2'd1;
  localparam [1:0] SLOT_CL = 2'd2;

  reg [1:0] seek_state_q;
  reg [1:0] seek_tail_q;
  reg [26:0] seek_g1_q;
  reg [26:0] seek_g2_q;
  reg [19:0] seek_index_q;
  reg [19:0] seek_g1_count_q;
  reg seek_slot_q;
  reg [4:0] seek_period_q;
  reg [9:0] seek_hist_q;
  reg [TRK_EPOCH_W-1:0] seek_epoch_q;
  reg [TRK_EPOCH_W-1:0] seek_epoch_at_q;
  reg [19:0] seek_target_q;
  reg [4:0] seek_prompt_period_q;
  reg seek_wrap_needed_q;
  reg seek_wrapped_q;
  reg seek_pilot_q;
  reg [1:0] seek_slot_sel_q;

  // shared step
  wire step_chip;
  wire step_ovl;
  wire step_pair;
  wire [26:0] step_g1;
  wire [26:0] step_g2;
  wire [19:0] step_index;
  wire [19:0] step_g1_count;
  wire step_slot;
  wire [4:0] step_period;
  wire step_wrap;

  mgn_cgen_step u_step (
      .cfg_mode      (cfg_mode),
      .cfg_l2c_sel   (cfg_l2c_sel),
      .cfg_g1_len    (cfg_g1_len),
      .cfg_g2_len    (cfg_g2_len),
      .cfg_g1_taps   (cfg_g1_taps),
      .cfg_g1_init   (cfg_g1_init),
      .cfg_g2_taps   (cfg_g2_taps),
      .cfg_g2_init   (cfg_g2_init),
      .cfg_code_last (cfg_code_last),
      .cfg_g1_reset  (cfg_g1_reset),
      .cfg_ovl_en    (cfg_ovl_en),
      .cfg_ovl_len   (cfg_ovl_len),
      .cfg_overlay   (cfg_overlay),
      .state_g1      (seek_g1_q),
      .state_g2      (seek_g2_q),
      .state_index   (seek_index_q),
      .state_g1_count(seek_g1_count_q),
      .state_slot    (seek_slot_q),
      .state_period  (seek_period_q),
      .chip          (step_chip),
      .ovl           (step_ovl),
      .pair_mode     (step_pair),
      .next_g1       (step_g1),
      .next_g2       (step_g2),
      .next_index    (step_index),
      .next_g1_count (step_g1_count),
      .next_slot     (step_slot),
      .next_period   (step_period),
      .wrap          (step_wrap)
  );

  // replica value of the current chip: {zero, value}
  wire seek_zero = step_pair && ((seek_slot_sel_q == SLOT_CM && seek_slot_q) ||
      (seek_slot_sel_q == SLOT_CL && !seek_slot_q));
  wire [1:0] seek_replica = {seek_zero, step_chip ^ (seek_pilot_q && step_ovl)};

  // start values
  wire start_pair = (cfg_mode == MGN_GEN_CMCL) && (cfg_l2c_sel == 2'd0);
  wire [19:0] start_target = (seek_chip > cfg_code_last) ? 20'd0 : seek_chip;
  wire start_wrap_needed = start_pair ? (start_target == 20'd0) : (start_target < 20'd2);
  wire [4:0] start_period_back = (seek_period == 5'd0) ?
      ((cfg_ovl_len == 5'd0) ? 5'd0 : cfg_ovl_len - 5'd1) : seek_period - 5'd1;

  // walk
  wire [TRK_EPOCH_W-1:0] epoch_inc = seek_epoch_q + 1'b1;
  wire epoch_zero = step_wrap || (epoch_inc == {1'b0, cfg_epoch_steps});
  wire walk_arrive = (seek_index_q == seek_target_q) && !seek_slot_q &&
      (seek_wrapped_q || !seek_wrap_needed_q);
  wire walk_step = (seek_state_q == SEEK_WALK) ||
      (seek_state_q == SEEK_TAIL && seek_tail_q != 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seek_state_q         <= SEEK_IDLE;
      seek_tail_q          <= 2'd0;
      seek_g1_q            <= 27'd0;
      seek_g2_q            <= 27'd0;
      seek_index_q         <= 20'd0;
      seek_g1_count_q      <= 20'd0;
      seek_slot_q          <= 1'b0;
      seek_period_q        <= 5'd0;
      seek_hist_q          <= 10'd0;
      seek_epoch_q         <= {TRK_EPOCH_W{1'b0}};
      seek_epoch_at_q      <= {TRK_EPOCH_W{1'b0}};
      seek_target_q        <= 20'd0;
      seek_prompt_period_q <= 5'd0;
      seek_wrap_needed_q   <= 1'b0;
      seek_wrapped_q       <= 1'b0;
      seek_pilot_q         <= 1'b0;
      seek_slot_sel_q      <= 2'd0;
    end else if (seek_cancel) begin
      seek_state_q <= SEEK_IDLE;
    end else if (seek_start) begin
      seek_state_q         <= SEEK_WALK;
      seek_tail_q          <= 2'd0;
      seek_g1_q            <= cfg_g1_init;
      seek_g2_q            <= cfg_g2_init;
      seek_index_q         <= 20'd0;
      seek_g1_count_q      <= 20'd0;
      seek_slot_q          <= 1'b0;
      seek_period_q        <= start_wrap_needed ? start_period_back : seek_period;
      seek_hist_q          <= 10'd0;
      seek_epoch_q         <= {TRK_EPOCH_W{1'b0}};
      seek_target_q        <= start_target;
      seek_prompt_period_q <= seek_period;
      seek_wrap_needed_q   <= start_wrap_needed;
      seek_wrapped_q       <= 1'b0;
      seek_pilot_q         <= seek_pilot;
      seek_slot_sel_q      <= seek_slot_sel;
    end else begin
      if (walk_step) begin
        seek_hist_q     <= {seek_hist_q[7:0], seek_replica};
        seek_g1_q       <= step_g1;
        seek_g2_q       <= step_g2;
        seek_index_q    <= step_index;
        seek_g1_count_q <= step_g1_count;
        seek_slot_q     <= step_slot;
        seek_period_q   <= step_period;
        seek_epoch_q    <= epoch_zero ? {TRK_EPOCH_W{1'b0}} : epoch_inc;
        seek_wrapped_q  <= seek_wrapped_q || step_wrap;
      end

      case (seek_state_q)
        SEEK_WALK: begin
          if (walk_arrive) begin
            seek_state_q    <= SEEK_TAIL;
            seek_tail_q     <= TAIL_STEPS;
            seek_epoch_at_q <= seek_epoch_q;
          end
        end
        SEEK_TAIL: begin
          if (seek_tail_q == 2'd0) begin
            seek_state_q <= SEEK_DONE;
          end else begin
            seek_tail_q <= seek_tail_q - 2'd1;
          end
        end
        SEEK_DONE: seek_state_q <= SEEK_IDLE;
        default:   seek_state_q <= SEEK_IDLE;
      endcase
    end
  end

  assign seek_busy          = (seek_state_q != SEEK_IDLE);
  assign seek_done          = (seek_state_q == SEEK_DONE);
  assign seek_g1            = seek_g1_q;
  assign seek_g2            = seek_g2_q;
  assign seek_index         = seek_index_q;
  assign seek_g1_count      = seek_g1_count_q;
  assign seek_slot          = seek_slot_q;
  assign seek_gen_period    = seek_period_q;
  assign seek_hist          = seek_hist_q;
  assign seek_epoch         = seek_epoch_at_q;
  assign seek_prompt_index  = seek_target_q;
  assign seek_prompt_period = seek_prompt_period_q;

endmodule
