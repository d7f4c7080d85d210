// Fill side of the wipe block store.
// Points enter one per cycle, either code chips or reader samples that the
// carrier NCO wipes and the resampler places on the N-point grid. Samples
// that hit the same store word are merged exactly, and each merged word is
// written (first period) or read, added with saturation and written back
// (later periods) through a short queue that absorbs the waits for RAM slots.
module mgn_wipe_fill (
    input wire clk,
    input wire rst_n,
    input wire fill_clear,
    input wire ctl_job_start,
    input wire ctl_job_segment,

    // job fields
    input wire [ 3:0] cfg_log2n,
    input wire [17:0] cfg_point_limit,
    input wire        cfg_segment,
    input wire [31:0] cfg_carr_rate,
    input wire [31:0] cfg_chip_rate,
    input wire [19:0] cfg_code_phase,
    input wire [ 1:0] cfg_slot_keep,
    input wire [ 3:0] cfg_boc_k,
    input wire        cfg_boc_cos,

    // next block from the setup
    input  wire        prm_valid,
    output wire        prm_take,
    input  wire [47:0] prm_tick,
    input  wire [23:0] prm_len,
    input  wire [47:0] prm_phase,
    input  wire [47:0] prm_freq,
    input  wire [31:0] prm_phi,
    input  wire [10:0] prm_pass,
    input  wire [ 6:0] prm_plane,
    input  wire [ 2:0] prm_sub,
    input  wire        prm_last_pass,
    input  wire        prm_last,
    input  wire [31:0] prm_point_rate,
    input  wire        prm_code,
    input  wire        prm_code_load,
    input  wire        prm_code_restore,
    input  wire        prm_code_mark,
    input  wire [ 6:0] prm_bin,
    input  wire [ 7:0] prm_seg,
    input  wire [ 7:0] prm_row,

    // store halves
    input  wire        half_free,
    output wire        fill_start,
    output wire        fill_done,
    output wire        fill_busy,
    output wire [ 1:0] fill_kind,
    output wire [10:0] fill_pass,
    output wire [ 6:0] fill_plane,
    output wire [ 2:0] fill_sub,
    output wire        fill_last_pass,
    output wire        fill_last,
    output wire [ 6:0] fill_bin,
    output wire [ 7:0] fill_seg,
    output wire [ 7:0] fill_row,
    output wire [14:0] fill_magnitude,
    output wire [ 2:0] fill_sat_inc,

    // snapshot reader 0
    output wire        wipe_rd_req,
    output wire [47:0] wipe_rd_tick,
    output wire [23:0] wipe_rd_len,
    output wire        wipe_rd_ready,
    input  wire        snap_rd0_valid,
    input  wire [ 1:0] snap_rd0_i,
    input  wire [ 1:0] snap_rd0_q,
    input  wire        snap_rd0_last,
    output wire        fill_window_open,

    // acquisition code generator
    output wire        wipe_gen_load,
    output wire [19:0] wipe_gen_chip,
    output wire        wipe_gen_step,
    output wire        wipe_gen_mark,
    output wire        wipe_gen_restore,
    input  wire        cgen_acq_ready,
    input  wire        cgen_acq_chip,
    input  wire        cgen_acq_slot,

    // store RAMs of the half being filled, even words on bank 0
    output wire [ 1:0] ram_en,
    output wire [ 1:0] ram_we,
    output wire [10:0] ram_addr_0,
    output wire [10:0] ram_addr_1,
    output wire [63:0] ram_wdata,
    input  wire [63:0] ram_rdata_0,
    input  wire [63:0] ram_rdata_1,

    // NCO readback
    output wire [47:0] nco_phase,
    output wire [47:0] nco_freq
);

  `include "mgn_defs.vh"
  `include "mgn_boc.vh"

  localparam [3:0] FL_IDLE = 4'd0;
  localparam [3:0] FL_CODE_HALF = 4'd1;
  localparam [3:0] FL_CODE_LOAD = 4'd2;
  localparam [3:0] FL_CODE_GAP = 4'd3;
  localparam [3:0] FL_CODE_SEEK = 4'd4;
  localparam [3:0] FL_CODE_RUN = 4'd5;
  localparam [3:0] FL_NEXT = 4'd6;
  localparam [3:0] FL_STREAM = 4'd7;
  localparam [3:0] FL_TAIL = 4'd8;
  localparam [3:0] FL_DRAIN = 4'd9;

  localparam [1:0] SLOT_SAMPLE = 2'd0;
  localparam [1:0] SLOT_CODE = 2'd1;
  localparam [1:0] SLOT_ZERO = 2'd2;
  localparam [1:0] SLOT_FLUSH = 2'd3;

  localparam integer KEY_W = 17;
  localparam integer WORD_W = 12;
  localparam integer QUEUE_ADDR_W = 3;
  localparam [QUEUE_ADDR_W:0] QUEUE_ROOM = 4'd6;
  localparam signed [15:0] CODE_AMPLITUDE = 16'sd16384;
  localparam [1:0] SLOT_KEEP_CM = 2'd1;
  localparam [1:0] SLOT_KEEP_CL = 2'd2;

  reg         [           3:0] fl_state_q;
  reg                          blk_code_q;
  reg         [          31:0] blk_point_rate_q;
  reg         [           6:0] blk_bin_q;
  reg         [           7:0] blk_seg_q;
  reg         [           7:0] blk_row_q;
  reg         [           4:0] pending_steps_q;
  reg         [          10:0] blk_pass_q;
  reg         [           6:0] blk_plane_q;
  reg         [           2:0] blk_sub_q;
  reg                          blk_last_pass_q;
  reg                          blk_last_q;
  reg                          window_open_q;
  reg                          rd_req_q;
  reg         [          47:0] rd_tick_q;
  reg         [          23:0] rd_len_q;
  reg                          gen_load_q;
  reg                          gen_restore_q;
  reg                          gen_mark_q;
  reg                          blk_mark_q;

  // NCO, point phase and code stepping
  reg         [          47:0] nco_phase_q;
  reg         [          47:0] nco_freq_q;
  reg         [          45:0] point_phase_q;
  reg                          beyond_q;
  reg         [          12:0] fill_ptr_q;
  reg         [          12:0] code_point_q;
  reg         [          27:0] chip_frac_q;
  reg         [           4:0] steps_left_q;

  // bookmark of the chip-rate fraction and the leading steps of the next point
  reg         [          27:0] book_frac_q;
  reg         [           4:0] book_steps_q;

  // stage 1: slot
  reg                          slot_valid_s1;
  reg         [           1:0] slot_kind_s1;
  reg         [     KEY_W-1:0] slot_key_s1;
  reg         [    WORD_W-1:0] slot_word_s1;
  reg                          slot_odd_s1;
  reg                          slot_first_s1;
  reg         [           1:0] slot_i_s1;
  reg         [           1:0] slot_q_s1;
  reg         [           7:0] slot_index_s1;
  reg                          slot_chip_s1;
  reg                          slot_drop_s1;
  reg                          slot_flip_s1;

  // stage 2: table values
  reg                          slot_valid_s2;
  reg         [           1:0] slot_kind_s2;
  reg         [     KEY_W-1:0] slot_key_s2;
  reg         [    WORD_W-1:0] slot_word_s2;
  reg                          slot_odd_s2;
  reg                          slot_first_s2;
  reg         [           1:0] slot_i_s2;
  reg         [           1:0] slot_q_s2;
  reg                          slot_chip_s2;
  reg                          slot_drop_s2;
  reg                          slot_flip_s2;
  reg signed  [           7:0] slot_cos_s2;
  reg signed  [           7:0] slot_sin_s2;

  // stage 3: wiped value
  reg                          slot_valid_s3;
  reg         [           1:0] slot_kind_s3;
  reg         [     KEY_W-1:0] slot_key_s3;
  reg         [    WORD_W-1:0] slot_word_s3;
  reg                          slot_odd_s3;
  reg                          slot_first_s3;
  reg signed  [          15:0] slot_re_s3;
  reg signed  [          15:0] slot_im_s3;



  reg                          fill_done_q;
  wire                         queue_in_ready;
  wire        [           3:0] queue_count;
  wire                         update_busy;
  wire        [          14:0] update_magnitude;
  wire        [           2:0] update_sat_inc;

  wire        [          13:0] n_points;
  wire        [          12:0] half_words;
  wire        [          17:0] next_point;
  wire                         next_beyond;
  wire                         next_period0;
  wire        [    WORD_W-1:0] next_word;
  wire                         ptr_open;
  wire                         zero_due;
  wire                         claim;
  wire                         room;
  wire        [QUEUE_ADDR_W:0] inflight;
  wire                         stream_go;
  wire                         accept;
  wire                         code_go;
  wire                         zero_go;
  wire                         flush_go;
  wire                         slot_go;
  wire                         code_point_last;
  wire        [          32:0] chip_sum;
  wire                         block_begin;
  wire                         pipe_empty;
  wire        [           7:0] subcarrier_phi;
  wire                         subcarrier_flip;

  wire        [           7:0] sin_index;
  wire signed [           7:0] cos_value;
  wire signed [           7:0] sin_value;
  wire signed [           2:0] sample_i;
  wire signed [           2:0] sample_q;
  wire signed [          15:0] wiped_re;
  wire signed [          15:0] wiped_im;
  wire signed [          15:0] slot_re;
  wire signed [          15:0] slot_im;


  // snapshot code to value: bit 1 sign, bit 0 magnitude 3 or 1
  function signed [2:0] snap_value(input [1:0] code);
    begin
      case (code)
        2'b00:   snap_value = 3'sd1;
        2'b01:   snap_value = 3'sd3;
        2'b10:   snap_value = -3'sd1;
        default: snap_value = -3'sd3;
      endcase
    end
  endfunction

  assign n_points = 14'd1 << cfg_log2n;
  assign half_words = n_points[13:1];

  // where the next point lands
  assign next_point = blk_code_q ? {5'd0, code_point_q} : point_phase_q[45:28];
  assign next_beyond = !blk_code_q && (beyond_q || (next_point >= cfg_point_limit));
  assign next_period0 = !next_beyond && (next_point < {4'd0, n_points});
  assign next_word = next_point[12:1] & half_words[11:0] - 12'd1;
  assign ptr_open = (fill_ptr_q < half_words);
  assign zero_due = ptr_open && (!next_period0 || ({1'b0, next_word} > fill_ptr_q));
  assign claim = next_period0 && ({1'b0, next_word} == fill_ptr_q);

  // The queue must take every word that the slots in flight can still push.
  assign inflight = {3'd0, slot_valid_s1} + {3'd0, slot_valid_s2} + {3'd0, slot_valid_s3};
  assign room = queue_in_ready && (queue_count + inflight <= QUEUE_ROOM);

  // slot sources
  assign stream_go = (fl_state_q == FL_STREAM) && room && !zero_due;
  assign accept = stream_go && snap_rd0_valid;
  // a code block of a segmented job holds N/2 points
  assign code_point_last = cfg_segment ? (code_point_q == half_words[12:0] - 13'd1) :
      (code_point_q == n_points[12:0] - 13'd1);
  assign code_go = (fl_state_q == FL_CODE_RUN) && room && (steps_left_q == 5'd0);
  assign zero_go = room && ptr_open &&
      (((fl_state_q == FL_STREAM) && zero_due) || (fl_state_q == FL_TAIL));
  assign flush_go = (fl_state_q == FL_TAIL) && room && !ptr_open;
  assign slot_go = (accept && !next_beyond) || code_go || zero_go || flush_go;
  assign chip_sum = {5'd0, chip_frac_q} + {1'b0, cfg_chip_rate};
  assign block_begin = (fl_state_q == FL_NEXT) && prm_valid && half_free;

  // subcarrier sign of the code point
  assign subcarrier_phi = chip_frac_q[27:20];
  assign subcarrier_flip = mgn_boc_negative(subcarrier_phi, cfg_boc_k, cfg_boc_cos);

  // block control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_state_q    <= FL_IDLE;
      blk_code_q    <= 1'b1;
      blk_last_q    <= 1'b0;
      window_open_q <= 1'b0;
      rd_req_q      <= 1'b0;
      gen_load_q    <= 1'b0;
      gen_restore_q <= 1'b0;
      gen_mark_q    <= 1'b0;
      blk_mark_q    <= 1'b0;
      fill_done_q   <= 1'b0;
      steps_left_q  <= 5'd0;
    end else if (fill_clear) begin
      fl_state_q    <= FL_IDLE;
      window_open_q <= 1'b0;
      rd_req_q      <= 1'b0;
      gen_load_q    <= 1'b0;
      gen_restore_q <= 1'b0;
      gen_mark_q    <= 1'b0;
      blk_mark_q    <= 1'b0;
      fill_done_q   <= 1'b0;
      steps_left_q  <= 5'd0;
    end else begin
      rd_req_q      <= 1'b0;
      gen_load_q    <= 1'b0;
      gen_restore_q <= 1'b0;
      gen_mark_q    <= 1'b0;
      fill_done_q   <= 1'b0;
      case (fl_state_q)
        FL_IDLE: begin
          blk_mark_q <= 1'b0;
          if (ctl_job_start && ctl_job_segment) begin
            fl_state_q <= FL_NEXT;
            blk_last_q <= 1'b0;
          end else if (ctl_job_start) begin
            fl_state_q <= FL_CODE_HALF;
            blk_code_q <= 1'b1;
            blk_last_q <= 1'b0;
          end
        end

        FL_CODE_HALF: begin
          if (half_free) begin
            gen_load_q <= 1'b1;
            fl_state_q <= FL_CODE_LOAD;
          end
        end

        FL_CODE_LOAD: fl_state_q <= FL_CODE_GAP;

        // cgen_acq_ready is not looked at in the cycle after the load
        FL_CODE_GAP: fl_state_q <= FL_CODE_SEEK;

        FL_CODE_SEEK: begin
          if (cgen_acq_ready) begin
            fl_state_q <= FL_CODE_RUN;
          end
        end

        FL_CODE_RUN: begin
          if (code_go) begin
            if (code_point_last) begin
              gen_mark_q <= blk_mark_q;
              fl_state_q <= FL_TAIL;
            end else if (chip_sum[32:28] != 5'd0) begin
              steps_left_q <= chip_sum[32:28] - 5'd1;
            end
          end else if (steps_left_q != 5'd0) begin
            steps_left_q <= steps_left_q - 5'd1;
          end
        end

        FL_NEXT: begin
          if (block_begin && prm_code) begin
            blk_code_q <= 1'b1;
            blk_last_q <= prm_last;
            blk_mark_q <= prm_code_mark;
            if (prm_code_load) begin
              gen_load_q <= 1'b1;
              fl_state_q <= FL_CODE_LOAD;
            end else if (prm_code_restore) begin
              gen_restore_q <= 1'b1;
              steps_left_q  <= book_steps_q;
              fl_state_q    <= FL_CODE_LOAD;
            end else begin
              // later segments and planes go on from where the generator stopped
              steps_left_q <= pending_steps_q;
              fl_state_q   <= FL_CODE_RUN;
            end
          end else if (block_begin) begin
            blk_code_q <= 1'b0;
            blk_last_q <= prm_last;
            if (prm_len == 24'd0) begin
              fl_state_q <= FL_TAIL;
            end else begin
              fl_state_q    <= FL_STREAM;
              rd_req_q      <= 1'b1;
              window_open_q <= 1'b1;
            end
          end
        end

        FL_STREAM: begin
          if (accept && snap_rd0_last) begin
            fl_state_q    <= FL_TAIL;
            window_open_q <= 1'b0;
          end
        end

        FL_TAIL: begin
          if (flush_go) begin
            fl_state_q <= FL_DRAIN;
          end
        end

        FL_DRAIN: begin
          if (pipe_empty) begin
            fill_done_q <= 1'b1;
            fl_state_q  <= blk_last_q ? FL_IDLE : FL_NEXT;
          end
        end

        default: fl_state_q <= FL_IDLE;
      endcase
    end
  end

  // block tags and window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_pass_q      <= 11'd0;
      blk_plane_q     <= 7'd0;
      blk_sub_q       <= 3'd0;
      blk_last_pass_q <= 1'b0;
      rd_tick_q       <= 48'd0;
      rd_len_q        <= 24'd0;
    end else if (ctl_job_start) begin
      blk_pass_q      <= 11'd0;
      blk_plane_q     <= 7'd0;
      blk_sub_q       <= 3'd0;
      blk_last_pass_q <= 1'b0;
    end else if (block_begin) begin
      blk_pass_q      <= prm_pass;
      blk_plane_q     <= prm_plane;
      blk_sub_q       <= prm_sub;
      blk_last_pass_q <= prm_last_pass;
      rd_tick_q       <= prm_tick;
      rd_len_q        <= prm_len;
    end
  end

  always @(posedge clk) begin
    if (ctl_job_start) begin
      blk_bin_q <= 7'd0;
      blk_seg_q <= 8'd0;
      blk_row_q <= 8'd0;
    end else if (block_begin) begin
      blk_point_rate_q <= prm_point_rate;
      blk_bin_q        <= prm_bin;
      blk_seg_q        <= prm_seg;
      blk_row_q        <= prm_row;
    end
    if (code_go && code_point_last && blk_mark_q) begin
      book_frac_q <= chip_sum[27:0];
    end
  end

  // code steps carried into the next block and the restore
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_steps_q <= 5'd0;
      book_steps_q    <= 5'd0;
    end else if (code_go && code_point_last) begin
      pending_steps_q <= chip_sum[32:28];
      if (blk_mark_q) begin
        book_steps_q <= chip_sum[32:28];
      end
    end
  end

  // NCO, point phase and the period-0 word pointer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_phase_q   <= 48'd0;
      nco_freq_q    <= 48'd0;
      point_phase_q <= 46'd0;
      beyond_q      <= 1'b0;
      fill_ptr_q    <= 13'd0;
      code_point_q  <= 13'd0;
      chip_frac_q   <= 28'd0;
    end else if (ctl_job_start) begin
      code_point_q <= 13'd0;
      chip_frac_q  <= 28'd0;
      fill_ptr_q   <= 13'd0;
    end else if (block_begin) begin
      nco_phase_q   <= prm_phase;
      nco_freq_q    <= prm_freq;
      point_phase_q <= {14'd0, prm_phi};
      beyond_q      <= 1'b0;
      fill_ptr_q    <= 13'd0;
      code_point_q  <= 13'd0;
      if (prm_code && prm_code_load) begin
        chip_frac_q <= 28'd0;
      end else if (prm_code && prm_code_restore) begin
        chip_frac_q <= book_frac_q;
      end
    end else begin
      if (accept) begin
        nco_phase_q <= nco_phase_q + nco_freq_q;
        nco_freq_q  <= nco_freq_q + {{16{cfg_carr_rate[31]}}, cfg_carr_rate};
        if (next_beyond) begin
          beyond_q <= 1'b1;
        end else begin
          point_phase_q <= point_phase_q + {14'd0, blk_point_rate_q};
        end
      end
      if (code_go) begin
        code_point_q <= code_point_q + 13'd1;
        chip_frac_q  <= chip_sum[27:0];
      end
      if (zero_go) begin
        fill_ptr_q <= fill_ptr_q + 13'd1;
      end else if (((accept && !next_beyond) || code_go) && claim) begin
        fill_ptr_q <= fill_ptr_q + 13'd1;
      end
    end
  end

  // stage 1: slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_s1 <= 1'b0;
    end else begin
      slot_valid_s1 <= slot_go && !fill_clear;
    end
  end

  always @(posedge clk) begin
    slot_index_s1 <= nco_phase_q[47:40];
    slot_i_s1 <= snap_rd0_i;
    slot_q_s1 <= snap_rd0_q;
    slot_chip_s1 <= cgen_acq_chip;
    slot_flip_s1 <= subcarrier_flip;
    slot_drop_s1  <= ((cfg_slot_keep == SLOT_KEEP_CM) && cgen_acq_slot) ||
        ((cfg_slot_keep == SLOT_KEEP_CL) && !cgen_acq_slot);
    if (zero_go) begin
      slot_kind_s1  <= SLOT_ZERO;
      slot_key_s1   <= {4'd0, fill_ptr_q};
      slot_word_s1  <= fill_ptr_q[WORD_W-1:0];
      slot_odd_s1   <= 1'b0;
      slot_first_s1 <= 1'b1;
    end else begin
      slot_kind_s1  <= flush_go ? SLOT_FLUSH : (code_go ? SLOT_CODE : SLOT_SAMPLE);
      slot_key_s1   <= next_point[17:1];
      slot_word_s1  <= next_word;
      slot_odd_s1   <= next_point[0];
      slot_first_s1 <= next_period0;
    end
  end

  // stage 2: table
  assign sin_index = slot_index_s1 - 8'd64;

  mgn_wipe_cos u_cos (
      .cos_index(slot_index_s1),
      .cos_value(cos_value)
  );

  mgn_wipe_cos u_sin (
      .cos_index(sin_index),
      .cos_value(sin_value)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_s2 <= 1'b0;
    end else begin
      slot_valid_s2 <= slot_valid_s1 && !fill_clear;
    end
  end

  always @(posedge clk) begin
    slot_kind_s2  <= slot_kind_s1;
    slot_key_s2   <= slot_key_s1;
    slot_word_s2  <= slot_word_s1;
    slot_odd_s2   <= slot_odd_s1;
    slot_first_s2 <= slot_first_s1;
    slot_i_s2     <= slot_i_s1;
    slot_q_s2     <= slot_q_s1;
    slot_chip_s2  <= slot_chip_s1;
    slot_drop_s2  <= slot_drop_s1;
    slot_flip_s2  <= slot_flip_s1;
    slot_cos_s2   <= cos_value;
    slot_sin_s2   <= sin_value;
  end

  // stage 3: wipe, x (C - jS)
  assign sample_i = snap_value(slot_i_s2);
  assign sample_q = snap_value(slot_q_s2);
  assign wiped_re = sample_i * slot_cos_s2 + sample_q * slot_sin_s2;
  assign wiped_im = sample_q * slot_cos_s2 - sample_i * slot_sin_s2;
  assign slot_re = (slot_kind_s2 == SLOT_SAMPLE) ? wiped_re :
                   (slot_kind_s2 == SLOT_CODE && !slot_drop_s2) ?
                   ((slot_chip_s2 ^ slot_flip_s2) ? -CODE_AMPLITUDE : CODE_AMPLITUDE) : 16'sd0;
  assign slot_im = (slot_kind_s2 == SLOT_SAMPLE) ? wiped_im : 16'sd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_s3 <= 1'b0;
    end else begin
      slot_valid_s3 <= slot_valid_s2 && !fill_clear;
    end
  end

  always @(posedge clk) begin
    slot_kind_s3  <= slot_kind_s2;
    slot_key_s3   <= slot_key_s2;
    slot_word_s3  <= slot_word_s2;
    slot_odd_s3   <= slot_odd_s2;
    slot_first_s3 <= slot_first_s2;
    slot_re_s3    <= slot_re;
    slot_im_s3    <= slot_im;
  end

  // word merge and store update
  mgn_wipe_update u_update (
      .clk            (clk),
      .rst_n          (rst_n),
      .fill_clear     (fill_clear),
      .fill_idle      (fl_state_q == FL_IDLE),
      .magnitude_clear(block_begin || (fl_state_q == FL_CODE_HALF)),
      .slot_valid_s3  (slot_valid_s3),
      .slot_kind_s3   (slot_kind_s3),
      .slot_key_s3    (slot_key_s3),
      .slot_word_s3   (slot_word_s3),
      .slot_odd_s3    (slot_odd_s3),
      .slot_first_s3  (slot_first_s3),
      .slot_re_s3     (slot_re_s3),
      .slot_im_s3     (slot_im_s3),
      .queue_in_ready (queue_in_ready),
      .queue_count    (queue_count),
      .update_busy    (update_busy),
      .ram_en         (ram_en),
      .ram_we         (ram_we),
      .ram_addr_0     (ram_addr_0),
      .ram_addr_1     (ram_addr_1),
      .ram_wdata      (ram_wdata),
      .ram_rdata_0    (ram_rdata_0),
      .ram_rdata_1    (ram_rdata_1),
      .blk_magnitude_q(update_magnitude),
      .sat_inc        (update_sat_inc)
  );

  assign pipe_empty = !slot_valid_s1 && !slot_valid_s2 && !slot_valid_s3 && !update_busy;

  // outputs
  assign prm_take = block_begin;
  assign fill_start = block_begin || ((fl_state_q == FL_CODE_HALF) && half_free);
  assign fill_done = fill_done_q;
  assign fill_busy = (fl_state_q != FL_IDLE) || !pipe_empty;
  assign fill_kind = blk_code_q ? 2'd0 : 2'd1;
  assign fill_pass = blk_pass_q;
  assign fill_plane = blk_plane_q;
  assign fill_sub = blk_sub_q;
  assign fill_last_pass = blk_last_pass_q;
  assign fill_last = blk_last_q;
  assign fill_bin = blk_bin_q;
  assign fill_seg = blk_seg_q;
  assign fill_row = blk_row_q;
  assign fill_magnitude = update_magnitude;
  assign fill_sat_inc = update_sat_inc;

  assign wipe_rd_req = rd_req_q;
  assign wipe_rd_tick = rd_tick_q;
  assign wipe_rd_len = rd_len_q;
  assign wipe_rd_ready = stream_go;
  assign fill_window_open = window_open_q;

  assign wipe_gen_load = gen_load_q;
  assign wipe_gen_restore = gen_restore_q;
  assign wipe_gen_mark = gen_mark_q;
  assign wipe_gen_chip = cfg_code_phase;
  assign wipe_gen_step = (fl_state_q == FL_CODE_RUN) &&
      ((code_go && !code_point_last && (chip_sum[32:28] != 5'd0)) || (steps_left_q != 5'd0));

  assign nco_phase = nco_phase_q;
  assign nco_freq = nco_freq_q;

endmodule
