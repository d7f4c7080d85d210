// Dump queue: 32 dumps in a two-port RAM, a registered head, drops counted
// when full. One RAM read is in flight at a time, which is far faster than
// the engine drains the queue. A channel that lost a dump to a full queue
// marks its next queued dump, so the engine knows that dump follows a gap.
// A dropped dump's JUMP flag also moves on to that next dump, because a
// side-peak monitor that waits for its jump would otherwise never see it.
module mgn_lpa_queue (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         in_valid,
    input  wire [409:0] in_data,
    output wire         head_valid,
    output wire [409:0] head_data,
    input  wire         head_pop,
    output wire         drop,
    output wire [  5:0] level,
    output wire [  5:0] high_water
);

  `include "mgn_defs.vh"
  `include "mgn_lpa_defs.vh"

  reg  [LPA_QUEUE_AW-1:0] queue_wr_ptr_q;
  reg  [LPA_QUEUE_AW-1:0] queue_rd_ptr_q;
  reg  [  LPA_QUEUE_AW:0] queue_count_q;
  reg  [  LPA_QUEUE_AW:0] queue_unread_q;
  reg  [  LPA_QUEUE_AW:0] queue_high_q;
  reg  [             1:0] queue_read_pipe_q;
  reg                     queue_head_valid_q;
  reg  [  LPA_DUMP_W-1:0] queue_head_q;
  reg  [MGN_CHANNELS-1:0] queue_lost_q;
  reg  [MGN_CHANNELS-1:0] queue_lost_jump_q;

  wire [  LPA_DUMP_W-1:0] queue_rd_data;
  wire                    queue_full;
  wire                    queue_push;
  wire                    queue_pop;
  wire                    queue_read;
  wire                    queue_read_back;
  wire [    MGN_CH_W-1:0] queue_in_ch;
  wire [            31:0] queue_lost_wide;
  wire [            31:0] queue_lost_jump_wide;
  wire                    queue_in_jump;
  reg  [  LPA_DUMP_W-1:0] queue_in_marked;
  wire [  LPA_DUMP_W-1:0] queue_wr_data;

  assign queue_full = (queue_count_q == LPA_QUEUE_DEPTH[LPA_QUEUE_AW:0]);
  assign queue_push = in_valid & ~queue_full;
  assign queue_pop = head_pop & queue_head_valid_q;
  assign queue_read_back = queue_read_pipe_q[1];
  assign queue_read = (queue_unread_q != {(LPA_QUEUE_AW + 1) {1'b0}})
      & ~queue_head_valid_q & (queue_read_pipe_q == 2'b00);

  // lost-dump marks
  assign queue_in_ch = in_data[LPA_DUMP_CH_LSB+:MGN_CH_W];
  assign queue_lost_wide = {{(32 - MGN_CHANNELS) {1'b0}}, queue_lost_q};
  assign queue_lost_jump_wide = {{(32 - MGN_CHANNELS) {1'b0}}, queue_lost_jump_q};
  assign queue_in_jump = in_data[LPA_DUMP_FLAGS_LSB+LPA_FLAG_JUMP];

  always @(*) begin
    queue_in_marked = in_data;
    queue_in_marked[LPA_DUMP_LOST] = in_data[LPA_DUMP_LOST] | queue_lost_wide[queue_in_ch];
    queue_in_marked[LPA_DUMP_FLAGS_LSB+LPA_FLAG_JUMP] = queue_in_jump | queue_lost_jump_wide[queue_in_ch];
  end
  assign queue_wr_data = queue_in_marked;

  assign drop = in_valid & queue_full;
  assign head_valid = queue_head_valid_q;
  assign head_data = queue_head_q;
  assign level = queue_count_q;
  assign high_water = queue_high_q;

  mgn_ram_2p #(
      .WIDTH (LPA_DUMP_W),
      .DEPTH (LPA_QUEUE_DEPTH),
      .ADDR_W(LPA_QUEUE_AW)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (queue_push),
      .wr_addr(queue_wr_ptr_q),
      .wr_data(queue_wr_data),
      .rd_en  (queue_read),
      .rd_addr(queue_rd_ptr_q),
      .rd_data(queue_rd_data)
  );

  // pointers, counts and head register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr_q     <= {LPA_QUEUE_AW{1'b0}};
      queue_rd_ptr_q     <= {LPA_QUEUE_AW{1'b0}};
      queue_count_q      <= {(LPA_QUEUE_AW + 1) {1'b0}};
      queue_unread_q     <= {(LPA_QUEUE_AW + 1) {1'b0}};
      queue_high_q       <= {(LPA_QUEUE_AW + 1) {1'b0}};
      queue_read_pipe_q  <= 2'b00;
      queue_head_valid_q <= 1'b0;
      queue_head_q       <= {LPA_DUMP_W{1'b0}};
      queue_lost_q       <= {MGN_CHANNELS{1'b0}};
      queue_lost_jump_q  <= {MGN_CHANNELS{1'b0}};
    end else begin
      if (drop) begin
        queue_lost_q[queue_in_ch] <= 1'b1;
      end else if (queue_push) begin
        queue_lost_q[queue_in_ch] <= 1'b0;
      end

      if (drop && queue_in_jump) begin
        queue_lost_jump_q[queue_in_ch] <= 1'b1;
      end else if (queue_push) begin
        queue_lost_jump_q[queue_in_ch] <= 1'b0;
      end

      if (queue_push) begin
        queue_wr_ptr_q <= queue_wr_ptr_q + 1'b1;
      end
      if (queue_read) begin
        queue_rd_ptr_q <= queue_rd_ptr_q + 1'b1;
      end
      queue_read_pipe_q <= {queue_read_pipe_q[0], queue_read};

      if (queue_push && !queue_pop) begin
        queue_count_q <= queue_count_q + 1'b1;
      end else if (queue_pop && !queue_push) begin
        queue_count_q <= queue_count_q - 1'b1;
      end

      if (queue_push && !queue_read) begin
        queue_unread_q <= queue_unread_q + 1'b1;
      end else if (queue_read && !queue_push) begin
        queue_unread_q <= queue_unread_q - 1'b1;
      end

      if (queue_count_q > queue_high_q) begin
        queue_high_q <= queue_count_q;
      end

      if (queue_read_back) begin
        queue_head_valid_q <= 1'b1;
        queue_head_q       <= queue_rd_data;
      end else if (queue_pop) begin
        queue_head_valid_q <= 1'b0;
      end
    end
  end

endmodule
