// Dump queue and side-peak monitor together: the end of a monitor's wait
module mgn_lpa_wait_formal (
    input wire         clk_core,
    input wire         core_rst_n,
    input wire         in_valid,
    input wire [409:0] in_data,
    input wire         head_pop,
    input wire [ 95:0] trk_gen,
    input wire [767:0] cfg_spm,
    input wire [ 23:0] cfg_override
);

  `include "mgn_defs.vh"
  `include "mgn_lpa_defs.vh"

  localparam integer STAMP_W = 6;
  localparam integer STAMP_LSB = LPA_DUMP_EI_LSB;
  localparam integer TARGET_BIT = LPA_DUMP_EI_LSB + STAMP_W + 2;
  localparam integer JUMP_BIT = LPA_DUMP_FLAGS_LSB + LPA_FLAG_JUMP;
  localparam [2:0] SPM_IDLE = 3'd0;
  localparam [2:0] SPM_WRITE = 3'd6;
  localparam [1:0] TRK_IDLE = 2'd0;
  localparam [1:0] TRK_ARMED = 2'd1;
  localparam [1:0] TRK_JUMPING = 2'd2;
  localparam [STAMP_W-1:0] SINCE_MAX = {STAMP_W{1'b1}};

  // The queue proof's harness comes whole, with its numbering, its
  // assumptions and its assertions, which serve as helpers here.
  mgn_lpa_queue_formal u_queue_proof (
      .clk_core  (clk_core),
      .core_rst_n(core_rst_n),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .head_pop  (head_pop)
  );

  wire                  head_valid = u_queue_proof.head_valid;
  wire [LPA_DUMP_W-1:0] head_data = u_queue_proof.head_data;
  wire                  pop = u_queue_proof.pop;
  wire                  push = u_queue_proof.push;
  wire                  drop = u_queue_proof.drop;
  wire [   STAMP_W-1:0] pushed = u_queue_proof.pushed_q;
  wire [   STAMP_W-1:0] popped = u_queue_proof.popped_q;

  wire                  lpa_jump_valid;
  wire [  MGN_CH_W-1:0] lpa_jump_ch;
  wire [ MGN_GEN_W-1:0] lpa_jump_gen;
  wire                  lpa_jump_dir;
  wire                  event_side_peak;
  wire [         239:0] status_spm;
  wire                  spm_ready;

  mgn_lpa_spm u_spm (
      .clk            (clk_core),
      .rst_n          (core_rst_n),
      .head_pop       (pop),
      .head_data      (head_data),
      .trk_gen        (trk_gen),
      .cfg_spm        (cfg_spm),
      .cfg_override   (cfg_override),
      .lpa_jump_valid (lpa_jump_valid),
      .lpa_jump_ch    (lpa_jump_ch),
      .lpa_jump_gen   (lpa_jump_gen),
      .lpa_jump_dir   (lpa_jump_dir),
      .event_side_peak(event_side_peak),
      .status_spm     (status_spm),
      .spm_ready      (spm_ready)
  );

  // watched channel and its generation, any values but fixed for the trace
  reg [ MGN_CH_W-1:0] watch_ch;
  reg [MGN_GEN_W-1:0] watch_gen;

  always @(posedge clk_core) begin
    watch_ch  <= watch_ch;
    watch_gen <= watch_gen;
  end

  wire [MGN_CH_W-1:0] in_ch = in_data[LPA_DUMP_CH_LSB+:MGN_CH_W];
  wire in_jump = in_data[JUMP_BIT];
  wire in_watched = in_valid && in_ch == watch_ch;
  wire request = lpa_jump_valid && lpa_jump_ch == watch_ch;
  wire carry_mark = u_queue_proof.jump_dropped_q[watch_ch];

  // The tracking unit flags a dump of the watched channel only between a
  // request and the first dump without the flag after the jump began, so
  // every flagged dump is made after its request.
  reg [1:0] trk_state_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      trk_state_q <= TRK_IDLE;
    end else if (request) begin
      trk_state_q <= TRK_ARMED;
    end else if (in_watched) begin
      if (trk_state_q == TRK_ARMED && in_jump) trk_state_q <= TRK_JUMPING;
      else if (trk_state_q == TRK_JUMPING && !in_jump) trk_state_q <= TRK_IDLE;
    end
  end

  // The target of a dropped JUMP dump is the next dump of the watched
  // channel to enter the queue, once a request was sent.
  reg requested_q;
  reg target_pending_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      requested_q      <= 1'b0;
      target_pending_q <= 1'b0;
    end else begin
      if (request) requested_q <= 1'b1;
      if (drop && in_watched && in_jump && requested_q) target_pending_q <= 1'b1;
      else if (push && in_watched) target_pending_q <= 1'b0;
    end
  end

  always @(*) begin
    assume (watch_ch < MGN_CHANNELS);
    assume (!pop || spm_ready);
    assume (!in_watched || in_data[LPA_DUMP_GEN_LSB+:MGN_GEN_W] == watch_gen);
    assume (!in_watched || !in_jump || trk_state_q != TRK_IDLE);
    assume (in_data[TARGET_BIT] == (in_watched && target_pending_q));
  end

  // Pushes counted since the request, since the first flagged dump after it
  // entered, and since the first unflagged dump after that entered. A dump
  // of the queue is as old as the pushes after it plus one, so these counts
  // sort the channel's queued dumps into those made before the request,
  // those ahead of the jump, the flagged ones and the ones after the jump.
  reg [STAMP_W-1:0] since_request_q;
  reg [STAMP_W-1:0] since_jump_q;
  reg [STAMP_W-1:0] since_after_q;
  wire push_watched = push && in_watched;
  wire push_flagged = push_watched && (in_jump || carry_mark);

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      since_request_q <= SINCE_MAX;
      since_jump_q    <= {STAMP_W{1'b0}};
      since_after_q   <= {STAMP_W{1'b0}};
    end else if (request) begin
      since_request_q <= {STAMP_W{1'b0}};
      since_jump_q    <= {STAMP_W{1'b0}};
      since_after_q   <= {STAMP_W{1'b0}};
    end else if (push) begin
      if (since_request_q != SINCE_MAX) since_request_q <= since_request_q + 1'b1;
      if (since_jump_q != {STAMP_W{1'b0}}) begin
        if (since_jump_q != SINCE_MAX) since_jump_q <= since_jump_q + 1'b1;
      end else if (push_flagged) begin
        since_jump_q <= {{(STAMP_W - 1) {1'b0}}, 1'b1};
      end
      if (since_after_q != {STAMP_W{1'b0}}) begin
        if (since_after_q != SINCE_MAX) since_after_q <= since_after_q + 1'b1;
      end else if (since_jump_q != {STAMP_W{1'b0}} && push_watched && !push_flagged) begin
        since_after_q <= {{(STAMP_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // properties
  wire [MGN_CH_W-1:0] head_ch = head_data[LPA_DUMP_CH_LSB+:MGN_CH_W];
  wire head_watched = head_ch == watch_ch;
  wire [STAMP_W-1:0] head_age = pushed - popped;
  wire waiting = u_spm.spm_await_q[watch_ch];
  wire ignored = u_spm.head_awaits;
  reg target_left_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) target_left_q <= 1'b0;
    else target_left_q <= pop && head_data[TARGET_BIT];
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      jump_drop_ends_wait : assert (!target_left_q || !waiting);
      target_not_ignored : assert (!(pop && head_data[TARGET_BIT]) || !ignored);
      early_dump_ignored :
      assert (!(pop && head_watched && waiting && head_age > since_request_q) || ignored);
    end
  end

  // Induction helpers. A queued dump of the watched channel carries the
  // JUMP flag exactly when it entered between the first flagged dump after
  // the last request and the first unflagged one after that, the target
  // carries it, and while the monitor has not waited since the jump began
  // no dump ahead of the jump is queued.
  wire busy_watched = u_spm.spm_state_q != SPM_IDLE && u_spm.spm_ch_q == watch_ch;
  wire fresh = trk_state_q == TRK_IDLE && since_jump_q == {STAMP_W{1'b0}} && !carry_mark;

  function automatic word_right(input [LPA_DUMP_W-1:0] word, input [STAMP_W-1:0] age);
    reg watched;
    reg flagged;
    begin
      watched = word[LPA_DUMP_CH_LSB+:MGN_CH_W] == watch_ch;
      flagged = word[JUMP_BIT];
      word_right = (!word[TARGET_BIT] || (watched && flagged)) &&
          (!watched || (word[LPA_DUMP_GEN_LSB+:MGN_GEN_W] == watch_gen &&
                        flagged == (age <= since_jump_q && age > since_after_q) &&
                        (!busy_watched || !flagged) &&
                        (waiting || fresh || age <= since_jump_q)));
    end
  endfunction

  wire [1:0] pipe = u_queue_proof.pipe;
  wire [STAMP_W-1:0] next_read = u_queue_proof.next_read;
  wire [STAMP_W:0] unread = u_queue_proof.unread;
  reg queue_right;
  reg [LPA_QUEUE_AW-1:0] slot;
  integer index;

  always @(*) begin
    queue_right = 1'b1;
    for (index = 0; index < LPA_QUEUE_DEPTH; index = index + 1) begin
      slot = u_queue_proof.u_queue.queue_rd_ptr_q + index[LPA_QUEUE_AW-1:0];
      if (index < unread) begin
        queue_right = queue_right && word_right(u_queue_proof.u_queue.u_ram.g_flop.ram_mem[slot],
                                                pushed - next_read - index[STAMP_W-1:0]);
      end
    end
    if (pipe[0])
      queue_right = queue_right && word_right(
        u_queue_proof.u_queue.u_ram.g_flop.ram_word_q, head_age
      );
    if (pipe[1])
      queue_right = queue_right && word_right(u_queue_proof.u_queue.u_ram.ram_rdata_s2, head_age);
    if (head_valid) queue_right = queue_right && word_right(head_data, head_age);
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      inv_queue : assert (queue_right);
      inv_target : assert (!target_pending_q || carry_mark);
      inv_trk_state : assert (trk_state_q != 2'd3);
      inv_armed :
      assert (trk_state_q != TRK_ARMED || (since_jump_q == 0 && since_after_q == 0 && !carry_mark && waiting));
      inv_jumping :
      assert (trk_state_q != TRK_JUMPING || (since_after_q == 0 && (since_jump_q != 0 || carry_mark)));
      inv_after :
      assert (since_after_q == 0 || (trk_state_q == TRK_IDLE && !carry_mark && since_jump_q != 0));
      inv_order : assert (since_after_q <= since_jump_q && since_jump_q <= since_request_q);
      inv_busy :
      assert (!busy_watched || (trk_state_q == TRK_IDLE && !carry_mark && u_spm.spm_gen_q == watch_gen));
      inv_wait_gen : assert (!waiting || u_spm.spm_await_gen_q[watch_ch] == watch_gen);
      inv_request :
      assert (!lpa_jump_valid || (u_spm.spm_state_q == SPM_WRITE && lpa_jump_ch == u_spm.spm_ch_q &&
                                                lpa_jump_gen == u_spm.spm_gen_q));
      inv_spm_state :
      assert (u_spm.spm_state_q <= SPM_WRITE && (u_spm.spm_state_q == SPM_IDLE ||
                                                                  u_spm.spm_ch_q < MGN_CHANNELS));
    end
  end

  // Reachability. The drop behind a request needs a full queue, which takes
  // several minutes to reach, so it has a job of its own.
  always @(posedge clk_core) begin
    if (core_rst_n) begin
`ifdef WAIT_COVER_DROP
      cover_jump_dump_dropped : cover (drop && in_watched && in_jump && waiting);
      cover_target_queued : cover (push && in_data[TARGET_BIT]);
`else
      cover_request : cover (request);
      cover_early_ignored :
      cover (pop && head_watched && waiting && head_age > since_request_q && ignored);
`endif
    end
  end

endmodule
