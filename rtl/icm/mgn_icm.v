// Interference monitor. A sweep takes samples from a stream's notch input
// or from snapshot reader 1 through a small FIFO into the lag engine, then
// the spectrum unit finds up to four peaks and the tone tables take them.
// Sweeps on a tap follow one another while enabled; a snapshot sweep runs
// once. A CTRL write, an overrun or a reader error ends a sweep at once.
// A gap on a stream restarts a tap sweep of that stream that is still
// collecting, at the gap-flagged sample. Only a gap with the flush flag
// empties the stream's table and discards a sweep that has all its samples.
module mgn_icm (
    input  wire         clk_core,
    input  wire         core_rst_n,
    input  wire         ctl_rb_req,
    input  wire         ctl_rb_write,
    input  wire [ 11:0] ctl_rb_addr,
    input  wire [ 31:0] ctl_rb_wdata,
    output wire         icm_rb_ack,
    output wire [ 31:0] icm_rb_rdata,
    output wire         icm_rb_err,
    output wire         icm_irq,
    output reg          icm_rd_req,
    output wire [ 47:0] icm_rd_tick,
    output wire [ 23:0] icm_rd_len,
    output reg          icm_rd_cancel,
    output wire         icm_rd_ready,
    input  wire         snap_rd1_valid,
    input  wire [  1:0] snap_rd1_i,
    input  wire [  1:0] snap_rd1_q,
    input  wire         snap_rd1_last,
    input  wire [  1:0] snap_rd1_err,
    input  wire         fe_a_tap_valid,
    input  wire [  7:0] fe_a_tap_i,
    input  wire [  7:0] fe_a_tap_q,
    input  wire [ 47:0] fe_a_tap_tick,
    input  wire         fe_a_tap_gap,
    input  wire         fe_a_tap_flush,
    input  wire         fe_b_tap_valid,
    input  wire [  7:0] fe_b_tap_i,
    input  wire [  7:0] fe_b_tap_q,
    input  wire [ 47:0] fe_b_tap_tick,
    input  wire         fe_b_tap_gap,
    input  wire         fe_b_tap_flush,
    // tone tables, notches and excision settings
    output wire [  7:0] icm_tone_valid,
    output wire [255:0] icm_tone_freq,
    output wire [ 15:0] icm_exc_half,
    output wire [ 12:0] icm_exc_max,
    output wire [  7:0] icm_notch_engage,
    output wire [  7:0] icm_notch_seed,
    output wire [  1:0] icm_notch_freeze,
    output wire [  3:0] icm_notch_shift,
    output wire [  4:0] icm_notch_step,
    input  wire [255:0] fe_notch_freq
);

  `include "mgn_defs.vh"
  `include "mgn_icm_defs.vh"

  localparam integer COUNT_W = 20;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DRAIN = 3'd1;
  localparam [2:0] ST_COLLECT = 3'd2;
  localparam [2:0] ST_SPECTRUM = 3'd3;
  localparam [2:0] ST_TABLE = 3'd4;

  // registers
  wire cfg_enable;
  wire [1:0] cfg_source;
  wire cfg_snap_stream;
  wire [3:0] cfg_log2k;
  wire cfg_ctrl_write;
  wire [31:0] cfg_thresh;
  wire [3:0] cfg_match;
  wire [7:0] cfg_age_max;
  wire [1:0] cfg_engage;
  wire [47:0] cfg_snap_tick;
  wire [1:0] cfg_clear;
  wire enable_clear;
  reg [6:0] status_set;
  reg sweep_done;
  reg [4:0] info_shift;
  reg [2:0] info_peaks;
  reg [1:0] info_source;
  wire [255:0] tone_power;
  wire [151:0] tone_info;

  // sweep state
  reg [2:0] state_q;
  reg [1:0] source_q;
  reg stream_q;
  reg [COUNT_W-1:0] pushed_q;
  reg reading_q;

  wire [COUNT_W-1:0] sweep_len = ICM_PRIME[COUNT_W-1:0] +
      (({{(COUNT_W - 1) {1'b0}}, 1'b1} << cfg_log2k) + ICM_GROUP_LAGS[COUNT_W-1:0]) * ICM_GROUPS[COUNT_W-1:0];

  // source samples
  wire tap_valid = (source_q == ICM_SRC_TAP_A) ? fe_a_tap_valid : fe_b_tap_valid;
  wire [7:0] tap_i = (source_q == ICM_SRC_TAP_A) ? fe_a_tap_i : fe_b_tap_i;
  wire [7:0] tap_q = (source_q == ICM_SRC_TAP_A) ? fe_a_tap_q : fe_b_tap_q;
  wire from_snap = (source_q == ICM_SRC_SNAP);
  wire collecting = (state_q == ST_COLLECT) && (pushed_q != sweep_len);

  // stream gaps
  wire [1:0] stream_gap = {fe_b_tap_valid && fe_b_tap_gap, fe_a_tap_valid && fe_a_tap_gap};
  wire [1:0] stream_flush = stream_gap & {fe_b_tap_flush, fe_a_tap_flush};
  wire gap_in_sweep = (state_q != ST_IDLE) && (state_q != ST_DRAIN) && stream_gap[stream_q];

  function [7:0] snap_level(input [1:0] sample);
    begin
      case (sample)
        2'b00:   snap_level = 8'd1;
        2'b01:   snap_level = 8'd3;
        2'b10:   snap_level = 8'hFF;
        default: snap_level = 8'hFD;
      endcase
    end
  endfunction

  wire fifo_in_ready;
  wire fifo_out_valid;
  wire [ICM_FIFO_W-1:0] fifo_out_data;
  wire [ICM_FIFO_ADDR_W:0] fifo_count;
  wire snap_take = collecting && from_snap && reading_q && snap_rd1_valid && fifo_in_ready;
  wire tap_offer = collecting && !from_snap && tap_valid;
  wire overrun = tap_offer && !fifo_in_ready;
  wire fifo_push = snap_take || (tap_offer && fifo_in_ready);

  // A gap-flagged tap sample after the first of a sweep goes into the FIFO
  // with a restart mark, and the lag engine starts afresh when it reaches it.
  wire gap_restart = tap_offer && fifo_in_ready && gap_in_sweep && (pushed_q != {COUNT_W{1'b0}});
  // A tap sweep that has all its samples took them from one run, so only a
  // flush ends it. A plain gap lets a snapshot sweep's table update finish.
  wire gap_abort = gap_in_sweep && (from_snap ?
      (stream_flush[stream_q] || (state_q != ST_TABLE)) : (stream_flush[stream_q] && !collecting));

  wire [ICM_FIFO_W-1:0] fifo_in_data = from_snap ? {1'b0, snap_level(
      snap_rd1_q
  ), snap_level(
      snap_rd1_i
  )} : {gap_restart, tap_q, tap_i};
  wire lag_take;
  wire fifo_pop = lag_take || (state_q != ST_COLLECT);

  mgn_fifo_sync #(
      .WIDTH (ICM_FIFO_W),
      .ADDR_W(ICM_FIFO_ADDR_W)
  ) u_fifo (
      .clk      (clk_core),
      .rst_n    (core_rst_n),
      .in_valid (fifo_push),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  assign icm_rd_ready = collecting && from_snap && reading_q && fifo_in_ready;
  assign icm_rd_tick  = cfg_snap_tick;
  assign icm_rd_len   = {{(24 - COUNT_W) {1'b0}}, sweep_len};

  // sweep sequencing
  wire snap_error = from_snap && reading_q && (snap_rd1_err != 2'd0) && (state_q == ST_COLLECT);
  // A CTRL write in the few cycles of a table update lets the update finish,
  // so a table is never left half written; the next sweep follows CTRL.
  wire sweep_abort = (cfg_ctrl_write && (state_q != ST_TABLE)) ||
      ((state_q == ST_COLLECT) && (overrun || snap_error)) || gap_abort;
  wire sweep_go = (state_q == ST_IDLE) && cfg_enable && (cfg_source != ICM_SRC_NONE) && !cfg_ctrl_write;
  wire lag_done;
  wire lag_busy;
  wire [30:0] magnitude_or;
  wire fft_done;
  wire fft_busy;
  wire [4:0] fft_shift;
  wire [2:0] fft_peaks;
  wire [3:0] peak_valid;
  wire [39:0] peak_bin;
  wire [127:0] peak_power;
  wire table_done;
  wire [1:0] evt_new;
  wire [1:0] evt_lost;
  wire lag_start = (state_q == ST_DRAIN) && (fifo_count == {(ICM_FIFO_ADDR_W + 1) {1'b0}});

  // ENABLE clears in the same edge that ends a snapshot sweep, so the idle
  // state never sees it set and starts another
  reg table_write_q;

  assign enable_clear = (sweep_abort && snap_error) ||
      ((state_q == ST_TABLE) && table_done && from_snap && !table_write_q);

  // a CTRL write during the table update keeps its own ENABLE
  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) table_write_q <= 1'b0;
    else if (state_q != ST_TABLE) table_write_q <= 1'b0;
    else if (cfg_ctrl_write) table_write_q <= 1'b1;
  end

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q       <= ST_IDLE;
      source_q      <= ICM_SRC_TAP_A;
      stream_q      <= 1'b0;
      pushed_q      <= {COUNT_W{1'b0}};
      reading_q     <= 1'b0;
      icm_rd_req    <= 1'b0;
      icm_rd_cancel <= 1'b0;
      status_set    <= 7'd0;
      sweep_done    <= 1'b0;
      info_shift    <= 5'd0;
      info_peaks    <= 3'd0;
      info_source   <= 2'd0;
    end else begin
      icm_rd_req    <= 1'b0;
      icm_rd_cancel <= 1'b0;
      status_set    <= 7'd0;
      status_set[ICM_ST_NEW_A] <= evt_new[0];
      status_set[ICM_ST_LOST_A] <= evt_lost[0];
      status_set[ICM_ST_NEW_B] <= evt_new[1];
      status_set[ICM_ST_LOST_B] <= evt_lost[1];
      sweep_done <= 1'b0;

      if (gap_restart) pushed_q <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      else if (fifo_push) pushed_q <= pushed_q + 1'b1;
      if (from_snap && reading_q && ((snap_rd1_valid && icm_rd_ready && snap_rd1_last) ||
                                     (snap_rd1_err != 2'd0))) begin
        reading_q <= 1'b0;
      end

      if (sweep_abort) begin
        state_q <= ST_IDLE;
        if (reading_q) begin
          icm_rd_cancel <= 1'b1;
          reading_q     <= 1'b0;
        end
        status_set[ICM_ST_OVERRUN]  <= (state_q == ST_COLLECT) && overrun;
        status_set[ICM_ST_SNAP_ERR] <= snap_error;
      end else begin
        case (state_q)
          ST_IDLE: begin
            if (sweep_go) begin
              state_q  <= ST_DRAIN;
              source_q <= cfg_source;
              stream_q <= (cfg_source == ICM_SRC_SNAP) ? cfg_snap_stream : cfg_source[0];
            end
          end
          ST_DRAIN: begin
            if (lag_start) begin
              state_q  <= ST_COLLECT;
              pushed_q <= {COUNT_W{1'b0}};
              if (from_snap) begin
                icm_rd_req <= 1'b1;
                reading_q  <= 1'b1;
              end
            end
          end
          ST_COLLECT: begin
            if (lag_done) state_q <= ST_SPECTRUM;
          end
          ST_SPECTRUM: begin
            if (fft_done) begin
              state_q     <= ST_TABLE;
              info_shift  <= fft_shift;
              info_peaks  <= fft_peaks;
              info_source <= source_q;
            end
          end
          default: begin
            if (table_done) begin
              state_q                  <= ST_IDLE;
              status_set[ICM_ST_SWEEP] <= 1'b1;
              sweep_done               <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  // lag restart at a marked sample, abort then start before taking it
  reg  relaunch_q;
  wire head_marked = fifo_out_valid && fifo_out_data[ICM_FIFO_W-1] && (state_q == ST_COLLECT);
  wire lag_restart = head_marked && !relaunch_q;
  wire lag_relaunch = relaunch_q && !lag_busy && !sweep_abort;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) relaunch_q <= 1'b0;
    else if (sweep_abort || (state_q != ST_COLLECT) || lag_take) relaunch_q <= 1'b0;
    else if (lag_restart) relaunch_q <= 1'b1;
  end

  // lag engine
  wire        store_write;
  wire [ 9:0] store_addr;
  wire [63:0] store_data;

  mgn_icm_lag u_lag (
      .clk         (clk_core),
      .rst_n       (core_rst_n),
      .start       ((lag_start && !sweep_abort) || lag_relaunch),
      .abort       (sweep_abort || lag_restart),
      .log2k       (cfg_log2k),
      .in_valid    (fifo_out_valid && (state_q == ST_COLLECT)),
      .in_i        (fifo_out_data[7:0]),
      .in_q        (fifo_out_data[15:8]),
      .in_take     (lag_take),
      .store_write (store_write),
      .store_addr  (store_addr),
      .store_data  (store_data),
      .busy        (lag_busy),
      .done        (lag_done),
      .magnitude_or(magnitude_or)
  );

  // spectrum and peaks
  mgn_icm_fft u_fft (
      .clk         (clk_core),
      .rst_n       (core_rst_n),
      .start       (lag_done && (state_q == ST_COLLECT) && !sweep_abort),
      .abort       (sweep_abort),
      .magnitude_or(magnitude_or),
      .thresh      (cfg_thresh),
      .lag_write   (store_write),
      .lag_addr    (store_addr),
      .lag_data    (store_data),
      .busy        (fft_busy),
      .done        (fft_done),
      .shift       (fft_shift),
      .peak_count  (fft_peaks),
      .peak_valid  (peak_valid),
      .peak_bin    (peak_bin),
      .peak_power  (peak_power)
  );

  // tone tables
  mgn_icm_tone u_tone (
      .clk          (clk_core),
      .rst_n        (core_rst_n),
      .update       (fft_done && (state_q == ST_SPECTRUM) && !sweep_abort),
      .update_stream(stream_q),
      .peak_valid   (peak_valid),
      .peak_bin     (peak_bin),
      .peak_power   (peak_power),
      .match        (cfg_match),
      .age_max      (cfg_age_max),
      .clear        (cfg_clear),
      .flush_clear  (stream_flush),
      .engage_enable(cfg_engage),
      .tone_valid   (icm_tone_valid),
      .tone_freq    (icm_tone_freq),
      .tone_power   (tone_power),
      .tone_info    (tone_info),
      .notch_engage (icm_notch_engage),
      .notch_seed   (icm_notch_seed),
      .evt_new      (evt_new),
      .evt_lost     (evt_lost),
      .evt_done     (table_done)
  );

  // register window
  mgn_icm_regs u_regs (
      .clk            (clk_core),
      .rst_n          (core_rst_n),
      .ctl_rb_req     (ctl_rb_req),
      .ctl_rb_write   (ctl_rb_write),
      .ctl_rb_addr    (ctl_rb_addr),
      .ctl_rb_wdata   (ctl_rb_wdata),
      .icm_rb_ack     (icm_rb_ack),
      .icm_rb_rdata   (icm_rb_rdata),
      .icm_rb_err     (icm_rb_err),
      .icm_irq        (icm_irq),
      .cfg_enable     (cfg_enable),
      .cfg_source     (cfg_source),
      .cfg_snap_stream(cfg_snap_stream),
      .cfg_log2k      (cfg_log2k),
      .cfg_ctrl_write (cfg_ctrl_write),
      .cfg_thresh     (cfg_thresh),
      .cfg_match      (cfg_match),
      .cfg_age_max    (cfg_age_max),
      .cfg_notch_shift(icm_notch_shift),
      .cfg_notch_step (icm_notch_step),
      .cfg_engage     (cfg_engage),
      .cfg_freeze     (icm_notch_freeze),
      .cfg_exc_half   (icm_exc_half),
      .cfg_exc_max    (icm_exc_max),
      .cfg_snap_tick  (cfg_snap_tick),
      .cfg_clear      (cfg_clear),
      .enable_clear   (enable_clear),
      .status_set     (status_set),
      .sweep_done     (sweep_done),
      .sweep_busy     (state_q != ST_IDLE),
      .sweep_shift    (info_shift),
      .sweep_peaks    (info_peaks),
      .sweep_source   (info_source),
      .tone_freq      (icm_tone_freq),
      .tone_power     (tone_power),
      .tone_info      (tone_info),
      .notch_freq     (fe_notch_freq)
  );

endmodule
