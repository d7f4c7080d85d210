// Job queue and job sequencing. Accepted descriptors are copied from the
// staging registers into a two-port RAM, and one job at a time is read back
// into ctl_job_desc, started, ended and reported. The report is fed to the
// writer word by word, with a copy going to the holding store in case its
// write fails.
module mgn_ctl_queue #(
    parameter integer ABORT_WAIT_W = 16
) (
    input  wire          clk_core,
    input  wire          core_rst_n,
    input  wire [1023:0] ctl_stage_desc,
    input  wire          ctl_check_done,
    input  wire [   7:0] ctl_check_reason,
    output reg           ctl_push_done,
    output reg           ctl_push_accepted,
    output reg  [   7:0] ctl_push_reason,
    output reg  [  31:0] ctl_next_seq,
    output reg  [   4:0] ctl_queue_count,
    output wire          ctl_job_running,
    output wire          ctl_seq_valid,
    input  wire          ctl_abort_req,
    input  wire          ctl_abort_flush,
    input  wire [  31:0] ctl_abort_seq,
    input  wire          snap_idle,
    input  wire          cgen_idle,
    input  wire          wipe_idle,
    input  wire          fft_idle,
    input  wire          det_idle,
    input  wire          pk_idle,
    input  wire          gpc_idle,
    input  wire [   1:0] fe_a_rate,
    input  wire [   1:0] fe_a_band,
    input  wire [   1:0] fe_b_rate,
    input  wire [   1:0] fe_b_band,
    input  wire [   1:0] wipe_job_err,
    input  wire          det_done,
    input  wire          pk_done,
    input  wire          gpc_done,
    output reg           ctl_job_start,
    output reg           ctl_job_abort,
    output reg  [1023:0] ctl_job_desc,
    output reg  [  31:0] ctl_job_seq,
    input  wire          det_dump_valid,
    input  wire [  63:0] det_dump_data,
    input  wire          det_dump_last,
    output wire          ctl_dump_ready,
    output wire [   4:0] ctl_rpt_idx,
    input  wire [  63:0] pk_rpt_word,
    input  wire [  63:0] fft_rpt_word,
    input  wire [  63:0] gpc_rpt_word,
    output wire          ctl_rpt_tap_valid,
    output wire [   4:0] ctl_rpt_tap_idx,
    output wire [  63:0] ctl_rpt_tap_word,
    input  wire          ctl_ring_room,
    input  wire [  31:0] ctl_ring_entry_addr,
    input  wire          ctl_held_free,
    output wire          ctl_held_wr_en,
    output wire [   4:0] ctl_held_wr_idx,
    output wire [  63:0] ctl_held_wr_data,
    output wire          ctl_rpt_ok,
    output wire          ctl_rpt_fail,
    output wire          ctl_evt_queue_empty,
    output reg           ctl_wr_start,
    output reg  [  31:0] ctl_wr_start_addr,
    output reg           ctl_wr_start_report,
    output reg           ctl_wr_end,
    output wire          ctl_wr_valid,
    input  wire          ctl_wr_ready,
    output wire [  63:0] ctl_wr_data,
    output wire          ctl_wr_last,
    input  wire          ctl_wr_drained,
    input  wire          ctl_wr_dump_err,
    input  wire          ctl_wr_report_err
);

  `include "mgn_defs.vh"

  localparam integer QIDX_W = 4;
  localparam integer WIDX_W = 5;
  localparam integer RAM_ADDR_W = QIDX_W + WIDX_W;
  localparam integer RAM_DEPTH = MGN_QUEUE_DEPTH * MGN_DESC_WORDS;
  localparam [4:0] COUNT_FULL = 5'd16;
  localparam [WIDX_W-1:0] WORD_LAST = 5'd31;

  localparam [3:0] SQ_IDLE = 4'd0;
  localparam [3:0] SQ_LOAD = 4'd1;
  localparam [3:0] SQ_CHECK = 4'd2;
  localparam [3:0] SQ_RUN = 4'd3;
  localparam [3:0] SQ_ABORT = 4'd4;
  localparam [3:0] SQ_DRAIN = 4'd5;
  localparam [3:0] SQ_ROOM = 4'd6;
  localparam [3:0] SQ_FEED = 4'd7;
  localparam [3:0] SQ_WAIT = 4'd8;

  // push side
  reg                     copy_busy_q;
  reg  [      WIDX_W-1:0] copy_idx_q;
  reg  [      QIDX_W-1:0] tail_q;
  reg  [      QIDX_W-1:0] head_q;

  // job side
  reg  [             3:0] sq_state_q;
  reg                     load_issue_q;
  reg  [      WIDX_W-1:0] load_idx_q;
  reg                     load_rd_s1;
  reg  [      WIDX_W-1:0] load_idx_s1;
  reg                     load_rd_s2;
  reg  [      WIDX_W-1:0] load_idx_s2;
  reg  [             4:0] flush_left_q;
  reg  [             7:0] status_q;
  reg                     pk_valid_q;
  reg                     pk_seen_q;
  reg                     gpc_seen_q;
  wire                    results_done;
  wire [            63:0] unit_rpt_word;
  reg                     dump_err_q;
  reg                     dump_open_q;
  reg                     rpt_err_q;
  reg  [      WIDX_W-1:0] feed_idx_q;
  reg  [ABORT_WAIT_W-1:0] abort_timer_q;

  wire                    push_ok;
  wire                    pop;
  wire                    copy_last;
  wire [  RAM_ADDR_W-1:0] ram_wr_addr;
  wire [            31:0] ram_wr_data;
  wire [  RAM_ADDR_W-1:0] ram_rd_addr;
  wire [            31:0] ram_rd_data;
  wire                    load_last;
  wire                    all_idle;
  wire                    start_ok;
  wire [            31:0] job_ctrl;
  wire                    job_dump;
  wire [             1:0] stream_rate;
  wire [             1:0] stream_band;
  wire                    config_ok;
  wire                    abort_hit;
  wire                    feed_take;
  wire [            63:0] feed_word;
  wire [            63:0] feed_word0;
  wire                    dump_take;
  wire                    report_end;

  // push verdict and copy
  assign push_ok = ctl_check_done & (ctl_queue_count != COUNT_FULL) &
      (ctl_check_reason == MGN_REF_NONE);
  assign copy_last = copy_busy_q & (copy_idx_q == WORD_LAST);
  assign ram_wr_addr = {tail_q, copy_idx_q};
  assign ram_wr_data = ctl_stage_desc[32*copy_idx_q+:32];

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      copy_busy_q       <= 1'b0;
      copy_idx_q        <= {WIDX_W{1'b0}};
      ctl_push_done     <= 1'b0;
      ctl_push_accepted <= 1'b0;
      ctl_push_reason   <= MGN_REF_NONE;
    end else begin
      ctl_push_done <= 1'b0;
      if (ctl_check_done) begin
        if (push_ok) begin
          copy_busy_q <= 1'b1;
          copy_idx_q  <= {WIDX_W{1'b0}};
        end else begin
          ctl_push_done     <= 1'b1;
          ctl_push_accepted <= 1'b0;
          ctl_push_reason   <= (ctl_queue_count == COUNT_FULL) ? MGN_REF_FULL : ctl_check_reason;
        end
      end else if (copy_busy_q) begin
        copy_idx_q <= copy_idx_q + 1'b1;
        if (copy_last) begin
          copy_busy_q       <= 1'b0;
          ctl_push_done     <= 1'b1;
          ctl_push_accepted <= 1'b1;
          ctl_push_reason   <= MGN_REF_NONE;
        end
      end
    end
  end

  // queue pointers
  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tail_q          <= {QIDX_W{1'b0}};
      head_q          <= {QIDX_W{1'b0}};
      ctl_queue_count <= 5'd0;
      ctl_next_seq    <= 32'd0;
    end else begin
      if (copy_last) begin
        tail_q       <= tail_q + 1'b1;
        ctl_next_seq <= ctl_next_seq + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      ctl_queue_count <= ctl_queue_count + {4'd0, copy_last} - {4'd0, pop};
    end
  end

  mgn_ram_2p #(
      .WIDTH (32),
      .DEPTH (RAM_DEPTH),
      .ADDR_W(RAM_ADDR_W)
  ) u_queue_ram (
      .clk    (clk_core),
      .rst_n  (core_rst_n),
      .wr_en  (copy_busy_q),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (load_issue_q),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // job start conditions
  assign all_idle = snap_idle & cgen_idle & wipe_idle & fft_idle & det_idle & pk_idle & gpc_idle;
  assign start_ok = (ctl_queue_count != 5'd0) & ((flush_left_q != 5'd0) | all_idle) &
      ctl_ring_room & ctl_held_free & ctl_wr_drained;

  // descriptor read-back, two-cycle RAM latency
  assign ram_rd_addr = {head_q, load_idx_q};
  assign load_last = load_rd_s2 & (load_idx_s2 == WORD_LAST);

  // The head entry is popped only after its last word is read, because a
  // push into a queue that was full would otherwise refill the same entry.
  assign pop = load_last;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      load_issue_q <= 1'b0;
      load_idx_q   <= {WIDX_W{1'b0}};
      load_rd_s1   <= 1'b0;
      load_idx_s1  <= {WIDX_W{1'b0}};
      load_rd_s2   <= 1'b0;
      load_idx_s2  <= {WIDX_W{1'b0}};
      ctl_job_desc <= {MGN_DESC_W{1'b0}};
    end else begin
      if (sq_state_q == SQ_IDLE && start_ok) begin
        load_issue_q <= 1'b1;
        load_idx_q   <= {WIDX_W{1'b0}};
      end else if (load_issue_q) begin
        load_idx_q <= load_idx_q + 1'b1;
        if (load_idx_q == WORD_LAST) begin
          load_issue_q <= 1'b0;
        end
      end
      load_rd_s1  <= load_issue_q;
      load_idx_s1 <= load_idx_q;
      load_rd_s2  <= load_rd_s1;
      load_idx_s2 <= load_idx_s1;
      if (load_rd_s2) begin
        ctl_job_desc[32*load_idx_s2+:32] <= ram_rd_data;
      end
    end
  end

  // job fields
  assign job_ctrl = ctl_job_desc[32*MGN_DW_CTRL+:32];
  assign job_dump = job_ctrl[MGN_CTRL_DUMP];
  assign stream_rate = job_ctrl[MGN_CTRL_STREAM] ? fe_b_rate : fe_a_rate;
  assign stream_band = job_ctrl[MGN_CTRL_STREAM] ? fe_b_band : fe_a_band;
  assign config_ok = (job_ctrl[MGN_CTRL_RATE_LSB+:2] == stream_rate) &
      (job_ctrl[MGN_CTRL_BAND_LSB+:2] == stream_band);
  assign abort_hit = ctl_abort_req & (ctl_abort_seq == ctl_job_seq);

  // dump words
  assign dump_take = det_dump_valid & dump_open_q;
  assign ctl_dump_ready = dump_open_q ? ctl_wr_ready : 1'b1;

  // report words
  assign feed_take = (sq_state_q == SQ_FEED) & ctl_wr_ready;
  assign feed_word0 = {
    12'd0,
    dump_err_q,
    pk_valid_q ? pk_rpt_word[50:48] : 3'd0,
    status_q,
    job_ctrl[MGN_CTRL_TAG_LSB+:8],
    ctl_job_seq
  };
  assign unit_rpt_word = (feed_idx_q >= MGN_RPT_GPC_FIRST[WIDX_W-1:0]) ? gpc_rpt_word :
      (feed_idx_q >= MGN_RPT_EXC_FIRST[WIDX_W-1:0]) ? fft_rpt_word : pk_rpt_word;
  assign feed_word = (feed_idx_q == {WIDX_W{1'b0}}) ? feed_word0 :
      (pk_valid_q ? unit_rpt_word : 64'd0);
  assign results_done = (pk_done | pk_seen_q) & (gpc_done | gpc_seen_q);

  // report tap for the loop assist
  assign ctl_rpt_tap_valid = feed_take;
  assign ctl_rpt_tap_idx = feed_idx_q;
  assign ctl_rpt_tap_word = feed_word;
  assign ctl_rpt_idx = feed_idx_q;
  assign ctl_held_wr_en = (sq_state_q == SQ_FEED) & ctl_wr_ready;
  assign ctl_held_wr_idx = feed_idx_q;
  assign ctl_held_wr_data = feed_word;

  // writer input
  assign ctl_wr_valid = (sq_state_q == SQ_FEED) | dump_take;
  assign ctl_wr_data = (sq_state_q == SQ_FEED) ? feed_word : det_dump_data;
  assign ctl_wr_last = (sq_state_q == SQ_FEED) ? (feed_idx_q == WORD_LAST) : det_dump_last;

  assign ctl_job_running = (sq_state_q == SQ_RUN);
  assign ctl_seq_valid = (sq_state_q != SQ_IDLE);

  // The outcome of a report pulses in the last cycle of the wait, so the ring
  // and holding registers take it on the edge that returns us to idle. The
  // start test in the idle state then never sees them one report behind.
  assign report_end = (sq_state_q == SQ_WAIT) & ctl_wr_drained;
  assign ctl_rpt_ok = report_end & ~rpt_err_q;
  assign ctl_rpt_fail = report_end & rpt_err_q;
  assign ctl_evt_queue_empty = report_end & (ctl_queue_count == 5'd0);

  // job sequencing
  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sq_state_q          <= SQ_IDLE;
      ctl_job_seq         <= 32'd0;
      ctl_job_start       <= 1'b0;
      ctl_job_abort       <= 1'b0;
      flush_left_q        <= 5'd0;
      status_q            <= MGN_ST_OK;
      pk_valid_q          <= 1'b0;
      pk_seen_q           <= 1'b0;
      gpc_seen_q          <= 1'b0;
      dump_err_q          <= 1'b0;
      dump_open_q         <= 1'b0;
      rpt_err_q           <= 1'b0;
      feed_idx_q          <= {WIDX_W{1'b0}};
      abort_timer_q       <= {ABORT_WAIT_W{1'b0}};
      ctl_wr_start        <= 1'b0;
      ctl_wr_start_addr   <= 32'd0;
      ctl_wr_start_report <= 1'b0;
      ctl_wr_end          <= 1'b0;
    end else begin
      ctl_job_start <= 1'b0;
      ctl_job_abort <= 1'b0;
      ctl_wr_start  <= 1'b0;
      ctl_wr_end    <= 1'b0;

      if (ctl_wr_dump_err) begin
        dump_err_q <= 1'b1;
      end
      if (ctl_wr_report_err) begin
        rpt_err_q <= 1'b1;
      end
      if (dump_take && ctl_wr_ready && det_dump_last) begin
        dump_open_q <= 1'b0;
      end

      case (sq_state_q)
        SQ_IDLE: begin
          if (start_ok) begin
            ctl_job_seq <= ctl_next_seq - {27'd0, ctl_queue_count};
            sq_state_q  <= SQ_LOAD;
          end
        end

        SQ_LOAD: begin
          if (load_last) begin
            sq_state_q <= SQ_CHECK;
          end
        end

        SQ_CHECK: begin
          pk_valid_q <= 1'b0;
          pk_seen_q  <= 1'b0;
          gpc_seen_q <= 1'b0;
          dump_err_q <= 1'b0;
          if (flush_left_q != 5'd0) begin
            flush_left_q <= flush_left_q - 1'b1;
            status_q     <= MGN_ST_ABORTED;
            sq_state_q   <= SQ_ROOM;
          end else if (!config_ok) begin
            status_q   <= MGN_ST_CONFIG;
            sq_state_q <= SQ_ROOM;
          end else if (all_idle) begin
            status_q            <= MGN_ST_OK;
            ctl_job_start       <= 1'b1;
            ctl_wr_start        <= 1'b1;
            ctl_wr_start_addr   <= ctl_job_desc[32*MGN_DW_DUMP_ADDR+:32];
            ctl_wr_start_report <= 1'b0;
            dump_open_q         <= job_dump;
            sq_state_q          <= SQ_RUN;
          end
        end

        // Completion wins over an abort or an error of the same cycle.
        SQ_RUN: begin
          if (det_done) begin
            dump_open_q <= 1'b0;
            ctl_wr_end  <= 1'b1;
          end
          if (pk_done) begin
            pk_seen_q <= 1'b1;
          end
          if (gpc_done) begin
            gpc_seen_q <= 1'b1;
          end
          if (results_done) begin
            pk_valid_q  <= 1'b1;
            dump_open_q <= 1'b0;
            ctl_wr_end  <= 1'b1;
            sq_state_q  <= SQ_DRAIN;
          end else if (abort_hit || wipe_job_err != 2'd0) begin
            ctl_job_abort <= 1'b1;
            abort_timer_q <= {ABORT_WAIT_W{1'b0}};
            if (abort_hit) begin
              status_q <= MGN_ST_ABORTED;
              if (ctl_abort_flush) begin
                flush_left_q <= ctl_queue_count;
              end
            end else begin
              status_q <= MGN_ST_LAPPED + {6'd0, wipe_job_err} - 8'd1;
            end
            sq_state_q <= SQ_ABORT;
          end
        end

        // Idle flags of the abort cycle itself are stale, so we look from the
        // second cycle on.
        SQ_ABORT: begin
          abort_timer_q <= abort_timer_q + 1'b1;
          if ((all_idle && abort_timer_q != {ABORT_WAIT_W{1'b0}}) ||
              abort_timer_q == {ABORT_WAIT_W{1'b1}}) begin
            dump_open_q <= 1'b0;
            ctl_wr_end  <= 1'b1;
            sq_state_q  <= SQ_DRAIN;
          end
        end

        SQ_DRAIN: begin
          if (ctl_wr_drained && !ctl_wr_end) begin
            sq_state_q <= SQ_ROOM;
          end
        end

        SQ_ROOM: begin
          if (ctl_ring_room && ctl_held_free) begin
            ctl_wr_start        <= 1'b1;
            ctl_wr_start_addr   <= ctl_ring_entry_addr;
            ctl_wr_start_report <= 1'b1;
            rpt_err_q           <= 1'b0;
            feed_idx_q          <= {WIDX_W{1'b0}};
            sq_state_q          <= SQ_FEED;
          end
        end

        SQ_FEED: begin
          if (feed_take) begin
            feed_idx_q <= feed_idx_q + 1'b1;
            if (feed_idx_q == WORD_LAST) begin
              sq_state_q <= SQ_WAIT;
            end
          end
        end

        SQ_WAIT: begin
          if (ctl_wr_drained) begin
            sq_state_q <= SQ_IDLE;
          end
        end

        default: sq_state_q <= SQ_IDLE;
      endcase
    end
  end

endmodule
