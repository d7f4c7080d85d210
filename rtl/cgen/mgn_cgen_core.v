// Acquisition code generator core. We step two Fibonacci registers, wrap the chip index at the
// code length, seek at one chip index per clock and keep a bookmark of the whole state.
// A memory code (mode 3) keeps three code words and three overlay words in small rings and
// fetches the word two ahead whenever it enters a new one, so a load there is a jump to the
// target and six fetches.

module mgn_cgen_core (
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
    input  wire        cfg_ovl_mem,
    input  wire        load,
    input  wire [19:0] load_chip,
    input  wire [10:0] load_period,
    input  wire        step,
    input  wire        mark,
    input  wire        restore,
    input  wire        halt,
    output wire        ready,
    output wire        seeking,
    output wire        chip,
    output wire        ovl,
    output wire        slot,
    output wire [19:0] index,
    output wire [10:0] period,
    output wire [26:0] g1_state,
    output wire [26:0] g2_state,
    output wire        mem_req,
    output wire [12:0] mem_addr,
    output wire [ 7:0] mem_age,
    input  wire        mem_gnt,
    input  wire        mem_rvalid,
    input  wire [31:0] mem_rdata
);
  `include "mgn_defs.vh"
  `include "mgn_trk_defs.vh"
  `include "mgn_cmem_word.vh"

  localparam integer STAGES = 27;
  localparam integer INDEX_W = 20;
  localparam integer PERIOD_W = MGN_OVL_PERIOD_W;
  localparam integer BOOK_W = 2 * STAGES + 2 * INDEX_W + 1 + PERIOD_W;

  reg [STAGES-1:0] gen_g1_q;
  reg [STAGES-1:0] gen_g2_q;
  reg [INDEX_W-1:0] gen_index_q;
  reg [INDEX_W-1:0] gen_g1_count_q;
  reg gen_slot_q;
  reg [PERIOD_W-1:0] gen_period_q;
  reg [INDEX_W-1:0] gen_target_q;
  reg gen_seeking_q;
  reg gen_ready_q;
  reg [BOOK_W-1:0] gen_book_q;
  wire [STAGES-1:0] gen_g1_next;
  wire [STAGES-1:0] gen_g2_next;
  wire [INDEX_W-1:0] gen_index_next;
  wire [INDEX_W-1:0] gen_g1_count_next;
  wire gen_slot_next;
  wire [PERIOD_W-1:0] gen_period_next;
  wire gen_chip;
  wire gen_ovl;
  wire gen_pair_mode;
  wire gen_wrap;
  wire gen_advance = gen_seeking_q ? (gen_index_q != gen_target_q) : (gen_ready_q && step);
  wire [INDEX_W-1:0] load_target = (load_chip > cfg_code_last) ? {INDEX_W{1'b0}} : load_chip;

  // memory code setup
  wire mem_mode = (cfg_mode == MGN_GEN_MEM);
  wire ovl_memory = mem_mode && cfg_ovl_mem;
  wire ovl_fetch = ovl_memory && cfg_ovl_en;
  wire [11:0] ovl_modulus = ovl_memory ? cfg_g1_reset[11:0] : {7'd0, cfg_ovl_len};
  wire [12:0] mem_base = cfg_g1_taps[12:0];
  wire [12:0] ovl_base = cfg_g2_taps[12:0];
  wire [14:0] code_last_word = cfg_code_last[19:5];
  wire [10:0] ovl_last_bit = cfg_g1_reset[10:0] - 11'd1;
  wire [14:0] ovl_last_word = {9'd0, ovl_last_bit[10:5]};
  wire code_fetches = (code_last_word > 15'd1);
  wire ovl_fetches = (ovl_last_word > 15'd1);

  // rings of three words, each slot empty, waiting, raised or in flight
  reg [31:0] code_word_q[0:2];
  reg [31:0] ovl_word_q[0:2];
  reg [1:0] code_head_q;
  reg [1:0] ovl_head_q;
  reg [2:0] code_due_q;
  reg [2:0] code_flight_q;
  reg [2:0] ovl_wait_q;
  reg [2:0] ovl_due_q;
  reg [2:0] ovl_flight_q;
  reg [2:0] code_fill_q;
  reg [2:0] ovl_fill_q;
  reg [7:0] stamp_q;
  reg [7:0] code_stamp_q[0:2];
  reg [7:0] ovl_stamp_q[0:2];
  wire [31:0] code_word_now = `TRK_PICK3(code_word_q, code_head_q);
  wire [31:0] ovl_word_now = `TRK_PICK3(ovl_word_q, ovl_head_q);
  wire mem_busy = (code_due_q != 3'd0) || (code_flight_q != 3'd0) || (ovl_due_q != 3'd0) ||
      (ovl_flight_q != 3'd0);

  // word numbers ahead of the current code word and overlay word, through the wrap
  wire [14:0] code_word0 = gen_index_q[19:5];
  wire [14:0] code_word1 = mgn_word_after(code_word0, code_last_word);
  wire [14:0] code_word2 = mgn_word_after(code_word1, code_last_word);
  wire [14:0] ovl_word0 = {9'd0, gen_period_q[10:5]};
  wire [14:0] ovl_word1 = mgn_word_after(ovl_word0, ovl_last_word);
  wire [14:0] ovl_word2 = mgn_word_after(ovl_word1, ovl_last_word);

  // ring events
  wire mem_start = !halt && mem_mode && (load || (restore && !gen_seeking_q));
  wire run_step = gen_ready_q && step && !halt && !load;
  wire enter_code = run_step && mem_mode && (gen_index_next[4:0] == 5'd0);
  wire enter_ovl = run_step && ovl_fetch && gen_wrap && (gen_period_next[4:0] == 5'd0);
  wire code_raise = enter_code && code_fetches;
  wire [1:0] code_head_next = (code_head_q == 2'd2) ? 2'd0 : code_head_q + 2'd1;
  wire [1:0] ovl_head_next = (ovl_head_q == 2'd2) ? 2'd0 : ovl_head_q + 2'd1;

  // An overlay read waits until no code read of the generator is raised or in flight, so that
  // the generator never has more than two reads in the arbiter at once.
  wire ovl_release = (ovl_wait_q != 3'd0) && (code_due_q == 3'd0) &&
      (code_flight_q == 3'd0) && !code_raise;

  // next read, the nearest code slot first, then overlay slots
  reg out_valid_q;
  reg out_live_q;
  reg out_ovl_q;
  reg [1:0] out_slot_q;
  reg [12:0] out_addr_q;
  reg [7:0] out_stamp_q;
  reg tag_live_s1;
  reg tag_ovl_s1;
  reg [1:0] tag_slot_s1;
  reg tag_live_s2;
  reg tag_ovl_s2;
  reg [1:0] tag_slot_s2;
  reg pick_valid;
  reg pick_ovl;
  reg [1:0] pick_slot;
  reg [14:0] pick_word;
  integer distance;

  always @(*) begin
    pick_valid = 1'b0;
    pick_ovl   = 1'b0;
    pick_slot  = 2'd0;
    pick_word  = 15'd0;
    for (distance = 2; distance >= 0; distance = distance - 1) begin
      if (ovl_due_q[slot_at(ovl_head_q, distance[1:0])]) begin
        pick_valid = 1'b1;
        pick_ovl   = 1'b1;
        pick_slot  = slot_at(ovl_head_q, distance[1:0]);
        pick_word  = (distance == 0) ? ovl_word0 : ((distance == 1) ? ovl_word1 : ovl_word2);
      end
    end
    for (distance = 2; distance >= 0; distance = distance - 1) begin
      if (code_due_q[slot_at(code_head_q, distance[1:0])]) begin
        pick_valid = 1'b1;
        pick_ovl   = 1'b0;
        pick_slot  = slot_at(code_head_q, distance[1:0]);
        pick_word  = (distance == 0) ? code_word0 : ((distance == 1) ? code_word1 : code_word2);
      end
    end
  end

  function [1:0] slot_at(input [1:0] head, input [1:0] ahead);
    reg [2:0] sum;
    begin
      sum = {1'b0, head} + {1'b0, ahead};
      slot_at = (sum >= 3'd3) ? sum[1:0] - 2'd3 : sum[1:0];
    end
  endfunction

  wire out_free = !out_valid_q || mem_gnt;
  wire [1:0] pick_bit = pick_slot;
  wire [12:0] pick_addr = (pick_ovl ? ovl_base : mem_base) + pick_word[12:0];
  // A load raises its fetches one at a time, each as the previous one is presented.
  wire pick_fill = pick_ovl ? ovl_fill_q[pick_bit] : code_fill_q[pick_bit];
  wire [7:0] pick_stamp = pick_fill ? stamp_q : (pick_ovl ?
  `TRK_PICK3(ovl_stamp_q, pick_slot)
  :
  `TRK_PICK3(code_stamp_q, pick_slot)
  );
  wire take_pick = out_free && pick_valid;
  wire data_live = mem_rvalid && tag_live_s2;
  integer ring_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ring_slot = 0; ring_slot < 3; ring_slot = ring_slot + 1) begin
        code_word_q[ring_slot]  <= 32'd0;
        ovl_word_q[ring_slot]   <= 32'd0;
        code_stamp_q[ring_slot] <= 8'd0;
        ovl_stamp_q[ring_slot]  <= 8'd0;
      end
      code_head_q   <= 2'd0;
      ovl_head_q    <= 2'd0;
      code_due_q    <= 3'd0;
      code_flight_q <= 3'd0;
      ovl_wait_q    <= 3'd0;
      ovl_due_q     <= 3'd0;
      ovl_flight_q  <= 3'd0;
      code_fill_q   <= 3'd0;
      ovl_fill_q    <= 3'd0;
      stamp_q       <= 8'd0;
      out_valid_q   <= 1'b0;
      out_live_q    <= 1'b0;
      out_ovl_q     <= 1'b0;
      out_slot_q    <= 2'd0;
      out_addr_q    <= 13'd0;
      out_stamp_q   <= 8'd0;
      tag_live_s1   <= 1'b0;
      tag_ovl_s1    <= 1'b0;
      tag_slot_s1   <= 2'd0;
      tag_live_s2   <= 1'b0;
      tag_ovl_s2    <= 1'b0;
      tag_slot_s2   <= 2'd0;
    end else begin
      stamp_q <= stamp_q + 8'd1;

      // the presented read stays until its grant, and its data returns two cycles later
      if (take_pick) begin
        out_valid_q <= 1'b1;
        out_live_q  <= 1'b1;
        out_ovl_q   <= pick_ovl;
        out_slot_q  <= pick_slot;
        out_addr_q  <= pick_addr;
        out_stamp_q <= pick_stamp;
      end else if (mem_gnt) begin
        out_valid_q <= 1'b0;
      end
      tag_live_s1 <= mem_gnt && out_live_q;
      tag_ovl_s1  <= out_ovl_q;
      tag_slot_s1 <= out_slot_q;
      tag_live_s2 <= tag_live_s1;
      tag_ovl_s2  <= tag_ovl_s1;
      tag_slot_s2 <= tag_slot_s1;

      if (take_pick) begin
        if (pick_ovl) begin
          ovl_due_q[pick_bit]    <= 1'b0;
          ovl_flight_q[pick_bit] <= 1'b1;
          ovl_fill_q[pick_bit]   <= 1'b0;
        end else begin
          code_due_q[pick_bit]    <= 1'b0;
          code_flight_q[pick_bit] <= 1'b1;
          code_fill_q[pick_bit]   <= 1'b0;
        end
      end

      if (data_live && tag_ovl_s2) begin
        ovl_word_q[tag_slot_s2]   <= mem_rdata;
        ovl_flight_q[tag_slot_s2] <= 1'b0;
      end else if (data_live) begin
        code_word_q[tag_slot_s2]   <= mem_rdata;
        code_flight_q[tag_slot_s2] <= 1'b0;
      end

      // code word entered: fetch the word two ahead, or copy it when the code has two words at most
      if (enter_code) begin
        code_head_q <= code_head_next;
        if (code_fetches) begin
          code_due_q[code_head_q]   <= 1'b1;
          code_stamp_q[code_head_q] <= stamp_q;
        end else begin
          code_word_q[code_head_q] <= `TRK_PICK3(code_word_q, code_head_next);
        end
      end

      if (ovl_release) begin
        ovl_due_q  <= ovl_due_q | ovl_wait_q;
        ovl_wait_q <= 3'd0;
        for (ring_slot = 0; ring_slot < 3; ring_slot = ring_slot + 1) begin
          if (ovl_wait_q[ring_slot]) ovl_stamp_q[ring_slot] <= stamp_q;
        end
      end

      if (enter_ovl) begin
        ovl_head_q <= ovl_head_next;
        if (ovl_fetches) begin
          ovl_wait_q[ovl_head_q] <= 1'b1;
        end else begin
          ovl_word_q[ovl_head_q] <= `TRK_PICK3(ovl_word_q, ovl_head_next);
        end
      end

      // a load or restore refills both rings, and reads still out are dropped on return
      if (halt || mem_start) begin
        code_head_q   <= 2'd0;
        ovl_head_q    <= 2'd0;
        code_due_q    <= mem_start ? 3'b111 : 3'b000;
        ovl_due_q     <= (mem_start && ovl_fetch) ? 3'b111 : 3'b000;
        code_fill_q   <= mem_start ? 3'b111 : 3'b000;
        ovl_fill_q    <= (mem_start && ovl_fetch) ? 3'b111 : 3'b000;
        code_flight_q <= 3'd0;
        ovl_flight_q  <= 3'd0;
        ovl_wait_q    <= 3'd0;
        out_live_q    <= 1'b0;
        tag_live_s1   <= 1'b0;
        tag_live_s2   <= 1'b0;
      end
    end
  end

  assign mem_req  = out_valid_q;
  assign mem_addr = out_addr_q;
  assign mem_age  = stamp_q - out_stamp_q;

  // one chip step; a seek shifts both registers, so it moves a whole chip pair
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
      .cfg_ovl_mem   (ovl_memory),
      .cfg_ovl_len   (ovl_modulus),
      .cfg_overlay   (cfg_overlay),
      .mem_word      (code_word_now),
      .ovl_word      (ovl_word_now),
      .full_step     (gen_seeking_q),
      .state_g1      (gen_g1_q),
      .state_g2      (gen_g2_q),
      .state_index   (gen_index_q),
      .state_g1_count(gen_g1_count_q),
      .state_slot    (gen_slot_q),
      .state_period  (gen_period_q),
      .chip          (gen_chip),
      .ovl           (gen_ovl),
      .pair_mode     (gen_pair_mode),
      .next_g1       (gen_g1_next),
      .next_g2       (gen_g2_next),
      .next_index    (gen_index_next),
      .next_g1_count (gen_g1_count_next),
      .next_slot     (gen_slot_next),
      .next_period   (gen_period_next),
      .wrap          (gen_wrap)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_g1_q       <= {STAGES{1'b0}};
      gen_g2_q       <= {STAGES{1'b0}};
      gen_index_q    <= {INDEX_W{1'b0}};
      gen_g1_count_q <= {INDEX_W{1'b0}};
      gen_slot_q     <= 1'b0;
      gen_period_q   <= {PERIOD_W{1'b0}};
      gen_target_q   <= {INDEX_W{1'b0}};
      gen_seeking_q  <= 1'b0;
      gen_ready_q    <= 1'b0;
    end else if (halt) begin
      gen_seeking_q <= 1'b0;
      gen_ready_q   <= 1'b0;
    end else if (load) begin
      gen_g1_q       <= cfg_g1_init;
      gen_g2_q       <= cfg_g2_init;
      gen_index_q    <= mem_mode ? load_target : {INDEX_W{1'b0}};
      gen_g1_count_q <= {INDEX_W{1'b0}};
      gen_slot_q     <= 1'b0;
      gen_period_q   <= load_period;
      gen_target_q   <= load_target;
      gen_seeking_q  <= 1'b1;
      gen_ready_q    <= 1'b0;
    end else if (restore && !gen_seeking_q) begin
      {gen_g1_q, gen_g2_q, gen_index_q, gen_g1_count_q, gen_slot_q, gen_period_q} <= gen_book_q;
      gen_target_q <= gen_book_q[2*INDEX_W+PERIOD_W:INDEX_W+PERIOD_W+1];
      gen_seeking_q <= 1'b1;
      gen_ready_q <= 1'b0;
    end else begin
      if (gen_seeking_q && !gen_advance && !(mem_mode && mem_busy)) begin
        gen_seeking_q <= 1'b0;
        gen_ready_q   <= 1'b1;
      end

      if (gen_advance) begin
        gen_g1_q       <= gen_g1_next;
        gen_g2_q       <= gen_g2_next;
        gen_index_q    <= gen_index_next;
        gen_g1_count_q <= gen_g1_count_next;
        gen_slot_q     <= gen_slot_next;
        gen_period_q   <= gen_period_next;
      end
    end
  end

  // bookmark
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_book_q <= {BOOK_W{1'b0}};
    end else if (halt) begin
      gen_book_q <= {BOOK_W{1'b0}};
    end else if (mark && !load && !gen_seeking_q) begin
      gen_book_q <= {gen_g1_q, gen_g2_q, gen_index_q, gen_g1_count_q, gen_slot_q, gen_period_q};
    end
  end

  assign ready    = gen_ready_q;
  assign seeking  = gen_seeking_q;
  assign chip     = gen_chip;
  assign ovl      = gen_ovl;
  assign slot     = gen_slot_q;
  assign index    = gen_index_q;
  assign period   = gen_period_q;
  assign g1_state = gen_g1_q;
  assign g2_state = gen_g2_q;

  wire unused_step = ^{gen_pair_mode, ovl_last_bit[4:0], pick_word[14:13]};

endmodule
