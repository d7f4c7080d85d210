// Loop-assist dump queue against a free tracking unit and engine
module mgn_lpa_queue_formal (
    input wire         clk_core,
    input wire         core_rst_n,
    input wire         in_valid,
    input wire [409:0] in_data,
    input wire         head_pop
);

  `include "mgn_defs.vh"
  `include "mgn_lpa_defs.vh"

  localparam integer STAMP_W = 6;
  localparam integer STAMP_LSB = LPA_DUMP_EI_LSB;
  localparam integer MARK_BIT = LPA_DUMP_EI_LSB + STAMP_W;
  localparam integer JUMP_MARK_BIT = MARK_BIT + 1;
  localparam integer JUMP_BIT = LPA_DUMP_FLAGS_LSB + LPA_FLAG_JUMP;
  localparam integer COUNT_W = LPA_QUEUE_AW + 1;

  wire                  head_valid;
  wire [LPA_DUMP_W-1:0] head_data;
  wire                  drop;
  wire [           5:0] level;

  mgn_lpa_queue u_queue (
      .clk       (clk_core),
      .rst_n     (core_rst_n),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .head_valid(head_valid),
      .head_data (head_data),
      .head_pop  (head_pop),
      .drop      (drop),
      .level     (level),
      .high_water()
  );

  // reset in the first cycle only
  reg formal_init_q = 1'b1;

  always @(posedge clk_core) formal_init_q <= 1'b0;

  always @(*) begin
    assume (core_rst_n == !formal_init_q);
  end

  // The harness numbers the dumps the queue accepts and marks, in data
  // bits of their own, which ones must come out with the lost mark and
  // which with the JUMP flag. The lost mark goes on those marked by the
  // tracking unit and on the first accepted dump of a channel after a drop
  // of that channel. The JUMP flag goes on those flagged by the tracking
  // unit and on the first accepted dump of a channel after a drop of a
  // flagged dump of that channel.
  wire push = in_valid && !drop;
  wire pop = head_valid && head_pop;
  wire [MGN_CH_W-1:0] in_ch = in_data[LPA_DUMP_CH_LSB+:MGN_CH_W];
  reg [STAMP_W-1:0] pushed_q;
  reg [STAMP_W-1:0] popped_q;
  reg [MGN_CHANNELS-1:0] dropped_q;
  reg [MGN_CHANNELS-1:0] jump_dropped_q;
  wire in_jump = in_data[JUMP_BIT];

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pushed_q <= {STAMP_W{1'b0}};
      popped_q <= {STAMP_W{1'b0}};
      dropped_q <= {MGN_CHANNELS{1'b0}};
      jump_dropped_q <= {MGN_CHANNELS{1'b0}};
    end else begin
      if (push) pushed_q <= pushed_q + 1'b1;
      if (pop) popped_q <= popped_q + 1'b1;
      if (drop) dropped_q[in_ch] <= 1'b1;
      else if (push) dropped_q[in_ch] <= 1'b0;
      if (drop && in_jump) jump_dropped_q[in_ch] <= 1'b1;
      else if (push) jump_dropped_q[in_ch] <= 1'b0;
    end
  end

  always @(*) begin
    assume (in_ch < MGN_CHANNELS);
    assume (in_data[STAMP_LSB+:STAMP_W] == pushed_q);
    assume (in_data[MARK_BIT] == (in_data[LPA_DUMP_LOST] || dropped_q[in_ch]));
    assume (in_data[JUMP_MARK_BIT] == (in_jump || jump_dropped_q[in_ch]));
  end

  function automatic word_ok(input [LPA_DUMP_W-1:0] word, input [STAMP_W-1:0] stamp);
    begin
      word_ok = word[STAMP_LSB+:STAMP_W] == stamp && word[LPA_DUMP_LOST] == word[MARK_BIT] &&
          word[JUMP_BIT] == word[JUMP_MARK_BIT] && word[LPA_DUMP_CH_LSB+:MGN_CH_W] < MGN_CHANNELS;
    end
  endfunction

  // The entry written is the offered dump with at most the lost mark and the
  // JUMP flag added, and the two per-channel flags follow the drops.
  reg [LPA_DUMP_W-1:0] entry_want;

  always @(*) begin
    entry_want = in_data;
    entry_want[LPA_DUMP_LOST] = in_data[LPA_DUMP_LOST] || dropped_q[in_ch];
    entry_want[JUMP_BIT] = in_jump || jump_dropped_q[in_ch];
  end

  // each accepted dump leaves once, in order, with the right lost mark and JUMP flag
  always @(posedge clk_core) begin
    if (core_rst_n) begin
      offer_taken_or_dropped : assert (!in_valid || (push != drop));
      pop_in_order : assert (!pop || head_data[STAMP_LSB+:STAMP_W] == popped_q);
      lost_mark_right : assert (!pop || head_data[LPA_DUMP_LOST] == head_data[MARK_BIT]);
      jump_flag_right : assert (!pop || head_data[JUMP_BIT] == head_data[JUMP_MARK_BIT]);
      entry_as_offered : assert (!push || u_queue.queue_wr_data == entry_want);
      jump_mark_by_drop : assert (u_queue.queue_lost_jump_q == jump_dropped_q);
      queue_holds_accepted :
      assert ({1'b0, level} == {1'b0, pushed_q - popped_q} && level <= 6'd32);
    end
  end

  // Induction helpers: pointers, the read in flight, the head register and
  // every unread RAM word against the numbering above.
  wire [1:0] pipe = u_queue.queue_read_pipe_q;
  wire [STAMP_W-1:0] next_read = popped_q + {5'd0, head_valid} + {5'd0, pipe[0]} + {5'd0, pipe[1]};
  wire [COUNT_W-1:0] unread = u_queue.queue_unread_q;
  reg ram_ok;
  reg [LPA_QUEUE_AW-1:0] slot;
  integer index;

  always @(*) begin
    ram_ok = 1'b1;
    for (index = 0; index < LPA_QUEUE_DEPTH; index = index + 1) begin
      slot = u_queue.queue_rd_ptr_q + index[LPA_QUEUE_AW-1:0];
      if (index < unread) begin
        ram_ok = ram_ok &&
            word_ok(u_queue.u_ram.g_flop.ram_mem[slot], next_read + index[STAMP_W-1:0]);
      end
    end
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      inv_one_in_flight : assert ({1'b0, head_valid} + {1'b0, pipe[0]} + {1'b0, pipe[1]} <= 2'd1);
      inv_unread :
      assert (unread == level - {5'd0, head_valid} - {5'd0, pipe[0]} - {5'd0, pipe[1]});
      inv_unread_range : assert (unread <= level);
      inv_write_ptr : assert (u_queue.queue_wr_ptr_q == pushed_q[LPA_QUEUE_AW-1:0]);
      inv_read_ptr : assert (u_queue.queue_rd_ptr_q == next_read[LPA_QUEUE_AW-1:0]);
      inv_ram_stage : assert (u_queue.u_ram.ram_read_s1 == pipe[0]);
      inv_read_word : assert (!pipe[0] || word_ok(u_queue.u_ram.g_flop.ram_word_q, popped_q));
      inv_read_data : assert (!pipe[1] || word_ok(u_queue.u_ram.ram_rdata_s2, popped_q));
      inv_head : assert (!head_valid || word_ok(head_data, popped_q));
      inv_ram : assert (ram_ok);
      inv_lost_flags : assert (u_queue.queue_lost_q == dropped_q);
    end
  end

  // reachability, left to this job when the harness sits inside another
`ifndef QUEUE_COVERS_OFF
  always @(posedge clk_core) begin
    if (core_rst_n) begin
      cover_lost_mark_out : cover (pop && head_data[LPA_DUMP_LOST]);
      cover_full_drop : cover (drop);
      cover_jump_carried_in : cover (push && jump_dropped_q[in_ch] && !in_jump);
    end
  end
`endif

endmodule
