// Snapshot bench harness: two front-end stream players and bank conflict counters

module mgn_snap_player (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        start,
    input  logic [47:0] first_tick,
    input  logic [31:0] count,
    input  logic [ 3:0] tick_step,
    input  logic [ 7:0] interval,
    input  logic        gap_first,
    input  logic        stream_b,
    output logic        busy,
    output logic        out_valid,
    output logic [ 7:0] out_i,
    output logic [ 7:0] out_q,
    output logic [47:0] out_tick,
    output logic        out_gap
);

  logic [47:0] tick_q;
  logic [31:0] left_q;
  logic [ 7:0] wait_q;
  logic        first_q;

  // sample values are a fixed function of the tick, mirrored in the Python model
  function automatic logic [7:0] value_i(input logic [47:0] tick, input logic b);
    logic [63:0] mixed;
    mixed = (64'(tick) ^ (b ? 64'h5555 : 64'h0)) * 64'd2654435761;
    return mixed[20:13];
  endfunction

  function automatic logic [7:0] value_q(input logic [47:0] tick, input logic b);
    logic [63:0] mixed;
    mixed = (64'(tick) ^ (b ? 64'h5555 : 64'h0)) * 64'd2246822519;
    return mixed[24:17];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      out_valid <= 1'b0;
      out_i     <= 8'd0;
      out_q     <= 8'd0;
      out_tick  <= 48'd0;
      out_gap   <= 1'b0;
      tick_q    <= 48'd0;
      left_q    <= 32'd0;
      wait_q    <= 8'd0;
      first_q   <= 1'b0;
    end else begin
      out_valid <= 1'b0;
      out_gap   <= 1'b0;
      if (start) begin
        busy    <= (count != 0);
        tick_q  <= first_tick;
        left_q  <= count;
        wait_q  <= 8'd0;
        first_q <= gap_first;
      end else if (busy) begin
        if (wait_q == 8'd0) begin
          out_valid <= 1'b1;
          out_i     <= value_i(tick_q, stream_b);
          out_q     <= value_q(tick_q, stream_b);
          out_tick  <= tick_q;
          out_gap   <= first_q;
          first_q   <= 1'b0;
          tick_q    <= tick_q + 48'(tick_step);
          left_q    <= left_q - 1;
          wait_q    <= interval - 8'd1;
          if (left_q == 32'd1) busy <= 1'b0;
        end else begin
          wait_q <= wait_q - 8'd1;
        end
      end
    end
  end

endmodule

module mgn_snap_tb (
    input  logic        clk_core,
    input  logic        core_rst_n,
    input  logic        ctl_rb_req,
    input  logic        ctl_rb_write,
    input  logic [11:0] ctl_rb_addr,
    input  logic [31:0] ctl_rb_wdata,
    output logic        snap_rb_ack,
    output logic [31:0] snap_rb_rdata,
    output logic        snap_rb_err,
    input  logic        ctl_job_abort,
    input  logic        gen_a_start,
    input  logic [47:0] gen_a_first_tick,
    input  logic [31:0] gen_a_count,
    input  logic [ 3:0] gen_a_step,
    input  logic [ 7:0] gen_a_interval,
    input  logic        gen_a_gap,
    output logic        gen_a_busy,
    input  logic        gen_b_start,
    input  logic [47:0] gen_b_first_tick,
    input  logic [31:0] gen_b_count,
    input  logic [ 3:0] gen_b_step,
    input  logic [ 7:0] gen_b_interval,
    input  logic        gen_b_gap,
    output logic        gen_b_busy,
    input  logic [ 1:0] fe_a_rate,
    input  logic [ 1:0] fe_b_rate,
    input  logic        wipe_rd_req,
    input  logic [47:0] wipe_rd_tick,
    input  logic [23:0] wipe_rd_len,
    input  logic        wipe_rd_cancel,
    input  logic        wipe_rd_ready,
    output logic        snap_rd0_valid,
    output logic [ 1:0] snap_rd0_i,
    output logic [ 1:0] snap_rd0_q,
    output logic        snap_rd0_last,
    output logic [ 1:0] snap_rd0_err,
    input  logic        icm_rd_req,
    input  logic [47:0] icm_rd_tick,
    input  logic [23:0] icm_rd_len,
    input  logic        icm_rd_cancel,
    input  logic        icm_rd_ready,
    output logic        snap_rd1_valid,
    output logic [ 1:0] snap_rd1_i,
    output logic [ 1:0] snap_rd1_q,
    output logic        snap_rd1_last,
    output logic [ 1:0] snap_rd1_err,
    output logic        snap_evt,
    output logic        snap_idle,
    output logic [31:0] conflicts_capture,
    output logic [31:0] conflicts_readers,
    output logic [31:0] same_word_waits,
    output logic [31:0] snap_evt_count
);

  logic        fe_a_out_valid;
  logic [ 7:0] fe_a_out_i;
  logic [ 7:0] fe_a_out_q;
  logic [47:0] fe_a_out_tick;
  logic        fe_a_out_gap;
  logic        fe_b_out_valid;
  logic [ 7:0] fe_b_out_i;
  logic [ 7:0] fe_b_out_q;
  logic [47:0] fe_b_out_tick;
  logic        fe_b_out_gap;

  mgn_snap_player u_player_a (
      .clk       (clk_core),
      .rst_n     (core_rst_n),
      .start     (gen_a_start),
      .first_tick(gen_a_first_tick),
      .count     (gen_a_count),
      .tick_step (gen_a_step),
      .interval  (gen_a_interval),
      .gap_first (gen_a_gap),
      .stream_b  (1'b0),
      .busy      (gen_a_busy),
      .out_valid (fe_a_out_valid),
      .out_i     (fe_a_out_i),
      .out_q     (fe_a_out_q),
      .out_tick  (fe_a_out_tick),
      .out_gap   (fe_a_out_gap)
  );

  mgn_snap_player u_player_b (
      .clk       (clk_core),
      .rst_n     (core_rst_n),
      .start     (gen_b_start),
      .first_tick(gen_b_first_tick),
      .count     (gen_b_count),
      .tick_step (gen_b_step),
      .interval  (gen_b_interval),
      .gap_first (gen_b_gap),
      .stream_b  (1'b1),
      .busy      (gen_b_busy),
      .out_valid (fe_b_out_valid),
      .out_i     (fe_b_out_i),
      .out_q     (fe_b_out_q),
      .out_tick  (fe_b_out_tick),
      .out_gap   (fe_b_out_gap)
  );

  mgn_snap u_snap (
      .clk_core      (clk_core),
      .core_rst_n    (core_rst_n),
      .ctl_rb_req    (ctl_rb_req),
      .ctl_rb_write  (ctl_rb_write),
      .ctl_rb_addr   (ctl_rb_addr),
      .ctl_rb_wdata  (ctl_rb_wdata),
      .snap_rb_ack   (snap_rb_ack),
      .snap_rb_rdata (snap_rb_rdata),
      .snap_rb_err   (snap_rb_err),
      .ctl_job_abort (ctl_job_abort),
      .fe_a_out_valid(fe_a_out_valid),
      .fe_a_out_i    (fe_a_out_i),
      .fe_a_out_q    (fe_a_out_q),
      .fe_a_out_tick (fe_a_out_tick),
      .fe_a_out_gap  (fe_a_out_gap),
      .fe_a_rate     (fe_a_rate),
      .fe_b_out_valid(fe_b_out_valid),
      .fe_b_out_i    (fe_b_out_i),
      .fe_b_out_q    (fe_b_out_q),
      .fe_b_out_tick (fe_b_out_tick),
      .fe_b_out_gap  (fe_b_out_gap),
      .fe_b_rate     (fe_b_rate),
      .wipe_rd_req   (wipe_rd_req),
      .wipe_rd_tick  (wipe_rd_tick),
      .wipe_rd_len   (wipe_rd_len),
      .wipe_rd_cancel(wipe_rd_cancel),
      .wipe_rd_ready (wipe_rd_ready),
      .snap_rd0_valid(snap_rd0_valid),
      .snap_rd0_i    (snap_rd0_i),
      .snap_rd0_q    (snap_rd0_q),
      .snap_rd0_last (snap_rd0_last),
      .snap_rd0_err  (snap_rd0_err),
      .icm_rd_req    (icm_rd_req),
      .icm_rd_tick   (icm_rd_tick),
      .icm_rd_len    (icm_rd_len),
      .icm_rd_cancel (icm_rd_cancel),
      .icm_rd_ready  (icm_rd_ready),
      .snap_rd1_valid(snap_rd1_valid),
      .snap_rd1_i    (snap_rd1_i),
      .snap_rd1_q    (snap_rd1_q),
      .snap_rd1_last (snap_rd1_last),
      .snap_rd1_err  (snap_rd1_err),
      .snap_evt      (snap_evt),
      .snap_idle     (snap_idle)
  );

  // cycles in which a reader lost its bank or wanted the word being written,
  // to show that the tests reach those cases
  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      conflicts_capture <= 32'd0;
      conflicts_readers <= 32'd0;
      same_word_waits   <= 32'd0;
      snap_evt_count    <= 32'd0;
    end else begin
      if ((u_snap.rd0_want && u_snap.cap_wr_en && u_snap.rd0_addr[1:0] == u_snap.cap_wr_addr[1:0]) ||
          (u_snap.rd1_want && u_snap.cap_wr_en && u_snap.rd1_addr[1:0] == u_snap.cap_wr_addr[1:0]))
        conflicts_capture <= conflicts_capture + 1;
      if (u_snap.rd1_want && u_snap.rd0_want && u_snap.rd0_addr[1:0] == u_snap.rd1_addr[1:0])
        conflicts_readers <= conflicts_readers + 1;
      if ((u_snap.u_reader0.issue_wants && u_snap.cap_wr_en &&
           u_snap.cap_wr_addr == u_snap.u_reader0.issue_addr_q) ||
          (u_snap.u_reader1.issue_wants && u_snap.cap_wr_en &&
           u_snap.cap_wr_addr == u_snap.u_reader1.issue_addr_q))
        same_word_waits <= same_word_waits + 1;
      if (snap_evt) snap_evt_count <= snap_evt_count + 1;
    end
  end

endmodule
