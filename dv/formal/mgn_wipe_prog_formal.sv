// Abort bound of mgn_wipe against a free environment
`ifndef WIPE_ABORT_BOUND
`define WIPE_ABORT_BOUND 8
`endif

module mgn_wipe_prog_formal (
    `include "mgn_unit_formal_ports.svh"
    input wire       snap_rd0_valid,
    input wire [1:0] snap_rd0_i,
    input wire [1:0] snap_rd0_q,
    input wire       snap_rd0_last,
    input wire [1:0] snap_rd0_err,
    input wire       cgen_acq_ready,
    input wire       cgen_acq_chip,
    input wire       cgen_acq_slot,
    input wire       fft_blk_take
);

  wire        wipe_rb_ack;
  wire [31:0] wipe_rb_rdata;
  wire        wipe_rb_err;
  wire        wipe_idle;
  wire [ 1:0] wipe_job_err;
  wire        wipe_rd_req;
  wire [47:0] wipe_rd_tick;
  wire [23:0] wipe_rd_len;
  wire        wipe_rd_cancel;
  wire        wipe_rd_ready;
  wire        wipe_gen_load;
  wire [19:0] wipe_gen_chip;
  wire        wipe_gen_step;
  wire        wipe_gen_mark;
  wire        wipe_gen_restore;
  wire        wipe_blk_ready;
  wire [ 1:0] wipe_blk_kind;
  wire [10:0] wipe_blk_pass;
  wire [ 6:0] wipe_blk_plane;
  wire [ 2:0] wipe_blk_sub;
  wire [ 6:0] wipe_blk_bin;
  wire [ 7:0] wipe_blk_seg;
  wire [ 7:0] wipe_blk_row;
  wire        wipe_blk_last_pass;
  wire        wipe_blk_last;
  wire [ 5:0] wipe_blk_exp;
  wire        wipe_out_valid;
  wire [15:0] wipe_out_re;
  wire [15:0] wipe_out_im;

  mgn_wipe u_unit (.*);

  mgn_job_formal #(
      .ABORT_BOUND(`WIPE_ABORT_BOUND)
  ) u_job (
      .*,
      .unit_idle   (wipe_idle),
      .aborting    (),
      .abort_cycles()
  );

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      // FIFO levels, which induction does not see on its own
      inv_update_queue : assert (u_unit.u_fill.u_update.u_queue.fifo_count_q <= 4'd8);
    end
  end

endmodule
