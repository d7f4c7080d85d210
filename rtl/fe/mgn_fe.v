// Front end: capture on clk_fe, one async FIFO into clk_core, the tick
// counter, two identical stream chains with their notches and the register
// window.
// Both streams share each FIFO entry, so they share one tick.
module mgn_fe (
    input  wire         clk_fe,
    input  wire         fe_rst_n,
    input  wire         clk_core,
    input  wire         core_rst_n,
    input  wire [  3:0] fe_a_i,
    input  wire [  3:0] fe_a_q,
    input  wire [  1:0] fe_a_mode,
    input  wire         fe_a_valid,
    input  wire [  3:0] fe_b_i,
    input  wire [  3:0] fe_b_q,
    input  wire [  1:0] fe_b_mode,
    input  wire         fe_b_valid,
    input  wire         ctl_rb_req,
    input  wire         ctl_rb_write,
    input  wire [ 11:0] ctl_rb_addr,
    input  wire [ 31:0] ctl_rb_wdata,
    output wire         fe_rb_ack,
    output wire [ 31:0] fe_rb_rdata,
    output wire         fe_rb_err,
    output wire         fe_a_out_valid,
    output wire [  7:0] fe_a_out_i,
    output wire [  7:0] fe_a_out_q,
    output wire [ 47:0] fe_a_out_tick,
    output wire         fe_a_out_gap,
    output wire [  1:0] fe_a_rate,
    output wire [  1:0] fe_a_band,
    output wire         fe_b_out_valid,
    output wire [  7:0] fe_b_out_i,
    output wire [  7:0] fe_b_out_q,
    output wire [ 47:0] fe_b_out_tick,
    output wire         fe_b_out_gap,
    output wire [  1:0] fe_b_rate,
    output wire [  1:0] fe_b_band,
    output wire         fe_a_tap_valid,
    output wire [  7:0] fe_a_tap_i,
    output wire [  7:0] fe_a_tap_q,
    output wire [ 47:0] fe_a_tap_tick,
    output wire         fe_a_tap_gap,
    output wire         fe_a_tap_flush,
    output wire         fe_b_tap_valid,
    output wire [  7:0] fe_b_tap_i,
    output wire [  7:0] fe_b_tap_q,
    output wire [ 47:0] fe_b_tap_tick,
    output wire         fe_b_tap_gap,
    output wire         fe_b_tap_flush,
    input  wire [  7:0] icm_notch_engage,
    input  wire [  7:0] icm_notch_seed,
    input  wire [255:0] icm_tone_freq,
    input  wire [  1:0] icm_notch_freeze,
    input  wire [  3:0] icm_notch_shift,
    input  wire [  4:0] icm_notch_step,
    output wire [255:0] fe_notch_freq,
    output wire [ 47:0] fe_tick,
    output wire         fe_evt_gap_a,
    output wire         fe_evt_gap_b,
    output wire         fe_evt_ovf,
    output wire         fe_evt_hist
);

  `include "mgn_defs.vh"

  // FIFO entry: both samples, the drop count, the drop count mod 10 and the fresh flag
  localparam integer SAMPLE_W = 1 + MGN_MODE_W + 2 * MGN_RAW_W;
  localparam integer ENTRY_BITS = 2 * SAMPLE_W + MGN_TICK_W + 4 + 1;

  localparam integer FIFO_ADDR_W = 3;

  // capture and clock crossing
  wire                  cap_fifo_rst_n;
  wire                  cap_fifo_valid;
  wire                  cap_fifo_ready;
  wire [ENTRY_BITS-1:0] cap_fifo_data;
  wire                  core_fifo_valid;
  wire [ENTRY_BITS-1:0] core_fifo_data;

  mgn_fe_capture #(
      .ENTRY_W(ENTRY_BITS)
  ) u_capture (
      .clk_fe        (clk_fe),
      .fe_rst_n      (fe_rst_n),
      .core_rst_n    (core_rst_n),
      .fe_a_i        (fe_a_i),
      .fe_a_q        (fe_a_q),
      .fe_a_mode     (fe_a_mode),
      .fe_a_valid    (fe_a_valid),
      .fe_b_i        (fe_b_i),
      .fe_b_q        (fe_b_q),
      .fe_b_mode     (fe_b_mode),
      .fe_b_valid    (fe_b_valid),
      .cap_fifo_rst_n(cap_fifo_rst_n),
      .cap_fifo_valid(cap_fifo_valid),
      .cap_fifo_ready(cap_fifo_ready),
      .cap_fifo_data (cap_fifo_data)
  );

  mgn_fifo_async #(
      .WIDTH (ENTRY_BITS),
      .ADDR_W(FIFO_ADDR_W)
  ) u_fifo (
      .wr_clk  (clk_fe),
      .wr_rst_n(cap_fifo_rst_n),
      .wr_valid(cap_fifo_valid),
      .wr_ready(cap_fifo_ready),
      .wr_data (cap_fifo_data),
      .rd_clk  (clk_core),
      .rd_rst_n(core_rst_n),
      .rd_valid(core_fifo_valid),
      .rd_ready(1'b1),
      .rd_data (core_fifo_data)
  );

  // tick
  wire                  entry_valid;
  wire                  entry_gap;
  wire                  entry_fresh;
  wire [MGN_TICK_W-1:0] entry_tick;
  wire [           3:0] entry_phase;
  wire [  SAMPLE_W-1:0] entry_a;
  wire [  SAMPLE_W-1:0] entry_b;
  wire [MGN_TICK_W-1:0] entry_drops;
  wire                  entry_overflow;

  mgn_fe_tick #(
      .ENTRY_W(ENTRY_BITS)
  ) u_tick (
      .clk_core      (clk_core),
      .core_rst_n    (core_rst_n),
      .fifo_valid    (core_fifo_valid),
      .fifo_data     (core_fifo_data),
      .entry_valid   (entry_valid),
      .entry_gap     (entry_gap),
      .entry_fresh   (entry_fresh),
      .entry_tick    (entry_tick),
      .entry_phase   (entry_phase),
      .entry_a       (entry_a),
      .entry_b       (entry_b),
      .entry_drops   (entry_drops),
      .entry_overflow(entry_overflow)
  );

  assign fe_tick    = entry_tick;
  assign fe_evt_ovf = entry_overflow;

  // settings
  wire         a_enable;
  wire [ 31:0] a_if_freq;
  wire [  3:0] a_dc_shift;
  wire [ 19:0] a_hist_window;
  wire         a_restart;
  wire         a_flush;
  wire         a_dc_clear;
  wire         a_hist_restart;
  wire         a_hist_release;
  wire         b_enable;
  wire [ 31:0] b_if_freq;
  wire [  3:0] b_dc_shift;
  wire [ 19:0] b_hist_window;
  wire         b_restart;
  wire         b_flush;
  wire         b_dc_clear;
  wire         b_hist_restart;
  wire         b_hist_release;

  // stream status
  wire         a_miss;
  wire [ 21:0] a_dc_i;
  wire [ 21:0] a_dc_q;
  wire         a_hist_held;
  wire         a_hist_done;
  wire [639:0] a_hist_readout;
  wire [ 19:0] a_hist_fill;
  wire         b_miss;
  wire [ 21:0] b_dc_i;
  wire [ 21:0] b_dc_q;
  wire         b_hist_held;
  wire         b_hist_done;
  wire [639:0] b_hist_readout;
  wire [ 19:0] b_hist_fill;

  mgn_fe_stream u_stream_a (
      .clk         (clk_core),
      .rst_n       (core_rst_n),
      .entry_valid (entry_valid),
      .entry_gap   (entry_gap),
      .entry_fresh (entry_fresh),
      .entry_tick  (entry_tick),
      .entry_phase (entry_phase),
      .entry_sample(entry_a),
      .cfg_enable  (a_enable),
      .cfg_rate    (fe_a_rate),
      .cfg_if_freq (a_if_freq),
      .cfg_dc_shift(a_dc_shift),
      .cfg_dc_clear(a_dc_clear),
      .cfg_restart (a_restart),
      .cfg_flush   (a_flush),
      .hist_window (a_hist_window),
      .hist_restart(a_hist_restart),
      .hist_release(a_hist_release),
      .out_valid   (fe_a_tap_valid),
      .out_i       (fe_a_tap_i),
      .out_q       (fe_a_tap_q),
      .out_tick    (fe_a_tap_tick),
      .out_gap     (fe_a_tap_gap),
      .out_flush   (fe_a_tap_flush),
      .miss        (a_miss),
      .dc_i        (a_dc_i),
      .dc_q        (a_dc_q),
      .hist_held   (a_hist_held),
      .hist_done   (a_hist_done),
      .hist_readout(a_hist_readout),
      .hist_fill   (a_hist_fill)
  );

  mgn_fe_stream u_stream_b (
      .clk         (clk_core),
      .rst_n       (core_rst_n),
      .entry_valid (entry_valid),
      .entry_gap   (entry_gap),
      .entry_fresh (entry_fresh),
      .entry_tick  (entry_tick),
      .entry_phase (entry_phase),
      .entry_sample(entry_b),
      .cfg_enable  (b_enable),
      .cfg_rate    (fe_b_rate),
      .cfg_if_freq (b_if_freq),
      .cfg_dc_shift(b_dc_shift),
      .cfg_dc_clear(b_dc_clear),
      .cfg_restart (b_restart),
      .cfg_flush   (b_flush),
      .hist_window (b_hist_window),
      .hist_restart(b_hist_restart),
      .hist_release(b_hist_release),
      .out_valid   (fe_b_tap_valid),
      .out_i       (fe_b_tap_i),
      .out_q       (fe_b_tap_q),
      .out_tick    (fe_b_tap_tick),
      .out_gap     (fe_b_tap_gap),
      .out_flush   (fe_b_tap_flush),
      .miss        (b_miss),
      .dc_i        (b_dc_i),
      .dc_q        (b_dc_q),
      .hist_held   (b_hist_held),
      .hist_done   (b_hist_done),
      .hist_readout(b_hist_readout),
      .hist_fill   (b_hist_fill)
  );

  // notches
  mgn_fe_chain u_chain_a (
      .clk            (clk_core),
      .rst_n          (core_rst_n),
      .flush          (a_restart),
      .tap_valid      (fe_a_tap_valid),
      .tap_i          (fe_a_tap_i),
      .tap_q          (fe_a_tap_q),
      .tap_tick       (fe_a_tap_tick),
      .tap_gap        (fe_a_tap_gap),
      .notch_engage   (icm_notch_engage[3:0]),
      .notch_seed     (icm_notch_seed[3:0]),
      .notch_seed_freq(icm_tone_freq[127:0]),
      .notch_freeze   (icm_notch_freeze[0]),
      .notch_shift    (icm_notch_shift),
      .notch_step     (icm_notch_step),
      .notch_freq     (fe_notch_freq[127:0]),
      .out_valid      (fe_a_out_valid),
      .out_i          (fe_a_out_i),
      .out_q          (fe_a_out_q),
      .out_tick       (fe_a_out_tick),
      .out_gap        (fe_a_out_gap)
  );

  mgn_fe_chain u_chain_b (
      .clk            (clk_core),
      .rst_n          (core_rst_n),
      .flush          (b_restart),
      .tap_valid      (fe_b_tap_valid),
      .tap_i          (fe_b_tap_i),
      .tap_q          (fe_b_tap_q),
      .tap_tick       (fe_b_tap_tick),
      .tap_gap        (fe_b_tap_gap),
      .notch_engage   (icm_notch_engage[7:4]),
      .notch_seed     (icm_notch_seed[7:4]),
      .notch_seed_freq(icm_tone_freq[255:128]),
      .notch_freeze   (icm_notch_freeze[1]),
      .notch_shift    (icm_notch_shift),
      .notch_step     (icm_notch_step),
      .notch_freq     (fe_notch_freq[255:128]),
      .out_valid      (fe_b_out_valid),
      .out_i          (fe_b_out_i),
      .out_q          (fe_b_out_q),
      .out_tick       (fe_b_out_tick),
      .out_gap        (fe_b_out_gap)
  );

  assign fe_evt_gap_a = fe_a_out_valid && fe_a_out_gap;
  assign fe_evt_gap_b = fe_b_out_valid && fe_b_out_gap;
  assign fe_evt_hist  = a_hist_done || b_hist_done;

  // registers
  mgn_fe_regs u_regs (
      .clk           (clk_core),
      .rst_n         (core_rst_n),
      .ctl_rb_req    (ctl_rb_req),
      .ctl_rb_write  (ctl_rb_write),
      .ctl_rb_addr   (ctl_rb_addr),
      .ctl_rb_wdata  (ctl_rb_wdata),
      .fe_rb_ack     (fe_rb_ack),
      .fe_rb_rdata   (fe_rb_rdata),
      .fe_rb_err     (fe_rb_err),
      .tick          (entry_tick),
      .overflow      (entry_overflow),
      .drops         (entry_drops),
      .a_out_valid   (fe_a_out_valid),
      .a_out_gap     (fe_a_out_gap),
      .a_miss        (a_miss),
      .a_dc_i        (a_dc_i),
      .a_dc_q        (a_dc_q),
      .a_hist_held   (a_hist_held),
      .a_hist_readout(a_hist_readout),
      .a_hist_fill   (a_hist_fill),
      .b_out_valid   (fe_b_out_valid),
      .b_out_gap     (fe_b_out_gap),
      .b_miss        (b_miss),
      .b_dc_i        (b_dc_i),
      .b_dc_q        (b_dc_q),
      .b_hist_held   (b_hist_held),
      .b_hist_readout(b_hist_readout),
      .b_hist_fill   (b_hist_fill),
      .a_enable      (a_enable),
      .a_rate        (fe_a_rate),
      .a_band        (fe_a_band),
      .a_if_freq     (a_if_freq),
      .a_dc_shift    (a_dc_shift),
      .a_hist_window (a_hist_window),
      .a_restart     (a_restart),
      .a_flush       (a_flush),
      .a_dc_clear    (a_dc_clear),
      .a_hist_restart(a_hist_restart),
      .a_hist_release(a_hist_release),
      .b_enable      (b_enable),
      .b_rate        (fe_b_rate),
      .b_band        (fe_b_band),
      .b_if_freq     (b_if_freq),
      .b_dc_shift    (b_dc_shift),
      .b_hist_window (b_hist_window),
      .b_restart     (b_restart),
      .b_flush       (b_flush),
      .b_dc_clear    (b_dc_clear),
      .b_hist_restart(b_hist_restart),
      .b_hist_release(b_hist_release)
  );

endmodule
