// Code generator slice of one tracking lane: generator registers and state
// of three channels, one shared step, and the lane's seek engine. The lane
// steps the channel of its current slot when that channel's prompt moves
// one chip. The slice also keeps each channel's prompt position, the five
// replica values around it and the epoch step count. Memory codes keep three
// code words and three overlay words per channel, and their reads go through
// one queue in arrival order to the lane's code memory port, the seek
// engine's fetches only when no channel read waits.

module mgn_cgen_lane (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cfg_wr_en,
    input  wire [ 1:0] cfg_wr_slot,
    input  wire [ 2:0] cfg_wr_word,
    input  wire [31:0] cfg_wr_data,
    input  wire [ 1:0] cfg_rd_slot,
    input  wire [ 2:0] cfg_rd_word,
    output reg  [31:0] cfg_rd_data,
    input  wire [59:0] cfg_epoch_steps,
    input  wire        seek_req,
    input  wire [ 1:0] seek_req_slot,
    input  wire [19:0] seek_req_chip,
    input  wire [10:0] seek_req_period,
    input  wire        seek_req_pilot,
    input  wire [ 1:0] seek_req_slot_sel,
    input  wire        seek_cancel,
    input  wire [ 1:0] seek_cancel_slot,
    output wire        seek_done,
    output wire [ 1:0] seek_done_slot,
    input  wire [ 1:0] run_slot,
    input  wire        run_take,
    input  wire        run_step,
    output wire [ 9:0] run_hist,
    output wire [19:0] run_index,
    output wire        run_prompt_slot,
    output wire [10:0] run_period,
    output wire        run_epoch_begin,
    output wire [11:0] slot_boc_k,
    output wire [ 2:0] slot_boc_cos,
    output wire [ 2:0] slot_mem_range,
    output wire [ 2:0] slot_mem_ovl,
    output wire        mem_req,
    output wire [12:0] mem_addr,
    output wire        mem_seek,
    output wire [ 7:0] mem_age,
    input  wire        mem_gnt,
    input  wire        mem_rvalid,
    input  wire [31:0] mem_rdata
);

  `include "mgn_defs.vh"
  `include "mgn_trk_defs.vh"
  `include "mgn_cmem_word.vh"

  localparam integer LANE_CH = 3;
  localparam [1:0] SLOT_CM = 2'd1;
  localparam [1:0] SLOT_CL = 2'd2;
  localparam [31:0] GEN_CTRL_MASK = 32'h1F7F_FFF3;
  localparam integer RING = LANE_CH * 3;
  localparam integer QUEUE_W = 26;
  localparam integer CMEM_LAST = MGN_CMEM_WORDS - 1;

  // generator registers
  reg [31:0] cfg_ctrl_q     [0:LANE_CH-1];
  reg [19:0] cfg_len_q      [0:LANE_CH-1];
  reg [26:0] cfg_g1_taps_q  [0:LANE_CH-1];
  reg [26:0] cfg_g1_init_q  [0:LANE_CH-1];
  reg [26:0] cfg_g2_taps_q  [0:LANE_CH-1];
  reg [26:0] cfg_g2_init_q  [0:LANE_CH-1];
  reg [19:0] cfg_g1_reset_q [0:LANE_CH-1];
  reg [19:0] cfg_overlay_q  [0:LANE_CH-1];

  // channel state
  reg [26:0] gen_g1_q       [0:LANE_CH-1];
  reg [26:0] gen_g2_q       [0:LANE_CH-1];
  reg [19:0] gen_index_q    [0:LANE_CH-1];
  reg [19:0] gen_g1_count_q [0:LANE_CH-1];
  reg        gen_slot_q     [0:LANE_CH-1];
  reg [10:0] gen_period_q   [0:LANE_CH-1];
  reg [19:0] prompt_index_q [0:LANE_CH-1];
  reg        prompt_slot_q  [0:LANE_CH-1];
  reg [10:0] prompt_period_q[0:LANE_CH-1];
  reg [ 9:0] hist_q         [0:LANE_CH-1];
  reg [20:0] epoch_q        [0:LANE_CH-1];
  reg        epoch_flag_q   [0:LANE_CH-1];
  reg        pilot_q        [0:LANE_CH-1];
  reg [ 1:0] slot_sel_q     [0:LANE_CH-1];

  // seek requests
  reg [ 2:0] req_pend_q;
  reg [19:0] req_chip_q     [0:LANE_CH-1];
  reg [10:0] req_period_q   [0:LANE_CH-1];
  reg [ 1:0] seek_slot_q;

  // register read
  always @(*) begin
    case (cfg_rd_word)
      3'd0:    cfg_rd_data = `TRK_PICK3(cfg_ctrl_q, cfg_rd_slot);
      3'd1:    cfg_rd_data = {12'd0, `TRK_PICK3(cfg_len_q, cfg_rd_slot)};
      3'd2:    cfg_rd_data = {5'd0, `TRK_PICK3(cfg_g1_taps_q, cfg_rd_slot)};
      3'd3:    cfg_rd_data = {5'd0, `TRK_PICK3(cfg_g1_init_q, cfg_rd_slot)};
      3'd4:    cfg_rd_data = {5'd0, `TRK_PICK3(cfg_g2_taps_q, cfg_rd_slot)};
      3'd5:    cfg_rd_data = {5'd0, `TRK_PICK3(cfg_g2_init_q, cfg_rd_slot)};
      3'd6:    cfg_rd_data = {12'd0, `TRK_PICK3(cfg_g1_reset_q, cfg_rd_slot)};
      default: cfg_rd_data = {12'd0, `TRK_PICK3(cfg_overlay_q, cfg_rd_slot)};
    endcase
  end

  // seek engine and its arbitration
  wire seek_busy;
  // a request cancelled in this cycle is not started
  wire [2:0] seek_cancel_mask = seek_cancel ? (3'b001 << seek_cancel_slot) : 3'b000;
  wire [2:0] seek_ready = req_pend_q & ~seek_cancel_mask;
  wire seek_start = !seek_busy && (seek_ready != 3'd0);
  wire [1:0] seek_pick = seek_ready[0] ? 2'd0 : (seek_ready[1] ? 2'd1 : 2'd2);
  wire [19:0] seek_epoch_steps = (seek_pick == 2'd0) ? cfg_epoch_steps[19:0] :
      ((seek_pick == 2'd1) ? cfg_epoch_steps[39:20] : cfg_epoch_steps[59:40]);
  wire seek_abort = seek_cancel && seek_busy && (seek_cancel_slot == seek_slot_q);

  wire [31:0] seek_ctrl = `TRK_PICK3(cfg_ctrl_q, seek_pick);
  wire [26:0] seek_out_g1;
  wire [26:0] seek_out_g2;
  wire [19:0] seek_out_index;
  wire [19:0] seek_out_g1_count;
  wire seek_out_slot;
  wire [10:0] seek_out_period;
  wire [9:0] seek_out_hist;
  wire [20:0] seek_out_epoch;
  wire [19:0] seek_out_prompt_index;
  wire [10:0] seek_out_prompt_period;
  wire seek_finished;
  wire [95:0] seek_out_code_words;
  wire [95:0] seek_out_ovl_words;
  wire fetch_req;
  wire [12:0] fetch_addr;
  wire [7:0] fetch_age;
  wire fetch_gnt;
  wire fetch_rvalid;
  wire seek_ovl_memory = (seek_ctrl[MGN_GEN_MODE_LSB+:2] == MGN_GEN_MEM) && seek_ctrl[MGN_GEN_OVL_MEM];
  wire [19:0] seek_g1_reset = `TRK_PICK3(cfg_g1_reset_q, seek_pick);
  wire [11:0] seek_ovl_modulus = seek_ovl_memory ? seek_g1_reset[11:0] :
      {7'd0, seek_ctrl[MGN_GEN_OVL_LEN_LSB+:5]};

  mgn_cgen_seek u_seek (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_mode          (seek_ctrl[MGN_GEN_MODE_LSB+:2]),
      .cfg_l2c_sel       (seek_ctrl[TRK_GEN_L2C_LSB+:2]),
      .cfg_g1_len        (seek_ctrl[MGN_GEN_G1_LEN_LSB+:5]),
      .cfg_g2_len        (seek_ctrl[MGN_GEN_G2_LEN_LSB+:5]),
      .cfg_g1_taps       (`TRK_PICK3(cfg_g1_taps_q, seek_pick)),
      .cfg_g1_init       (`TRK_PICK3(cfg_g1_init_q, seek_pick)),
      .cfg_g2_taps       (`TRK_PICK3(cfg_g2_taps_q, seek_pick)),
      .cfg_g2_init       (`TRK_PICK3(cfg_g2_init_q, seek_pick)),
      .cfg_code_last     (`TRK_PICK3(cfg_len_q, seek_pick)),
      .cfg_g1_reset      (`TRK_PICK3(cfg_g1_reset_q, seek_pick)),
      .cfg_ovl_en        (seek_ctrl[MGN_GEN_OVL_EN]),
      .cfg_ovl_mem       (seek_ovl_memory),
      .cfg_ovl_len       (seek_ovl_modulus),
      .cfg_overlay       (`TRK_PICK3(cfg_overlay_q, seek_pick)),
      .cfg_epoch_steps   (seek_epoch_steps),
      .seek_start        (seek_start),
      .seek_chip         (`TRK_PICK3(req_chip_q, seek_pick)),
      .seek_period       (`TRK_PICK3(req_period_q, seek_pick)),
      .seek_pilot        (`TRK_PICK3(pilot_q, seek_pick)),
      .seek_slot_sel     (`TRK_PICK3(slot_sel_q, seek_pick)),
      .seek_cancel       (seek_abort),
      .seek_busy         (seek_busy),
      .seek_done         (seek_finished),
      .seek_g1           (seek_out_g1),
      .seek_g2           (seek_out_g2),
      .seek_index        (seek_out_index),
      .seek_g1_count     (seek_out_g1_count),
      .seek_slot         (seek_out_slot),
      .seek_gen_period   (seek_out_period),
      .seek_hist         (seek_out_hist),
      .seek_epoch        (seek_out_epoch),
      .seek_prompt_index (seek_out_prompt_index),
      .seek_prompt_period(seek_out_prompt_period),
      .seek_code_words   (seek_out_code_words),
      .seek_ovl_words    (seek_out_ovl_words),
      .fetch_req         (fetch_req),
      .fetch_addr        (fetch_addr),
      .fetch_age         (fetch_age),
      .fetch_gnt         (fetch_gnt),
      .fetch_rvalid      (fetch_rvalid),
      .fetch_rdata       (mem_rdata)
  );

  assign seek_done      = seek_finished;
  assign seek_done_slot = seek_slot_q;

  // run step of the current slot
  wire [31:0] run_ctrl = `TRK_PICK3(cfg_ctrl_q, run_slot);
  wire [19:0] run_epoch_steps = (run_slot == 2'd0) ? cfg_epoch_steps[19:0] :
      ((run_slot == 2'd1) ? cfg_epoch_steps[39:20] : cfg_epoch_steps[59:40]);
  wire [19:0] run_code_last = `TRK_PICK3(cfg_len_q, run_slot);
  wire run_memory = (run_ctrl[MGN_GEN_MODE_LSB+:2] == MGN_GEN_MEM);
  wire run_ovl_memory = run_memory && run_ctrl[MGN_GEN_OVL_MEM];
  wire run_ovl_fetch = run_ovl_memory && run_ctrl[MGN_GEN_OVL_EN];
  wire [19:0] run_g1_reset = `TRK_PICK3(cfg_g1_reset_q, run_slot);
  wire [26:0] run_mem_base = `TRK_PICK3(cfg_g1_taps_q, run_slot);
  wire [26:0] run_ovl_base = `TRK_PICK3(cfg_g2_taps_q, run_slot);
  wire [11:0] run_ovl_len = run_ovl_memory ? run_g1_reset[11:0] :
      {7'd0, run_ctrl[MGN_GEN_OVL_LEN_LSB+:5]};

  // memory words of the current slot's channel
  reg [31:0] code_word_q[0:RING-1];
  reg [31:0] ovl_word_q[0:RING-1];
  reg [1:0] code_head_q[0:LANE_CH-1];
  reg [1:0] ovl_head_q[0:LANE_CH-1];
  reg [1:0] code_out_q[0:LANE_CH-1];
  reg [2:0] ovl_wait_q[0:LANE_CH-1];
  wire [1:0] run_code_head = `TRK_PICK3(code_head_q, run_slot);
  wire [1:0] run_ovl_head = `TRK_PICK3(ovl_head_q, run_slot);
  wire [3:0] run_ring = {run_slot, 1'b0} + {2'd0, run_slot};
  wire [31:0] run_code_word = code_word_q[run_ring+{2'd0, run_code_head}];
  wire [31:0] run_ovl_word = ovl_word_q[run_ring+{2'd0, run_ovl_head}];
  wire step_chip;
  wire step_ovl;
  wire step_pair;
  wire [26:0] step_g1;
  wire [26:0] step_g2;
  wire [19:0] step_index;
  wire [19:0] step_g1_count;
  wire step_slot;
  wire [10:0] step_period;
  wire step_wrap;

  mgn_cgen_step u_step (
      .cfg_mode      (run_ctrl[MGN_GEN_MODE_LSB+:2]),
      .cfg_l2c_sel   (run_ctrl[TRK_GEN_L2C_LSB+:2]),
      .cfg_g1_len    (run_ctrl[MGN_GEN_G1_LEN_LSB+:5]),
      .cfg_g2_len    (run_ctrl[MGN_GEN_G2_LEN_LSB+:5]),
      .cfg_g1_taps   (`TRK_PICK3(cfg_g1_taps_q, run_slot)),
      .cfg_g1_init   (`TRK_PICK3(cfg_g1_init_q, run_slot)),
      .cfg_g2_taps   (`TRK_PICK3(cfg_g2_taps_q, run_slot)),
      .cfg_g2_init   (`TRK_PICK3(cfg_g2_init_q, run_slot)),
      .cfg_code_last (run_code_last),
      .cfg_g1_reset  (`TRK_PICK3(cfg_g1_reset_q, run_slot)),
      .cfg_ovl_en    (run_ctrl[MGN_GEN_OVL_EN]),
      .cfg_ovl_mem   (run_ovl_memory),
      .cfg_ovl_len   (run_ovl_len),
      .cfg_overlay   (`TRK_PICK3(cfg_overlay_q, run_slot)),
      .mem_word      (run_code_word),
      .ovl_word      (run_ovl_word),
      .full_step     (1'b0),
      .state_g1      (`TRK_PICK3(gen_g1_q, run_slot)),
      .state_g2      (`TRK_PICK3(gen_g2_q, run_slot)),
      .state_index   (`TRK_PICK3(gen_index_q, run_slot)),
      .state_g1_count(`TRK_PICK3(gen_g1_count_q, run_slot)),
      .state_slot    (`TRK_PICK3(gen_slot_q, run_slot)),
      .state_period  (`TRK_PICK3(gen_period_q, run_slot)),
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

  wire run_zero = step_pair && ((
  `TRK_PICK3(slot_sel_q, run_slot)
  == SLOT_CM &&
  `TRK_PICK3(gen_slot_q, run_slot)
  ) || (
  `TRK_PICK3(slot_sel_q, run_slot)
  == SLOT_CL && !
  `TRK_PICK3(gen_slot_q, run_slot)
  ));
  wire [1:0] run_replica = {run_zero, step_chip ^ (`TRK_PICK3(pilot_q, run_slot) && step_ovl)};

  wire [9:0] run_hist_now = `TRK_PICK3(hist_q, run_slot);

  // prompt position step
  wire [19:0] prompt_index = `TRK_PICK3(prompt_index_q, run_slot);
  wire prompt_slot = `TRK_PICK3(prompt_slot_q, run_slot);
  wire [10:0] prompt_period = `TRK_PICK3(prompt_period_q, run_slot);
  wire prompt_next_index = !step_pair || prompt_slot;
  wire prompt_wrap = prompt_next_index && (prompt_index == run_code_last);
  wire [11:0] prompt_period_inc = {1'b0, prompt_period} + 12'd1;
  wire [10:0] prompt_period_next = prompt_wrap ?
      ((prompt_period_inc >= run_ovl_len) ? 11'd0 : prompt_period_inc[10:0]) : prompt_period;
  wire [19:0] prompt_index_next = prompt_wrap ? 20'd0 :
      (prompt_next_index ? prompt_index + 20'd1 : prompt_index);
  wire prompt_slot_next = step_pair && !prompt_slot && !prompt_wrap;

  // epoch count
  wire [20:0] epoch_inc = `TRK_PICK3(epoch_q, run_slot) + 21'd1;
  wire epoch_zero = prompt_wrap || (epoch_inc == {1'b0, run_epoch_steps});

  // next slot of a three-word ring
  function [1:0] ring_after(input [1:0] head);
    begin
      ring_after = (head == 2'd2) ? 2'd0 : head + 2'd1;
    end
  endfunction

  // memory words ahead of the channel's generator, through the wrap
  wire [14:0] run_code_last_word = run_code_last[19:5];
  wire [10:0] run_ovl_last_bit = run_g1_reset[10:0] - 11'd1;
  wire [14:0] run_ovl_last_word = {9'd0, run_ovl_last_bit[10:5]};
  wire [14:0] enter_word0 = step_index[19:5];
  wire [14:0] enter_word1 = mgn_word_after(enter_word0, run_code_last_word);
  wire [14:0] enter_word2 = mgn_word_after(enter_word1, run_code_last_word);
  wire enter_code = run_step && run_memory && (step_index[4:0] == 5'd0);
  wire enter_ovl = run_step && run_ovl_fetch && step_wrap && (step_period[4:0] == 5'd0);
  wire code_push = enter_code && (run_code_last_word > 15'd1);

  // A waiting overlay read enters the queue in its channel's turn once none of the channel's
  // code reads is out, so a channel never has more than two reads in the queue.
  wire [2:0] run_ovl_wait = `TRK_PICK3(ovl_wait_q, run_slot);
  wire ovl_push = run_take && !code_push && (run_ovl_wait != 3'd0) && (
  `TRK_PICK3(code_out_q, run_slot)
  == 2'd0);
  wire [10:0] run_gen_period = `TRK_PICK3(gen_period_q, run_slot);
  wire [14:0] ovl_word0 = {9'd0, run_gen_period[10:5]};
  wire [14:0] ovl_word1 = mgn_word_after(ovl_word0, run_ovl_last_word);
  wire [14:0] ovl_word2 = mgn_word_after(ovl_word1, run_ovl_last_word);
  wire [1:0] ovl_ahead1 = ring_after(run_ovl_head);
  wire [1:0] ovl_ahead2 = ring_after(ovl_ahead1);
  wire ovl_pick_near = run_ovl_wait[ovl_ahead1];
  wire [1:0] ovl_pick_slot = ovl_pick_near ? ovl_ahead1 : ovl_ahead2;
  wire [14:0] ovl_pick_word = ovl_pick_near ? ovl_word1 : ovl_word2;

  // lane queue: {stamp, overlay, channel, ring slot, address}
  reg [7:0] stamp_q;
  wire [QUEUE_W-1:0] queue_in = code_push ?
      {stamp_q, 1'b0, run_slot, run_code_head, run_mem_base[12:0] + enter_word2[12:0]} :
      {stamp_q, 1'b1, run_slot, ovl_pick_slot, run_ovl_base[12:0] + ovl_pick_word[12:0]};
  wire queue_push = code_push || ovl_push;
  wire queue_valid;
  wire [QUEUE_W-1:0] queue_out;
  wire queue_pop;
  wire queue_in_ready;
  wire [3:0] queue_count;

  mgn_fifo_sync #(
      .WIDTH (QUEUE_W),
      .ADDR_W(3)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (queue_in_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_out),
      .count    (queue_count)
  );

  // one request at a time to the arbiter; a seek fetch once presented stays until its grant
  reg  seek_hold_q;
  wire present_seek = seek_hold_q || (!queue_valid && fetch_req);
  assign mem_req   = queue_valid || fetch_req;
  assign mem_addr  = present_seek ? fetch_addr : queue_out[12:0];
  assign mem_seek  = present_seek;
  assign mem_age   = present_seek ? fetch_age : stamp_q - queue_out[25:18];
  assign queue_pop = mem_gnt && !present_seek;
  assign fetch_gnt = mem_gnt && present_seek;

  // returning data
  reg        tag_seek_s1;
  reg        tag_ovl_s1;
  reg  [1:0] tag_ch_s1;
  reg  [1:0] tag_slot_s1;
  reg        tag_seek_s2;
  reg        tag_ovl_s2;
  reg  [1:0] tag_ch_s2;
  reg  [1:0] tag_slot_s2;
  wire       data_channel = mem_rvalid && !tag_seek_s2;
  wire [3:0] data_ring = {tag_ch_s2, 1'b0} + {2'd0, tag_ch_s2} + {2'd0, tag_slot_s2};
  assign fetch_rvalid = mem_rvalid && tag_seek_s2;

  wire [3:0] seek_ring = {seek_slot_q, 1'b0} + {2'd0, seek_slot_q};
  integer ring_word;
  integer ring_ch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ring_word = 0; ring_word < RING; ring_word = ring_word + 1) begin
        code_word_q[ring_word] <= 32'd0;
        ovl_word_q[ring_word]  <= 32'd0;
      end
      for (ring_ch = 0; ring_ch < LANE_CH; ring_ch = ring_ch + 1) begin
        code_head_q[ring_ch] <= 2'd0;
        ovl_head_q[ring_ch]  <= 2'd0;
        code_out_q[ring_ch]  <= 2'd0;
        ovl_wait_q[ring_ch]  <= 3'd0;
      end
      stamp_q     <= 8'd0;
      seek_hold_q <= 1'b0;
      tag_seek_s1 <= 1'b0;
      tag_ovl_s1  <= 1'b0;
      tag_ch_s1   <= 2'd0;
      tag_slot_s1 <= 2'd0;
      tag_seek_s2 <= 1'b0;
      tag_ovl_s2  <= 1'b0;
      tag_ch_s2   <= 2'd0;
      tag_slot_s2 <= 2'd0;
    end else begin
      stamp_q     <= stamp_q + 8'd1;
      seek_hold_q <= present_seek && mem_req && !mem_gnt;
      tag_seek_s1 <= present_seek;
      tag_ovl_s1  <= queue_out[17];
      tag_ch_s1   <= queue_out[16:15];
      tag_slot_s1 <= queue_out[14:13];
      tag_seek_s2 <= tag_seek_s1;
      tag_ovl_s2  <= tag_ovl_s1;
      tag_ch_s2   <= tag_ch_s1;
      tag_slot_s2 <= tag_slot_s1;

      // channel read data, and the count of each channel's code reads out
      if (data_channel && tag_ovl_s2) begin
        ovl_word_q[data_ring] <= mem_rdata;
      end else if (data_channel) begin
        code_word_q[data_ring] <= mem_rdata;
      end
      for (ring_ch = 0; ring_ch < LANE_CH; ring_ch = ring_ch + 1) begin
        if (code_push && run_slot == ring_ch[1:0] && !(data_channel && !tag_ovl_s2 &&
                                                        tag_ch_s2 == ring_ch[1:0])) begin
          code_out_q[ring_ch] <= code_out_q[ring_ch] + 2'd1;
        end else if (!(code_push && run_slot == ring_ch[1:0]) && data_channel && !tag_ovl_s2 &&
                     tag_ch_s2 == ring_ch[1:0] && code_out_q[ring_ch] != 2'd0) begin
          code_out_q[ring_ch] <= code_out_q[ring_ch] - 2'd1;
        end
      end

      // a step into a new word fetches the word two ahead, or copies it for codes of two words
      if (enter_code) begin
        code_head_q[run_slot] <= ring_after(run_code_head);
        if (!code_push) begin
          code_word_q[run_ring+{2'd0, run_code_head}] <=
              code_word_q[run_ring+{2'd0, ring_after(run_code_head)}];
        end
      end
      if (ovl_push) begin
        ovl_wait_q[run_slot][ovl_pick_slot] <= 1'b0;
      end
      if (enter_ovl) begin
        ovl_head_q[run_slot] <= ring_after(run_ovl_head);
        if (run_ovl_last_word > 15'd1) begin
          ovl_wait_q[run_slot][run_ovl_head] <= 1'b1;
        end else begin
          ovl_word_q[run_ring+{2'd0, run_ovl_head}] <=
              ovl_word_q[run_ring+{2'd0, ring_after(run_ovl_head)}];
        end
      end

      // a finished seek loads the channel's words
      if (seek_finished) begin
        code_word_q[seek_ring]      <= seek_out_code_words[31:0];
        code_word_q[seek_ring+4'd1] <= seek_out_code_words[63:32];
        code_word_q[seek_ring+4'd2] <= seek_out_code_words[95:64];
        ovl_word_q[seek_ring]       <= seek_out_ovl_words[31:0];
        ovl_word_q[seek_ring+4'd1]  <= seek_out_ovl_words[63:32];
        ovl_word_q[seek_ring+4'd2]  <= seek_out_ovl_words[95:64];
        code_head_q[seek_slot_q]    <= 2'd0;
        ovl_head_q[seek_slot_q]     <= 2'd0;
        ovl_wait_q[seek_slot_q]     <= 3'd0;
      end
    end
  end

  // channel fields for the start checks and the subcarrier
  genvar field_ch;
  generate
    for (field_ch = 0; field_ch < LANE_CH; field_ch = field_ch + 1) begin : g_fields
      wire [31:0] ctrl = cfg_ctrl_q[field_ch];
      wire memory = (ctrl[MGN_GEN_MODE_LSB+:2] == MGN_GEN_MEM);
      wire [11:0] ovl_length = cfg_g1_reset_q[field_ch][11:0];
      wire [11:0] ovl_last_bit = ovl_length - 12'd1;
      wire [14:0] code_end = {2'd0, cfg_g1_taps_q[field_ch][12:0]} + cfg_len_q[field_ch][19:5];
      wire [14:0] ovl_end = {2'd0, cfg_g2_taps_q[field_ch][12:0]} + {8'd0, ovl_last_bit[11:5]};

      assign slot_boc_k[field_ch*4+:4] = ctrl[MGN_GEN_BOC_K_LSB+:MGN_GEN_BOC_K_W];
      assign slot_boc_cos[field_ch] = ctrl[MGN_GEN_BOC_COS];
      assign slot_mem_range[field_ch] = memory && (code_end > CMEM_LAST[14:0]);
      assign slot_mem_ovl[field_ch] = ctrl[MGN_GEN_OVL_MEM] && (!memory || ovl_length == 12'd0 ||
          ovl_length > MGN_CMEM_OVL_MAX[11:0] || ovl_end > CMEM_LAST[14:0]);

      wire unused_field = ^{ovl_last_bit[4:0]};
    end
  endgenerate

  integer ch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ch = 0; ch < LANE_CH; ch = ch + 1) begin
        cfg_ctrl_q[ch]      <= 32'd0;
        cfg_len_q[ch]       <= 20'd0;
        cfg_g1_taps_q[ch]   <= 27'd0;
        cfg_g1_init_q[ch]   <= 27'd0;
        cfg_g2_taps_q[ch]   <= 27'd0;
        cfg_g2_init_q[ch]   <= 27'd0;
        cfg_g1_reset_q[ch]  <= 20'd0;
        cfg_overlay_q[ch]   <= 20'd0;
        gen_g1_q[ch]        <= 27'd0;
        gen_g2_q[ch]        <= 27'd0;
        gen_index_q[ch]     <= 20'd0;
        gen_g1_count_q[ch]  <= 20'd0;
        gen_slot_q[ch]      <= 1'b0;
        gen_period_q[ch]    <= 11'd0;
        prompt_index_q[ch]  <= 20'd0;
        prompt_slot_q[ch]   <= 1'b0;
        prompt_period_q[ch] <= 11'd0;
        hist_q[ch]          <= 10'd0;
        epoch_q[ch]         <= 21'd0;
        epoch_flag_q[ch]    <= 1'b0;
        pilot_q[ch]         <= 1'b0;
        slot_sel_q[ch]      <= 2'd0;
        req_chip_q[ch]      <= 20'd0;
        req_period_q[ch]    <= 11'd0;
      end
      req_pend_q  <= 3'd0;
      seek_slot_q <= 2'd0;
    end else begin
      // register writes
      if (cfg_wr_en) begin
        case (cfg_wr_word)
          3'd0:    cfg_ctrl_q[cfg_wr_slot] <= cfg_wr_data & GEN_CTRL_MASK;
          3'd1:    cfg_len_q[cfg_wr_slot] <= cfg_wr_data[19:0];
          3'd2:    cfg_g1_taps_q[cfg_wr_slot] <= cfg_wr_data[26:0];
          3'd3:    cfg_g1_init_q[cfg_wr_slot] <= cfg_wr_data[26:0];
          3'd4:    cfg_g2_taps_q[cfg_wr_slot] <= cfg_wr_data[26:0];
          3'd5:    cfg_g2_init_q[cfg_wr_slot] <= cfg_wr_data[26:0];
          3'd6:    cfg_g1_reset_q[cfg_wr_slot] <= cfg_wr_data[19:0];
          default: cfg_overlay_q[cfg_wr_slot] <= cfg_wr_data[19:0];
        endcase
      end

      // seek requests, start and cancel
      if (seek_start) begin
        req_pend_q[seek_pick] <= 1'b0;
        seek_slot_q           <= seek_pick;
      end
      if (seek_req) begin
        req_pend_q[seek_req_slot]   <= 1'b1;
        req_chip_q[seek_req_slot]   <= seek_req_chip;
        req_period_q[seek_req_slot] <= seek_req_period;
        pilot_q[seek_req_slot]      <= seek_req_pilot;
        slot_sel_q[seek_req_slot]   <= seek_req_slot_sel;
      end
      if (seek_cancel) begin
        req_pend_q[seek_cancel_slot] <= 1'b0;
      end

      // run step
      if (run_take) begin
        epoch_flag_q[run_slot] <= run_step && epoch_zero;
      end
      if (run_step) begin
        gen_g1_q[run_slot]        <= step_g1;
        gen_g2_q[run_slot]        <= step_g2;
        gen_index_q[run_slot]     <= step_index;
        gen_g1_count_q[run_slot]  <= step_g1_count;
        gen_slot_q[run_slot]      <= step_slot;
        gen_period_q[run_slot]    <= step_period;
        hist_q[run_slot]          <= {run_hist_now[7:0], run_replica};
        prompt_index_q[run_slot]  <= prompt_index_next;
        prompt_slot_q[run_slot]   <= prompt_slot_next;
        prompt_period_q[run_slot] <= prompt_period_next;
        epoch_q[run_slot]         <= epoch_zero ? 21'd0 : epoch_inc;
      end

      // a finished seek loads the channel
      if (seek_finished) begin
        gen_g1_q[seek_slot_q]        <= seek_out_g1;
        gen_g2_q[seek_slot_q]        <= seek_out_g2;
        gen_index_q[seek_slot_q]     <= seek_out_index;
        gen_g1_count_q[seek_slot_q]  <= seek_out_g1_count;
        gen_slot_q[seek_slot_q]      <= seek_out_slot;
        gen_period_q[seek_slot_q]    <= seek_out_period;
        hist_q[seek_slot_q]          <= seek_out_hist;
        prompt_index_q[seek_slot_q]  <= seek_out_prompt_index;
        prompt_slot_q[seek_slot_q]   <= 1'b0;
        prompt_period_q[seek_slot_q] <= seek_out_prompt_period;
        epoch_q[seek_slot_q]         <= seek_out_epoch;
        epoch_flag_q[seek_slot_q]    <= 1'b0;
      end
    end
  end

  assign run_hist        = run_hist_now;
  assign run_index       = `TRK_PICK3(prompt_index_q, run_slot);
  assign run_prompt_slot = `TRK_PICK3(prompt_slot_q, run_slot);
  assign run_period      = `TRK_PICK3(prompt_period_q, run_slot);
  assign run_epoch_begin = `TRK_PICK3(epoch_flag_q, run_slot);

  wire unused_lane = ^{
    seek_g1_reset[19:12],
    run_g1_reset[19:12],
    run_mem_base[26:13],
    run_ovl_base[26:13],
    run_ovl_last_bit[4:0],
    enter_word2[14:13],
    run_gen_period[4:0],
    ovl_pick_word[14:13],
    queue_in_ready,
    queue_count
  };

endmodule
