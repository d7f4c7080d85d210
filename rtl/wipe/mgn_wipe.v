// Acquisition carrier wipe unit.
// The setup computes each block's window and NCO start values, the fill side
// writes the code block and then the wiped, resampled and folded data blocks
// into one half of the block store, and the correlation engine reads a
// finished half, normalized, while the other half fills.
module mgn_wipe (
    input wire clk_core,
    input wire core_rst_n,

    // register bus
    input  wire        ctl_rb_req,
    input  wire        ctl_rb_write,
    input  wire [11:0] ctl_rb_addr,
    input  wire [31:0] ctl_rb_wdata,
    output wire        wipe_rb_ack,
    output wire [31:0] wipe_rb_rdata,
    output wire        wipe_rb_err,

    // job broadcast
    input  wire          ctl_job_start,
    input  wire [1023:0] ctl_job_desc,
    input  wire          ctl_job_abort,
    output wire          wipe_idle,
    output wire [   1:0] wipe_job_err,

    // snapshot reader 0
    output wire        wipe_rd_req,
    output wire [47:0] wipe_rd_tick,
    output wire [23:0] wipe_rd_len,
    output wire        wipe_rd_cancel,
    input  wire        snap_rd0_valid,
    output wire        wipe_rd_ready,
    input  wire [ 1:0] snap_rd0_i,
    input  wire [ 1:0] snap_rd0_q,
    input  wire        snap_rd0_last,
    input  wire [ 1:0] snap_rd0_err,

    // acquisition code generator
    output wire        wipe_gen_load,
    output wire [19:0] wipe_gen_chip,
    output wire        wipe_gen_step,
    output wire        wipe_gen_mark,
    output wire        wipe_gen_restore,
    input  wire        cgen_acq_ready,
    input  wire        cgen_acq_chip,
    input  wire        cgen_acq_slot,

    // blocks to the correlation engine
    output wire        wipe_blk_ready,
    output wire [ 1:0] wipe_blk_kind,
    output wire [10:0] wipe_blk_pass,
    output wire [ 6:0] wipe_blk_plane,
    output wire [ 2:0] wipe_blk_sub,
    output wire [ 6:0] wipe_blk_bin,
    output wire [ 7:0] wipe_blk_seg,
    output wire [ 7:0] wipe_blk_row,
    output wire        wipe_blk_last_pass,
    output wire        wipe_blk_last,
    output wire [ 5:0] wipe_blk_exp,
    input  wire        fft_blk_take,
    output wire        wipe_out_valid,
    output wire [15:0] wipe_out_re,
    output wire [15:0] wipe_out_im
);

  `include "mgn_defs.vh"

  localparam [1:0] HALF_FREE = 2'd0;
  localparam [1:0] HALF_FILL = 2'd1;
  localparam [1:0] HALF_FULL = 2'd2;
  localparam [1:0] HALF_READ = 2'd3;
  localparam [1:0] KIND_CODE = 2'd0;
  localparam [MGN_EXP_W-1:0] CODE_BLOCK_EXP = -6'sd14;

  // half state and the tags of the block it holds
  reg  [            1:0] half_state_q     [0:1];
  reg  [            1:0] half_kind_q      [0:1];
  reg  [ MGN_PASS_W-1:0] half_pass_q      [0:1];
  reg  [MGN_PLANE_W-1:0] half_plane_q     [0:1];
  reg  [            2:0] half_sub_q       [0:1];
  reg                    half_last_pass_q [0:1];
  reg                    half_last_q      [0:1];
  reg  [            3:0] half_shift_q     [0:1];
  reg                    half_halve_q     [0:1];
  reg  [            6:0] half_bin_q       [0:1];
  reg  [            7:0] half_seg_q       [0:1];
  reg  [            7:0] half_row_q       [0:1];
  reg                    half_short_q     [0:1];
  reg                    read_short_q;
  wire                   read_short;
  reg                    fill_half_q;
  reg                    read_half_q;
  reg                    reading_half_q;

  reg  [            1:0] job_err_q;
  reg                    rd_cancel_q;
  reg  [           31:0] blocks_filled_q;
  reg  [           31:0] blocks_taken_q;
  reg  [           31:0] sat_count_q;
  reg  [            1:0] last_err_q;
  reg  [  MGN_EXP_W-1:0] last_exp_q;

  wire                   reader_error;
  wire                   job_drop;
  wire                   setup_idle;
  wire [            3:0] cfg_log2n;
  wire [           17:0] cfg_point_limit;
  wire                   cfg_segment;
  wire [            1:0] cfg_slot_keep;
  wire [            3:0] cfg_boc_k;
  wire                   cfg_boc_cos;
  wire                   prm_code_load;
  wire                   prm_code_restore;
  wire                   prm_code_mark;
  wire [           31:0] prm_point_rate;
  wire                   prm_code;
  wire [            6:0] prm_bin;
  wire [            7:0] prm_seg;
  wire [            7:0] prm_row;
  wire [            6:0] fill_bin;
  wire [            7:0] fill_seg;
  wire [            7:0] fill_row;
  wire [           31:0] cfg_carr_rate;
  wire [           31:0] cfg_chip_rate;
  wire [           19:0] cfg_code_phase;

  wire                   prm_valid;
  wire                   prm_take;
  wire [ MGN_TICK_W-1:0] prm_tick;
  wire [           23:0] prm_len;
  wire [           47:0] prm_phase;
  wire [           47:0] prm_freq;
  wire [           31:0] prm_phi;
  wire [ MGN_PASS_W-1:0] prm_pass;
  wire [MGN_PLANE_W-1:0] prm_plane;
  wire [            2:0] prm_sub;
  wire                   prm_last_pass;
  wire                   prm_last;

  wire                   half_free;
  wire                   fill_start;
  wire                   fill_done;
  wire                   fill_busy;
  wire [            1:0] fill_kind;
  wire [ MGN_PASS_W-1:0] fill_pass;
  wire [MGN_PLANE_W-1:0] fill_plane;
  wire [            2:0] fill_sub;
  wire                   fill_last_pass;
  wire                   fill_last;
  wire [           14:0] fill_magnitude;
  wire [            2:0] fill_sat_inc;
  wire                   fill_window_open;
  wire [            1:0] fill_ram_en;
  wire [            1:0] fill_ram_we;
  wire [           10:0] fill_ram_addr_0;
  wire [           10:0] fill_ram_addr_1;
  wire [           63:0] fill_ram_wdata;
  wire [           63:0] fill_ram_rdata_0;
  wire [           63:0] fill_ram_rdata_1;
  wire [           47:0] nco_phase;
  wire [           47:0] nco_freq;

  wire                   take;
  wire                   read_active;
  wire                   read_done;
  reg  [            3:0] fill_shift;
  wire                   fill_halve;
  wire [            1:0] full_count;
  wire [            9:0] reg_status;

  // A reader error ends the job, but a read-out already under way runs to its end.
  assign reader_error = (snap_rd0_err != 2'd0) && fill_window_open;
  assign job_drop = ctl_job_abort || reader_error;

  mgn_wipe_setup u_setup (
      .clk             (clk_core),
      .rst_n           (core_rst_n),
      .setup_clear     (job_drop),
      .ctl_job_start   (ctl_job_start),
      .ctl_job_desc    (ctl_job_desc),
      .setup_idle      (setup_idle),
      .cfg_log2n       (cfg_log2n),
      .cfg_point_limit (cfg_point_limit),
      .cfg_carr_rate   (cfg_carr_rate),
      .cfg_chip_rate   (cfg_chip_rate),
      .cfg_code_phase  (cfg_code_phase),
      .cfg_segment     (cfg_segment),
      .cfg_slot_keep   (cfg_slot_keep),
      .cfg_boc_k       (cfg_boc_k),
      .cfg_boc_cos     (cfg_boc_cos),
      .prm_valid       (prm_valid),
      .prm_take        (prm_take),
      .prm_tick        (prm_tick),
      .prm_len         (prm_len),
      .prm_phase       (prm_phase),
      .prm_freq        (prm_freq),
      .prm_phi         (prm_phi),
      .prm_point_rate  (prm_point_rate),
      .prm_code        (prm_code),
      .prm_code_load   (prm_code_load),
      .prm_code_restore(prm_code_restore),
      .prm_code_mark   (prm_code_mark),
      .prm_bin         (prm_bin),
      .prm_seg         (prm_seg),
      .prm_row         (prm_row),
      .prm_pass        (prm_pass),
      .prm_plane       (prm_plane),
      .prm_sub         (prm_sub),
      .prm_last_pass   (prm_last_pass),
      .prm_last        (prm_last)
  );

  mgn_wipe_fill u_fill (
      .clk             (clk_core),
      .rst_n           (core_rst_n),
      .fill_clear      (job_drop),
      .ctl_job_start   (ctl_job_start),
      .ctl_job_segment (ctl_job_desc[MGN_DW_CTRL*32+MGN_CTRL_SEGMENT]),
      .cfg_log2n       (cfg_log2n),
      .cfg_point_limit (cfg_point_limit),
      .cfg_segment     (cfg_segment),
      .cfg_slot_keep   (cfg_slot_keep),
      .cfg_boc_k       (cfg_boc_k),
      .cfg_boc_cos     (cfg_boc_cos),
      .cfg_carr_rate   (cfg_carr_rate),
      .cfg_chip_rate   (cfg_chip_rate),
      .cfg_code_phase  (cfg_code_phase),
      .prm_valid       (prm_valid),
      .prm_take        (prm_take),
      .prm_tick        (prm_tick),
      .prm_len         (prm_len),
      .prm_phase       (prm_phase),
      .prm_freq        (prm_freq),
      .prm_phi         (prm_phi),
      .prm_pass        (prm_pass),
      .prm_plane       (prm_plane),
      .prm_sub         (prm_sub),
      .prm_last_pass   (prm_last_pass),
      .prm_last        (prm_last),
      .prm_point_rate  (prm_point_rate),
      .prm_code        (prm_code),
      .prm_code_load   (prm_code_load),
      .prm_code_restore(prm_code_restore),
      .prm_code_mark   (prm_code_mark),
      .prm_bin         (prm_bin),
      .prm_seg         (prm_seg),
      .prm_row         (prm_row),
      .half_free       (half_free),
      .fill_start      (fill_start),
      .fill_done       (fill_done),
      .fill_busy       (fill_busy),
      .fill_kind       (fill_kind),
      .fill_pass       (fill_pass),
      .fill_plane      (fill_plane),
      .fill_sub        (fill_sub),
      .fill_last_pass  (fill_last_pass),
      .fill_last       (fill_last),
      .fill_bin        (fill_bin),
      .fill_seg        (fill_seg),
      .fill_row        (fill_row),
      .fill_magnitude  (fill_magnitude),
      .fill_sat_inc    (fill_sat_inc),
      .wipe_rd_req     (wipe_rd_req),
      .wipe_rd_tick    (wipe_rd_tick),
      .wipe_rd_len     (wipe_rd_len),
      .wipe_rd_ready   (wipe_rd_ready),
      .snap_rd0_valid  (snap_rd0_valid),
      .snap_rd0_i      (snap_rd0_i),
      .snap_rd0_q      (snap_rd0_q),
      .snap_rd0_last   (snap_rd0_last),
      .fill_window_open(fill_window_open),
      .wipe_gen_load   (wipe_gen_load),
      .wipe_gen_chip   (wipe_gen_chip),
      .wipe_gen_step   (wipe_gen_step),
      .wipe_gen_mark   (wipe_gen_mark),
      .wipe_gen_restore(wipe_gen_restore),
      .cgen_acq_ready  (cgen_acq_ready),
      .cgen_acq_chip   (cgen_acq_chip),
      .cgen_acq_slot   (cgen_acq_slot),
      .ram_en          (fill_ram_en),
      .ram_we          (fill_ram_we),
      .ram_addr_0      (fill_ram_addr_0),
      .ram_addr_1      (fill_ram_addr_1),
      .ram_wdata       (fill_ram_wdata),
      .ram_rdata_0     (fill_ram_rdata_0),
      .ram_rdata_1     (fill_ram_rdata_1),
      .nco_phase       (nco_phase),
      .nco_freq        (nco_freq)
  );

  // Normalization puts the leading one of the block maximum in bit 13, so a
  // sample with both parts near full scale still has a magnitude below 2^15
  // and cannot clip in a twiddle rotation. A block whose maximum reaches bit
  // 14 is halved with rounding. The code block is left as it is.
  assign fill_halve = fill_magnitude[14] && (fill_kind != KIND_CODE);

  always @(*) begin
    fill_shift = 4'd0;
    casez (fill_magnitude[13:0])
      14'b1?????????????: fill_shift = 4'd0;
      14'b01????????????: fill_shift = 4'd1;
      14'b001???????????: fill_shift = 4'd2;
      14'b0001??????????: fill_shift = 4'd3;
      14'b00001?????????: fill_shift = 4'd4;
      14'b000001????????: fill_shift = 4'd5;
      14'b0000001???????: fill_shift = 4'd6;
      14'b00000001??????: fill_shift = 4'd7;
      14'b000000001?????: fill_shift = 4'd8;
      14'b0000000001????: fill_shift = 4'd9;
      14'b00000000001???: fill_shift = 4'd10;
      14'b000000000001??: fill_shift = 4'd11;
      14'b0000000000001?: fill_shift = 4'd12;
      14'b00000000000001: fill_shift = 4'd13;
      default:            fill_shift = 4'd0;
    endcase
    if (fill_magnitude[14] || (fill_kind == KIND_CODE)) begin
      fill_shift = 4'd0;
    end
  end

  // halves
  assign half_free = (half_state_q[fill_half_q] == HALF_FREE);
  assign take = fft_blk_take && wipe_blk_ready;

  integer half;
  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (half = 0; half < 2; half = half + 1) begin
        half_state_q[half] <= HALF_FREE;
      end
      fill_half_q    <= 1'b0;
      read_half_q    <= 1'b0;
      reading_half_q <= 1'b0;
    end else if (ctl_job_abort || ctl_job_start) begin
      for (half = 0; half < 2; half = half + 1) begin
        half_state_q[half] <= HALF_FREE;
      end
      fill_half_q <= 1'b0;
      read_half_q <= 1'b0;
    end else begin
      if (fill_start) begin
        half_state_q[fill_half_q] <= HALF_FILL;
      end
      if (fill_done) begin
        half_state_q[fill_half_q] <= HALF_FULL;
        fill_half_q <= !fill_half_q;
      end
      if (take) begin
        half_state_q[read_half_q] <= HALF_READ;
        reading_half_q <= read_half_q;
        read_half_q <= !read_half_q;
      end
      if (read_done) begin
        half_state_q[reading_half_q] <= HALF_FREE;
      end

      // a reader error drops every half that is not being read
      if (reader_error) begin
        for (half = 0; half < 2; half = half + 1) begin
          if (half_state_q[half] != HALF_READ && !(take && half[0] == read_half_q)) begin
            half_state_q[half] <= HALF_FREE;
          end
        end
      end
    end
  end

  always @(posedge clk_core) begin
    if (fill_done) begin
      half_kind_q[fill_half_q]      <= fill_kind;
      half_pass_q[fill_half_q]      <= fill_pass;
      half_plane_q[fill_half_q]     <= fill_plane;
      half_sub_q[fill_half_q]       <= fill_sub;
      half_last_pass_q[fill_half_q] <= fill_last_pass;
      half_last_q[fill_half_q]      <= fill_last;
      half_shift_q[fill_half_q]     <= fill_shift;
      half_halve_q[fill_half_q]     <= fill_halve;
      half_bin_q[fill_half_q]       <= fill_bin;
      half_seg_q[fill_half_q]       <= fill_seg;
      half_row_q[fill_half_q]       <= fill_row;
      half_short_q[fill_half_q]     <= cfg_segment && (fill_kind == KIND_CODE);
    end
    if (take) begin
      read_short_q <= half_short_q[read_half_q];
    end
  end

  // a code block of a segmented job is read out as its N/2 code points
  assign read_short = take ? half_short_q[read_half_q] : read_short_q;

  mgn_wipe_store u_store (
      .clk           (clk_core),
      .rst_n         (core_rst_n),
      .store_clear   (ctl_job_abort),
      .cfg_log2n     (cfg_log2n),
      .read_short    (read_short),
      .fill_half     (fill_half_q),
      .fill_en       (fill_ram_en),
      .fill_we       (fill_ram_we),
      .fill_addr_0   (fill_ram_addr_0),
      .fill_addr_1   (fill_ram_addr_1),
      .fill_wdata    (fill_ram_wdata),
      .fill_rdata_0  (fill_ram_rdata_0),
      .fill_rdata_1  (fill_ram_rdata_1),
      .read_start    (take),
      .read_half     (read_half_q),
      .read_shift    (half_shift_q[read_half_q]),
      .read_halve    (half_halve_q[read_half_q]),
      .read_active   (read_active),
      .read_done     (read_done),
      .wipe_out_valid(wipe_out_valid),
      .wipe_out_re   (wipe_out_re),
      .wipe_out_im   (wipe_out_im)
  );

  // error pulse, cancel and counters
  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      job_err_q       <= 2'd0;
      rd_cancel_q     <= 1'b0;
      blocks_filled_q <= 32'd0;
      blocks_taken_q  <= 32'd0;
      sat_count_q     <= 32'd0;
      last_err_q      <= 2'd0;
      last_exp_q      <= {MGN_EXP_W{1'b0}};
    end else begin
      job_err_q   <= (reader_error && !ctl_job_abort) ? snap_rd0_err : 2'd0;
      rd_cancel_q <= ctl_job_abort && fill_window_open;
      if (ctl_job_start) begin
        blocks_filled_q <= 32'd0;
        blocks_taken_q  <= 32'd0;
        sat_count_q     <= 32'd0;
        last_err_q      <= 2'd0;
      end else begin
        if (fill_done) begin
          blocks_filled_q <= blocks_filled_q + 32'd1;
          last_exp_q      <= fill_halve ? 6'sd1 : -{2'd0, fill_shift};
        end
        if (take) begin
          blocks_taken_q <= blocks_taken_q + 32'd1;
        end
        sat_count_q <= sat_count_q + {29'd0, fill_sat_inc};
        if (reader_error) begin
          last_err_q <= snap_rd0_err;
        end
      end
    end
  end

  // outputs
  assign wipe_blk_ready = (half_state_q[read_half_q] == HALF_FULL) && !read_active;
  assign wipe_blk_kind = half_kind_q[read_half_q];
  assign wipe_blk_pass = half_pass_q[read_half_q];
  assign wipe_blk_plane = half_plane_q[read_half_q];
  assign wipe_blk_sub = half_sub_q[read_half_q];
  assign wipe_blk_last_pass = half_last_pass_q[read_half_q];
  assign wipe_blk_last = half_last_q[read_half_q];
  assign wipe_blk_bin = half_bin_q[read_half_q];
  assign wipe_blk_seg = half_seg_q[read_half_q];
  assign wipe_blk_row = half_row_q[read_half_q];
  // The replica stands for +-1 chips, so its exponent is fixed at -14 and
  // the code spectrum keeps the output exponents well inside their range.
  assign wipe_blk_exp = (half_kind_q[read_half_q] == KIND_CODE) ? CODE_BLOCK_EXP :
      (half_halve_q[read_half_q] ? 6'sd1 : -{2'd0, half_shift_q[read_half_q]});
  assign wipe_job_err = job_err_q;
  assign wipe_rd_cancel = rd_cancel_q;
  assign wipe_idle = setup_idle && !fill_busy && !read_active && !rd_cancel_q &&
      (half_state_q[0] == HALF_FREE) && (half_state_q[1] == HALF_FREE);

  // registers
  assign full_count = {1'b0, half_state_q[0] == HALF_FULL} + {1'b0, half_state_q[1] == HALF_FULL};
  assign reg_status = {
    last_err_q, 2'd0, fill_window_open, read_active, full_count, fill_busy, !wipe_idle
  };

  mgn_wipe_regs u_regs (
      .clk              (clk_core),
      .rst_n            (core_rst_n),
      .ctl_rb_req       (ctl_rb_req),
      .ctl_rb_write     (ctl_rb_write),
      .ctl_rb_addr      (ctl_rb_addr),
      .wipe_rb_ack      (wipe_rb_ack),
      .wipe_rb_rdata    (wipe_rb_rdata),
      .wipe_rb_err      (wipe_rb_err),
      .reg_status       (reg_status),
      .reg_blocks_filled(blocks_filled_q),
      .reg_blocks_taken (blocks_taken_q),
      .reg_sat_count    (sat_count_q),
      .reg_nco_phase    (nco_phase),
      .reg_nco_freq     (nco_freq),
      .reg_fill_pos     ({fill_kind[0], 4'd0, fill_sub, 1'd0, fill_plane, 5'd0, fill_pass}),
      .reg_win_tick     (wipe_rd_tick),
      .reg_win_len      (wipe_rd_len),
      .reg_last_exp     (last_exp_q)
  );

endmodule
