// Seek engine of one tracking lane. It runs its own copy of a channel's
// generator from the initial states, four chips per clock, keeping the last
// five replica values and the epoch step count, until the generator stands
// three chips past the prompt's start position. Near index 0 it starts one
// code period early, two for a code of one chip, so that the late taps see
// the end of the previous period.
// The channel's generator registers are copied in at the start, so the step
// chain runs from the engine's own flops only. A memory code needs no walk:
// the engine fetches the five code words and five overlay words from two
// positions before the prompt, takes the epoch count by a bit-serial
// remainder, and steps five chips through those words.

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
    input  wire        cfg_ovl_mem,
    input  wire [11:0] cfg_ovl_len,
    input  wire [19:0] cfg_overlay,
    input  wire [19:0] cfg_epoch_steps,
    input  wire        seek_start,
    input  wire [19:0] seek_chip,
    input  wire [10:0] seek_period,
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
    output wire [10:0] seek_gen_period,
    output wire [ 9:0] seek_hist,
    output wire [20:0] seek_epoch,
    output wire [19:0] seek_prompt_index,
    output wire [10:0] seek_prompt_period,
    output wire [95:0] seek_code_words,
    output wire [95:0] seek_ovl_words,
    output wire        fetch_req,
    output wire [12:0] fetch_addr,
    output wire [ 7:0] fetch_age,
    input  wire        fetch_gnt,
    input  wire        fetch_rvalid,
    input  wire [31:0] fetch_rdata
);

  `include "mgn_defs.vh"
  `include "mgn_trk_defs.vh"
  `include "mgn_cmem_word.vh"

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
  reg [10:0] seek_period_q;
  reg [9:0] seek_hist_q;
  reg [TRK_EPOCH_W-1:0] seek_epoch_q;
  reg [TRK_EPOCH_W-1:0] seek_epoch_at_q;
  reg [19:0] seek_target_q;
  reg [10:0] seek_prompt_period_q;
  reg [1:0] seek_wraps_needed_q;
  reg [1:0] seek_wraps_q;
  reg seek_pilot_q;
  reg [1:0] seek_slot_sel_q;

  // generator registers of the channel, copied at the start
  reg [1:0] seek_mode_q;
  reg [1:0] seek_l2c_sel_q;
  reg [4:0] seek_g1_len_q;
  reg [4:0] seek_g2_len_q;
  reg [26:0] seek_g1_taps_q;
  reg [26:0] seek_g1_init_q;
  reg [26:0] seek_g2_taps_q;
  reg [26:0] seek_g2_init_q;
  reg [19:0] seek_code_last_q;
  reg [19:0] seek_g1_reset_q;
  reg seek_ovl_en_q;
  reg seek_ovl_mem_q;
  reg [11:0] seek_ovl_len_q;
  reg [19:0] seek_overlay_q;
  reg [19:0] seek_epoch_steps_q;

  // four chained steps per cycle
  localparam integer RATE = 4;

  wire [27*(RATE+1)-1:0] chain_g1;
  wire [27*(RATE+1)-1:0] chain_g2;
  wire [20*(RATE+1)-1:0] chain_index;
  wire [20*(RATE+1)-1:0] chain_g1_count;
  wire [RATE:0] chain_slot;
  wire [11*(RATE+1)-1:0] chain_period;
  wire [10*(RATE+1)-1:0] chain_hist;
  wire [TRK_EPOCH_W*(RATE+1)-1:0] chain_epoch;
  wire [2*(RATE+1)-1:0] chain_wraps;
  wire [RATE-1:0] chain_arrive;
  wire [RATE-1:0] chain_pair;

  assign chain_g1[0+:27]             = seek_g1_q;
  assign chain_g2[0+:27]             = seek_g2_q;
  assign chain_index[0+:20]          = seek_index_q;
  assign chain_g1_count[0+:20]       = seek_g1_count_q;
  assign chain_slot[0]               = seek_slot_q;
  assign chain_period[0+:11]         = seek_period_q;
  assign chain_hist[0+:10]           = seek_hist_q;
  assign chain_epoch[0+:TRK_EPOCH_W] = seek_epoch_q;
  assign chain_wraps[0+:2]           = seek_wraps_q;

  genvar link;
  generate
    for (link = 0; link < RATE; link = link + 1) begin : g_link
      wire                   step_chip;
      wire                   step_ovl;
      wire                   step_wrap;
      wire [TRK_EPOCH_W-1:0] epoch_now = chain_epoch[link*TRK_EPOCH_W+:TRK_EPOCH_W];
      wire [TRK_EPOCH_W-1:0] epoch_inc = epoch_now + 1'b1;

      mgn_cgen_step u_step (
          .cfg_mode      (seek_mode_q),
          .cfg_l2c_sel   (seek_l2c_sel_q),
          .cfg_g1_len    (seek_g1_len_q),
          .cfg_g2_len    (seek_g2_len_q),
          .cfg_g1_taps   (seek_g1_taps_q),
          .cfg_g1_init   (seek_g1_init_q),
          .cfg_g2_taps   (seek_g2_taps_q),
          .cfg_g2_init   (seek_g2_init_q),
          .cfg_code_last (seek_code_last_q),
          .cfg_g1_reset  (seek_g1_reset_q),
          .cfg_ovl_en    (seek_ovl_en_q),
          .cfg_ovl_mem   (seek_ovl_mem_q),
          .cfg_ovl_len   (seek_ovl_len_q),
          .cfg_overlay   (seek_overlay_q),
          .mem_word      (32'd0),
          .ovl_word      (32'd0),
          .full_step     (1'b0),
          .state_g1      (chain_g1[link*27+:27]),
          .state_g2      (chain_g2[link*27+:27]),
          .state_index   (chain_index[link*20+:20]),
          .state_g1_count(chain_g1_count[link*20+:20]),
          .state_slot    (chain_slot[link]),
          .state_period  (chain_period[link*11+:11]),
          .chip          (step_chip),
          .ovl           (step_ovl),
          .pair_mode     (chain_pair[link]),
          .next_g1       (chain_g1[(link+1)*27+:27]),
          .next_g2       (chain_g2[(link+1)*27+:27]),
          .next_index    (chain_index[(link+1)*20+:20]),
          .next_g1_count (chain_g1_count[(link+1)*20+:20]),
          .next_slot     (chain_slot[link+1]),
          .next_period   (chain_period[(link+1)*11+:11]),
          .wrap          (step_wrap)
      );

      // replica value of this link's chip: {zero, value}
      wire step_masked = chain_pair[link] && ((seek_slot_sel_q == SLOT_CM && chain_slot[link]) ||
          (seek_slot_sel_q == SLOT_CL && !chain_slot[link]));
      wire [1:0] step_replica = {step_masked, step_chip ^ (seek_pilot_q && step_ovl)};
      wire step_zero = step_wrap || (epoch_inc == {1'b0, seek_epoch_steps_q});

      assign chain_hist[(link+1)*10+:10] = {chain_hist[link*10+:8], step_replica};
      assign chain_epoch[(link+1)*TRK_EPOCH_W+:TRK_EPOCH_W] = step_zero ? {TRK_EPOCH_W{1'b0}} :
          epoch_inc;
      assign chain_wraps[(link+1)*2+:2] = (chain_wraps[link*2+:2] == 2'd2) ? 2'd2 :
          chain_wraps[link*2+:2] + {1'b0, step_wrap};
      assign chain_arrive[link] = (chain_index[link*20+:20] == seek_target_q) && !chain_slot[link] &&
          (chain_wraps[link*2+:2] >= seek_wraps_needed_q);
    end
  endgenerate

  // first arrival this cycle: take the state one step past it
  reg     [2:0] walk_take;
  reg           walk_arrive;
  integer       arrive_link;

  always @(*) begin
    walk_take   = RATE[2:0];
    walk_arrive = 1'b0;
    for (arrive_link = RATE - 1; arrive_link >= 0; arrive_link = arrive_link - 1) begin
      if (chain_arrive[arrive_link]) begin
        walk_take   = arrive_link[2:0] + 3'd1;
        walk_arrive = 1'b1;
      end
    end
  end

  wire    [            2:0] walk_link = (seek_state_q == SEEK_WALK) ? walk_take : 3'd1;
  wire    [            2:0] walk_arrive_link = walk_take - 3'd1;

  // chain state that the cycle ends in, and the epoch count at the arrival
  reg     [           26:0] walk_g1;
  reg     [           26:0] walk_g2;
  reg     [           19:0] walk_index;
  reg     [           19:0] walk_g1_count;
  reg                       walk_slot;
  reg     [           10:0] walk_period;
  reg     [            9:0] walk_hist;
  reg     [TRK_EPOCH_W-1:0] walk_epoch;
  reg     [            1:0] walk_wraps;
  reg     [TRK_EPOCH_W-1:0] walk_epoch_at;
  integer                   pick_link;

  always @(*) begin
    walk_g1       = chain_g1[0+:27];
    walk_g2       = chain_g2[0+:27];
    walk_index    = chain_index[0+:20];
    walk_g1_count = chain_g1_count[0+:20];
    walk_slot     = chain_slot[0];
    walk_period   = chain_period[0+:11];
    walk_hist     = chain_hist[0+:10];
    walk_epoch    = chain_epoch[0+:TRK_EPOCH_W];
    walk_wraps    = chain_wraps[0+:2];
    walk_epoch_at = chain_epoch[0+:TRK_EPOCH_W];
    for (pick_link = 1; pick_link <= RATE; pick_link = pick_link + 1) begin
      if (walk_link == pick_link[2:0]) begin
        walk_g1       = chain_g1[pick_link*27+:27];
        walk_g2       = chain_g2[pick_link*27+:27];
        walk_index    = chain_index[pick_link*20+:20];
        walk_g1_count = chain_g1_count[pick_link*20+:20];
        walk_slot     = chain_slot[pick_link];
        walk_period   = chain_period[pick_link*11+:11];
        walk_hist     = chain_hist[pick_link*10+:10];
        walk_epoch    = chain_epoch[pick_link*TRK_EPOCH_W+:TRK_EPOCH_W];
        walk_wraps    = chain_wraps[pick_link*2+:2];
      end
      if (walk_arrive_link == pick_link[2:0]) begin
        walk_epoch_at = chain_epoch[pick_link*TRK_EPOCH_W+:TRK_EPOCH_W];
      end
    end
  end

  // start values
  wire start_memory = (cfg_mode == MGN_GEN_MEM);
  wire start_pair = (cfg_mode == MGN_GEN_CMCL) && (cfg_l2c_sel == 2'd0);
  wire [19:0] start_target = (seek_chip > cfg_code_last) ? 20'd0 : seek_chip;

  // The two positions before the prompt lie in the previous code period when the prompt is near index
  // 0, and two periods back for a code of one chip, so the walk starts that many periods early.
  wire start_wrap_needed = start_pair ? (start_target == 20'd0) : (start_target < 20'd2);
  wire start_one_chip = !start_pair && (cfg_code_last == 20'd0);
  wire [1:0] start_wraps = start_wrap_needed ? (start_one_chip ? 2'd2 : 2'd1) : 2'd0;
  wire [11:0] start_ovl_last = cfg_ovl_len - 12'd1;
  wire [10:0] start_period_back = (seek_period == 11'd0) ?
      ((cfg_ovl_len == 12'd0) ? 11'd0 : start_ovl_last[10:0]) : seek_period - 11'd1;
  wire [10:0] start_period_two_back = (start_period_back == 11'd0) ?
      ((cfg_ovl_len == 12'd0) ? 11'd0 : start_ovl_last[10:0]) : start_period_back - 11'd1;
  wire [10:0] start_period = (start_wraps == 2'd2) ? start_period_two_back :
      ((start_wraps == 2'd1) ? start_period_back : seek_period);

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
      seek_period_q        <= 11'd0;
      seek_hist_q          <= 10'd0;
      seek_epoch_q         <= {TRK_EPOCH_W{1'b0}};
      seek_epoch_at_q      <= {TRK_EPOCH_W{1'b0}};
      seek_target_q        <= 20'd0;
      seek_prompt_period_q <= 11'd0;
      seek_wraps_needed_q  <= 2'd0;
      seek_wraps_q         <= 2'd0;
      seek_pilot_q         <= 1'b0;
      seek_slot_sel_q      <= 2'd0;
      seek_mode_q          <= 2'd0;
      seek_l2c_sel_q       <= 2'd0;
      seek_g1_len_q        <= 5'd0;
      seek_g2_len_q        <= 5'd0;
      seek_g1_taps_q       <= 27'd0;
      seek_g1_init_q       <= 27'd0;
      seek_g2_taps_q       <= 27'd0;
      seek_g2_init_q       <= 27'd0;
      seek_code_last_q     <= 20'd0;
      seek_g1_reset_q      <= 20'd0;
      seek_ovl_en_q        <= 1'b0;
      seek_ovl_mem_q       <= 1'b0;
      seek_ovl_len_q       <= 12'd0;
      seek_overlay_q       <= 20'd0;
      seek_epoch_steps_q   <= 20'd0;
    end else if (seek_cancel) begin
      seek_state_q <= SEEK_IDLE;
    end else if (seek_start) begin
      seek_state_q         <= start_memory ? SEEK_IDLE : SEEK_WALK;
      seek_tail_q          <= 2'd0;
      seek_g1_q            <= cfg_g1_init;
      seek_g2_q            <= cfg_g2_init;
      seek_index_q         <= 20'd0;
      seek_g1_count_q      <= 20'd0;
      seek_slot_q          <= 1'b0;
      seek_period_q        <= start_period;
      seek_hist_q          <= 10'd0;
      seek_epoch_q         <= {TRK_EPOCH_W{1'b0}};
      seek_target_q        <= start_target;
      seek_prompt_period_q <= seek_period;
      seek_wraps_needed_q  <= start_wraps;
      seek_wraps_q         <= 2'd0;
      seek_pilot_q         <= seek_pilot;
      seek_slot_sel_q      <= seek_slot_sel;
      seek_mode_q          <= cfg_mode;
      seek_l2c_sel_q       <= cfg_l2c_sel;
      seek_g1_len_q        <= cfg_g1_len;
      seek_g2_len_q        <= cfg_g2_len;
      seek_g1_taps_q       <= cfg_g1_taps;
      seek_g1_init_q       <= cfg_g1_init;
      seek_g2_taps_q       <= cfg_g2_taps;
      seek_g2_init_q       <= cfg_g2_init;
      seek_code_last_q     <= cfg_code_last;
      seek_g1_reset_q      <= cfg_g1_reset;
      seek_ovl_en_q        <= cfg_ovl_en;
      seek_ovl_mem_q       <= cfg_ovl_mem;
      seek_ovl_len_q       <= cfg_ovl_len;
      seek_overlay_q       <= cfg_overlay;
      seek_epoch_steps_q   <= cfg_epoch_steps;
    end else begin
      if (walk_step) begin
        seek_hist_q     <= walk_hist;
        seek_g1_q       <= walk_g1;
        seek_g2_q       <= walk_g2;
        seek_index_q    <= walk_index;
        seek_g1_count_q <= walk_g1_count;
        seek_slot_q     <= walk_slot;
        seek_period_q   <= walk_period;
        seek_epoch_q    <= walk_epoch;
        seek_wraps_q    <= walk_wraps;
      end

      case (seek_state_q)
        SEEK_WALK: begin
          if (walk_arrive) begin
            seek_state_q    <= SEEK_TAIL;
            seek_tail_q     <= TAIL_STEPS;
            seek_epoch_at_q <= walk_epoch_at;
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

  // memory code seek
  localparam [2:0] MEM_IDLE = 3'd0;
  localparam [2:0] MEM_FETCH = 3'd1;
  localparam [2:0] MEM_STEP = 3'd2;
  localparam [2:0] MEM_DONE = 3'd3;
  localparam [2:0] MEM_DRAIN = 3'd4;
  localparam integer BUF_WORDS = 5;
  localparam [3:0] CODE_FETCHES = 4'd5;
  localparam [3:0] ALL_FETCHES = 4'd10;
  localparam [2:0] STEPS = 3'd5;

  wire start_ovl_fetch = cfg_ovl_mem && cfg_ovl_en;

  // The walk starts two positions before the prompt, which is index 0 for a code of one chip.
  wire [19:0] start_back = start_one_chip ? 20'd0 : start_target + cfg_code_last - 20'd1;
  wire [19:0] start_index = start_wrap_needed ? start_back : start_target - 20'd2;

  reg [2:0] mem_state_q;
  reg [3:0] mem_issued_q;
  reg [3:0] mem_received_q;
  reg [3:0] mem_total_q;
  reg [14:0] mem_code_word_q;
  reg [14:0] mem_ovl_word_q;
  reg [7:0] mem_age_q;
  reg [31:0] mem_code_buf_q[0:BUF_WORDS-1];
  reg [31:0] mem_ovl_buf_q[0:BUF_WORDS-1];
  reg [2:0] mem_code_pos_q;
  reg [2:0] mem_ovl_pos_q;
  reg [2:0] mem_steps_q;
  reg [19:0] mem_index_q;
  reg [10:0] mem_period_q;
  reg [9:0] mem_hist_q;
  reg [19:0] rem_dividend_q;
  reg [TRK_EPOCH_W-1:0] rem_q;
  reg [4:0] rem_bits_q;
  reg mem_ovl_fetch_q;

  wire [14:0] mem_code_last = seek_code_last_q[19:5];
  wire [10:0] mem_ovl_last_bit = seek_g1_reset_q[10:0] - 11'd1;
  wire [14:0] mem_ovl_last = {9'd0, mem_ovl_last_bit[10:5]};
  wire mem_fetching = (mem_state_q == MEM_FETCH) && (mem_issued_q != mem_total_q);
  reg fetch_req_hold_q;
  wire mem_drain_req = (mem_state_q == MEM_DRAIN) && fetch_req_hold_q;
  wire mem_fetch_code = (mem_issued_q < CODE_FETCHES);
  wire mem_take = fetch_gnt && (mem_fetching || mem_drain_req);

  // bit-serial remainder of the start chip by EPOCH_STEPS; a zero divisor leaves the chip
  wire [TRK_EPOCH_W-1:0] rem_shift = {rem_q[TRK_EPOCH_W-2:0], rem_dividend_q[19]};
  wire [TRK_EPOCH_W-1:0] rem_divisor = {1'b0, seek_epoch_steps_q};
  wire rem_busy = (rem_bits_q != 5'd0);

  // one memory step through the fetched words
  wire [31:0] mem_code_now = mem_code_buf_q[mem_code_pos_q];
  wire [31:0] mem_ovl_now = mem_ovl_buf_q[mem_ovl_pos_q];
  wire mem_chip;
  wire mem_ovl;
  wire mem_wrap;
  wire [19:0] mem_index_next;
  wire [10:0] mem_period_next;
  wire mem_unused_pair;
  wire [26:0] mem_unused_g1;
  wire [26:0] mem_unused_g2;
  wire [19:0] mem_unused_g1_count;
  wire mem_unused_slot;

  mgn_cgen_step u_mem_step (
      .cfg_mode      (MGN_GEN_MEM),
      .cfg_l2c_sel   (2'd0),
      .cfg_g1_len    (5'd0),
      .cfg_g2_len    (5'd0),
      .cfg_g1_taps   (27'd0),
      .cfg_g1_init   (27'd0),
      .cfg_g2_taps   (27'd0),
      .cfg_g2_init   (27'd0),
      .cfg_code_last (seek_code_last_q),
      .cfg_g1_reset  (20'd0),
      .cfg_ovl_en    (seek_ovl_en_q),
      .cfg_ovl_mem   (seek_ovl_mem_q),
      .cfg_ovl_len   (seek_ovl_len_q),
      .cfg_overlay   (seek_overlay_q),
      .mem_word      (mem_code_now),
      .ovl_word      (mem_ovl_now),
      .full_step     (1'b0),
      .state_g1      (27'd0),
      .state_g2      (27'd0),
      .state_index   (mem_index_q),
      .state_g1_count(20'd0),
      .state_slot    (1'b0),
      .state_period  (mem_period_q),
      .chip          (mem_chip),
      .ovl           (mem_ovl),
      .pair_mode     (mem_unused_pair),
      .next_g1       (mem_unused_g1),
      .next_g2       (mem_unused_g2),
      .next_index    (mem_index_next),
      .next_g1_count (mem_unused_g1_count),
      .next_slot     (mem_unused_slot),
      .next_period   (mem_period_next),
      .wrap          (mem_wrap)
  );

  // Word positions stop at 2, which only codes or overlays of one word reach.
  wire mem_code_enter = (mem_index_next[4:0] == 5'd0) && (mem_code_pos_q != 3'd2);
  wire mem_ovl_enter = mem_ovl_fetch_q && mem_wrap && (mem_period_next[4:0] == 5'd0) &&
      (mem_ovl_pos_q != 3'd2);
  integer buf_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_state_q      <= MEM_IDLE;
      mem_issued_q     <= 4'd0;
      mem_received_q   <= 4'd0;
      mem_total_q      <= 4'd0;
      mem_code_word_q  <= 15'd0;
      mem_ovl_word_q   <= 15'd0;
      mem_age_q        <= 8'd0;
      mem_code_pos_q   <= 3'd0;
      mem_ovl_pos_q    <= 3'd0;
      mem_steps_q      <= 3'd0;
      mem_index_q      <= 20'd0;
      mem_period_q     <= 11'd0;
      mem_hist_q       <= 10'd0;
      rem_dividend_q   <= 20'd0;
      rem_q            <= {TRK_EPOCH_W{1'b0}};
      rem_bits_q       <= 5'd0;
      mem_ovl_fetch_q  <= 1'b0;
      fetch_req_hold_q <= 1'b0;
      for (buf_word = 0; buf_word < BUF_WORDS; buf_word = buf_word + 1) begin
        mem_code_buf_q[buf_word] <= 32'd0;
        mem_ovl_buf_q[buf_word]  <= 32'd0;
      end
    end else begin
      // fetch accounting, also while draining after a cancel
      if (mem_take) begin
        mem_issued_q <= mem_issued_q + 4'd1;
        if (mem_fetch_code) begin
          mem_code_word_q <= mgn_word_after(mem_code_word_q, mem_code_last);
        end else begin
          mem_ovl_word_q <= mgn_word_after(mem_ovl_word_q, mem_ovl_last);
        end
      end
      if (fetch_rvalid) begin
        mem_received_q <= mem_received_q + 4'd1;
        if (mem_state_q == MEM_FETCH && mem_received_q < CODE_FETCHES) begin
          mem_code_buf_q[mem_received_q[2:0]] <= fetch_rdata;
        end else if (mem_state_q == MEM_FETCH) begin
          mem_ovl_buf_q[mem_received_q[2:0]-3'd5] <= fetch_rdata;
        end
      end
      if (mem_take || (seek_start && start_memory)) begin
        mem_age_q <= 8'd0;
      end else if (mem_age_q != 8'd255) begin
        mem_age_q <= mem_age_q + 8'd1;
      end
      if (fetch_gnt) begin
        fetch_req_hold_q <= 1'b0;
      end

      if (rem_busy) begin
        rem_q          <= (rem_shift >= rem_divisor) ? rem_shift - rem_divisor : rem_shift;
        rem_dividend_q <= {rem_dividend_q[18:0], 1'b0};
        rem_bits_q     <= rem_bits_q - 5'd1;
      end

      case (mem_state_q)
        MEM_FETCH: begin
          if (seek_cancel) begin
            mem_state_q      <= MEM_DRAIN;
            fetch_req_hold_q <= mem_fetching && !fetch_gnt;
          end else if (mem_received_q == mem_total_q && !rem_busy) begin
            mem_state_q <= MEM_STEP;
            mem_steps_q <= STEPS;
          end
        end
        MEM_STEP: begin
          if (seek_cancel) begin
            mem_state_q <= MEM_IDLE;
          end else begin
            mem_hist_q   <= {mem_hist_q[7:0], 1'b0, mem_chip ^ (seek_pilot_q && mem_ovl)};
            mem_index_q  <= mem_index_next;
            mem_period_q <= mem_period_next;
            if (mem_code_enter) mem_code_pos_q <= mem_code_pos_q + 3'd1;
            if (mem_ovl_enter) mem_ovl_pos_q <= mem_ovl_pos_q + 3'd1;
            mem_steps_q <= mem_steps_q - 3'd1;
            if (mem_steps_q == 3'd1) begin
              mem_state_q <= MEM_DONE;
            end
          end
        end
        MEM_DONE: mem_state_q <= MEM_IDLE;
        MEM_DRAIN: begin
          if (!fetch_req_hold_q && mem_issued_q == mem_received_q) begin
            mem_state_q <= MEM_IDLE;
          end
        end
        default: begin
          if (seek_start && start_memory) begin
            mem_state_q     <= MEM_FETCH;
            mem_issued_q    <= 4'd0;
            mem_received_q  <= 4'd0;
            mem_total_q     <= start_ovl_fetch ? ALL_FETCHES : CODE_FETCHES;
            mem_code_word_q <= start_index[19:5];
            mem_ovl_word_q  <= {9'd0, start_period[10:5]};
            mem_code_pos_q  <= 3'd0;
            mem_ovl_pos_q   <= 3'd0;
            mem_index_q     <= start_index;
            mem_period_q    <= start_period;
            mem_hist_q      <= 10'd0;
            mem_ovl_fetch_q <= start_ovl_fetch;
            rem_dividend_q  <= start_target;
            rem_q           <= {TRK_EPOCH_W{1'b0}};
            rem_bits_q      <= 5'd20;
          end
        end
      endcase
    end
  end

  wire [12:0] mem_fetch_addr = mem_fetch_code ? seek_g1_taps_q[12:0] + mem_code_word_q[12:0] :
      seek_g2_taps_q[12:0] + mem_ovl_word_q[12:0];
  reg [12:0] fetch_addr_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_addr_hold_q <= 13'd0;
    end else if (mem_fetching) begin
      fetch_addr_hold_q <= mem_fetch_addr;
    end
  end

  wire mem_busy = (mem_state_q != MEM_IDLE);
  wire mem_done = (mem_state_q == MEM_DONE);

  assign fetch_req = mem_fetching || mem_drain_req;
  assign fetch_addr = mem_drain_req ? fetch_addr_hold_q : mem_fetch_addr;
  assign fetch_age = mem_age_q;
  assign seek_code_words = {
    mem_code_buf_q[mem_code_pos_q+3'd2], mem_code_buf_q[mem_code_pos_q+3'd1], mem_code_now
  };
  assign seek_ovl_words = {
    mem_ovl_buf_q[mem_ovl_pos_q+3'd2], mem_ovl_buf_q[mem_ovl_pos_q+3'd1], mem_ovl_now
  };

  assign seek_busy = (seek_state_q != SEEK_IDLE) || mem_busy;
  assign seek_done = (seek_state_q == SEEK_DONE) || mem_done;
  assign seek_g1 = seek_g1_q;
  assign seek_g2 = seek_g2_q;
  assign seek_index = mem_done ? mem_index_q : seek_index_q;
  assign seek_g1_count = seek_g1_count_q;
  assign seek_slot = mem_done ? 1'b0 : seek_slot_q;
  assign seek_gen_period = mem_done ? mem_period_q : seek_period_q;
  assign seek_hist = mem_done ? mem_hist_q : seek_hist_q;
  assign seek_epoch = mem_done ? rem_q : seek_epoch_at_q;
  assign seek_prompt_index = seek_target_q;
  assign seek_prompt_period = seek_prompt_period_q;

  wire unused_seek = ^{
    mem_unused_pair,
    mem_unused_g1,
    mem_unused_g2,
    mem_unused_g1_count,
    mem_unused_slot,
    mem_ovl_last_bit[4:0],
    start_ovl_last[11]
  };

endmodule
