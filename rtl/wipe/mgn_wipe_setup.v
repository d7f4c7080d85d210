// Job fields, block order and per-block start values of the carrier wipe.
// At job start we latch the descriptor fields and find the first tick with a
// serial remainder. Then for each data block in (pass, plane, sub-offset)
// order we compute its window and the closed-form NCO phase and frequency at
// the window's first sample with the sequential multiplier, and hold them
// until the fill side takes them.
module mgn_wipe_setup (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          setup_clear,
    input  wire          ctl_job_start,
    input  wire [1023:0] ctl_job_desc,
    output wire          setup_idle,

    // job fields for the fill side
    output wire [ 3:0] cfg_log2n,
    output wire [17:0] cfg_point_limit,
    output wire [31:0] cfg_carr_rate,
    output wire [31:0] cfg_chip_rate,
    output wire [19:0] cfg_code_phase,
    output wire        cfg_segment,
    output wire [ 1:0] cfg_slot_keep,
    output wire [ 3:0] cfg_boc_k,
    output wire        cfg_boc_cos,

    // next block
    output wire        prm_valid,
    input  wire        prm_take,
    output wire [47:0] prm_tick,
    output wire [23:0] prm_len,
    output wire [47:0] prm_phase,
    output wire [47:0] prm_freq,
    output wire [31:0] prm_phi,
    output wire [31:0] prm_point_rate,
    output wire        prm_code,
    output wire        prm_code_load,
    output wire        prm_code_restore,
    output wire        prm_code_mark,
    output wire [ 6:0] prm_bin,
    output wire [ 7:0] prm_seg,
    output wire [ 7:0] prm_row,
    output wire [10:0] prm_pass,
    output wire [ 6:0] prm_plane,
    output wire [ 2:0] prm_sub,
    output wire        prm_last_pass,
    output wire        prm_last
);

  `include "mgn_defs.vh"

  localparam [2:0] SU_IDLE = 3'd0;
  localparam [2:0] SU_T0 = 3'd1;
  localparam [2:0] SU_MUL_START = 3'd2;
  localparam [2:0] SU_MUL_WAIT = 3'd3;
  localparam [2:0] SU_PHASE = 3'd4;
  localparam [2:0] SU_HOLD = 3'd5;
  localparam [2:0] SU_DONE = 3'd6;

  // Multiplications of one block, in order. Segmented data blocks start
  // with the bin's carrier, code rate and point rate and the window start
  // Y = j0 x (S x SPP_r) + (j + rho) x SPP_r, split so that each product
  // is exact in the multiplier, and then go on from OP_PHI.
  localparam [3:0] OP_ROTF = 4'd0;
  localparam [3:0] OP_ROTS = 4'd1;
  localparam [3:0] OP_ROTP = 4'd2;
  localparam [3:0] OP_PER = 4'd3;
  localparam [3:0] OP_X0A = 4'd4;
  localparam [3:0] OP_X0B = 4'd5;
  localparam [3:0] OP_X0 = 4'd6;
  localparam [3:0] OP_X1 = 4'd7;
  localparam [3:0] OP_PHI = 4'd8;
  localparam [3:0] OP_NF = 4'd9;
  localparam [3:0] OP_NR = 4'd10;
  localparam [3:0] OP_TRI = 4'd11;
  localparam [3:0] OP_RT = 4'd12;

  localparam [23:0] CEIL_BIAS = 24'hFFFFFF;

  // latched job fields
  reg  [            1:0] job_rate_q;
  reg  [            3:0] job_log2n_q;
  reg  [            3:0] job_nsub_q;
  reg  [MGN_PLANE_W-1:0] job_planes_q;
  reg  [            7:0] job_hoff_q;
  reg  [           15:0] job_passes_q;
  reg  [            4:0] job_periods_q;
  reg  [ MGN_TICK_W-1:0] job_start_tick_q;
  reg  [           47:0] job_spp_q;
  reg  [           31:0] job_point_rate_q;
  reg  [           31:0] job_carr_freq_q;
  reg  [           31:0] job_carr_rate_q;
  reg  [           31:0] job_carr_phase_q;
  reg  [           31:0] job_sub_freq_q;
  reg  [           31:0] job_chip_rate_q;
  reg  [           19:0] job_code_phase_q;
  reg  [           17:0] job_point_limit_q;
  reg                    job_segment_q;
  reg                    job_code_planes_q;
  reg  [            1:0] job_slot_keep_q;
  reg  [            3:0] job_boc_k_q;
  reg                    job_boc_cos_q;
  reg  [            7:0] job_segments_q;
  reg  [            7:0] job_nrot_q;
  reg  [           15:0] job_rot_first_q;
  reg  [           15:0] job_rot_step_q;
  reg  [           31:0] job_rot_freq_q;
  reg  [           31:0] job_code_slip_q;
  reg  [           31:0] job_sub_slip_q;
  reg  [            7:0] job_rows_q;
  reg  [            7:0] job_row_first_q;

  // segmented block position: code block flag, segment j, row q and rho, bin r
  reg                    seg_code_q;
  reg  [            7:0] seg_j_q;
  reg  [            7:0] seg_q_q;
  reg  [            7:0] seg_rho_q;
  reg  [            6:0] seg_bin_q;
  reg  [           23:0] seg_rot_q;

  // segmented per-block values
  reg  [           31:0] seg_freq32_q;
  reg  [           47:0] seg_spp_q;
  reg  [           31:0] seg_point_rate_q;
  reg  [           47:0] seg_period_q;
  reg  [           63:0] seg_x0a_q;

  reg  [            2:0] su_state_q;
  reg  [            3:0] su_op_q;
  reg  [            5:0] su_bit_q;
  reg  [ MGN_TICK_W-1:0] su_tick_shift_q;
  reg  [            3:0] su_rem_q;
  reg  [ MGN_TICK_W-1:0] su_t0_q;

  // block position
  reg  [ MGN_PASS_W-1:0] blk_pass_q;
  reg  [MGN_PLANE_W-1:0] blk_plane_q;
  reg  [            2:0] blk_sub_q;
  reg  [           15:0] blk_pass_period_q;
  reg  [           15:0] blk_plane_period_q;
  reg  [           31:0] blk_freq32_q;

  // products and derived values
  reg  [           63:0] su_x0_q;
  reg  [           47:0] su_x1_q;
  reg  [           39:0] su_n0_q;
  reg  [           23:0] su_n1_q;
  reg  [           23:0] su_len_q;
  reg  [           47:0] su_n0_ticks_q;
  reg  [ MGN_TICK_W-1:0] su_tick_q;
  reg  [           31:0] su_phi_q;
  reg  [           47:0] su_nf_q;
  reg  [           47:0] su_nr_q;
  reg  [           47:0] su_tri_q;
  reg  [           47:0] su_rt_q;
  reg  [           47:0] su_phase_q;
  reg  [           47:0] su_freq_q;

  reg                    mul_start_q;
  reg  [           47:0] mul_a;
  reg  [           47:0] mul_b;
  wire                   mul_done;
  wire [           63:0] mul_product;

  wire [            3:0] ticks_per_sample;
  wire [            4:0] rem_shifted;
  wire [            3:0] rem_next;
  wire [           15:0] blk_first_period;
  wire [           47:0] rate48;
  wire [           47:0] freq48;
  wire [           23:0] x0_frac;
  wire [           47:0] tri_a;
  wire [           47:0] tri_b;
  wire                   last_sub;
  wire                   last_plane;
  wire                   last_pass;
  wire                   last_bin;
  wire                   last_row;
  wire                   last_seg;
  wire                   group_end;
  wire                   block_last;
  wire                   seg_code_now;
  wire [            3:0] first_op;
  wire [           47:0] rot48;
  wire [           47:0] sub_slip_product;
  wire [           47:0] sub_slip_shifted;
  wire [           15:0] seg_index;
  wire [            3:0] desc_log2h;
  wire [           15:0] desc_rows;
  wire [           15:0] desc_row_first;

  assign ticks_per_sample = (job_rate_q == MGN_RATE_2M) ? 4'd10 :
                            (job_rate_q == MGN_RATE_4M) ? 4'd5 : 4'd1;
  assign rem_shifted = {su_rem_q, su_tick_shift_q[MGN_TICK_W-1]};
  assign rem_next = (rem_shifted >= {1'b0, ticks_per_sample}) ?
      rem_shifted[3:0] - ticks_per_sample : rem_shifted[3:0];
  assign blk_first_period = blk_pass_period_q + blk_plane_period_q;
  assign rate48 = {{16{job_carr_rate_q[31]}}, job_carr_rate_q};
  assign freq48 = {job_segment_q ? seg_freq32_q : blk_freq32_q, 16'd0};
  assign x0_frac = CEIL_BIAS - su_x0_q[23:0] + 24'd1;

  // n(n-1)/2 as a product of two operands, halving the even one
  assign tri_a = su_n0_q[0] ? {8'd0, su_n0_q} : {9'd0, su_n0_q[39:1]};
  assign tri_b = su_n0_q[0] ? {9'd0, su_n0_q[39:1]} : ({8'd0, su_n0_q} - 48'd1);

  assign last_sub = ({1'b0, blk_sub_q} + 4'd1 >= job_nsub_q);
  assign last_plane = ({1'b0, blk_plane_q} + 8'd1 >= {1'b0, job_planes_q});
  assign last_pass = ({5'd0, blk_pass_q} + 16'd1 >= job_passes_q);
  assign last_bin = ({1'b0, seg_bin_q} + 8'd1 >= job_nrot_q);
  assign last_row = (seg_q_q + 8'd1 >= job_rows_q);
  assign last_seg = (seg_j_q + 8'd1 >= job_segments_q);
  assign group_end = !seg_code_q && last_bin && last_row;
  assign block_last = job_segment_q ? (group_end && last_seg && last_plane && last_pass) :
      (last_sub && last_plane && last_pass);
  assign seg_code_now = job_segment_q && seg_code_q;
  assign first_op = job_segment_q ? OP_ROTF : OP_X0;
  assign rot48 = {{24{seg_rot_q[23]}}, seg_rot_q};
  assign sub_slip_product = mul_product[47:0];
  assign sub_slip_shifted = $signed(sub_slip_product) >>> 8;
  assign seg_index = {8'd0, seg_j_q} + {8'd0, seg_rho_q};
  assign desc_log2h = ctl_job_desc[MGN_DW_CTRL*32+MGN_CTRL_LOG2N_LSB+:4] - 4'd1;
  assign desc_rows = ctl_job_desc[MGN_DW_WINDOW*32+MGN_WIN_LEN_LSB+:16] >> desc_log2h;
  assign desc_row_first = ctl_job_desc[MGN_DW_WINDOW*32+MGN_WIN_START_LSB+:16] >> desc_log2h;

  // job fields
  always @(posedge clk) begin
    if (ctl_job_start) begin
      job_rate_q <= ctl_job_desc[MGN_DW_CTRL*32+MGN_CTRL_RATE_LSB+:2];
      job_log2n_q <= ctl_job_desc[MGN_DW_CTRL*32+MGN_CTRL_LOG2N_LSB+:4];
      job_nsub_q <= ctl_job_desc[MGN_DW_GRID*32+MGN_GRID_NSUB_LSB+:4];
      job_planes_q <= ctl_job_desc[MGN_DW_GRID*32+MGN_GRID_PLANES_LSB+:MGN_PLANE_W];
      job_slot_keep_q <= ctl_job_desc[MGN_DW_GEN_CTRL*32+MGN_GEN_SLOT_KEEP_LSB+:2];
      job_boc_k_q <= ctl_job_desc[MGN_DW_GEN_CTRL*32+MGN_GEN_BOC_K_LSB+:MGN_GEN_BOC_K_W];
      job_boc_cos_q <= ctl_job_desc[MGN_DW_GEN_CTRL*32+MGN_GEN_BOC_COS];
      job_hoff_q <= ctl_job_desc[MGN_DW_GRID*32+MGN_GRID_HOFF_LSB+:8];
      job_passes_q <= ctl_job_desc[MGN_DW_PASS*32+MGN_PASS_COUNT_LSB+:16];
      job_periods_q <= ctl_job_desc[MGN_DW_PASS*32+MGN_PASS_PREFILT_LSB+:5];
      job_start_tick_q <= {
        ctl_job_desc[MGN_DW_TICK_HI*32+:16], ctl_job_desc[MGN_DW_TICK_LO*32+:32]
      };
      job_spp_q <= {ctl_job_desc[MGN_DW_SPP_HI*32+:16], ctl_job_desc[MGN_DW_SPP_LO*32+:32]};
      job_point_rate_q <= ctl_job_desc[MGN_DW_POINT_RATE*32+:32];
      job_carr_freq_q <= ctl_job_desc[MGN_DW_CARR_FREQ*32+:32];
      job_carr_rate_q <= ctl_job_desc[MGN_DW_CARR_RATE*32+:32];
      job_carr_phase_q <= ctl_job_desc[MGN_DW_CARR_PHASE*32+:32];
      job_sub_freq_q <= ctl_job_desc[MGN_DW_SUB_FREQ*32+:32];
      job_chip_rate_q <= ctl_job_desc[MGN_DW_CHIP_RATE*32+:32];
      job_code_phase_q <= ctl_job_desc[MGN_DW_CODE_PHASE*32+:20];
      job_nrot_q <= ctl_job_desc[MGN_DW_GRID*32+MGN_GRID_NROT_LSB+:8];
      job_rot_first_q <= ctl_job_desc[MGN_DW_ROT*32+MGN_ROT_FIRST_LSB+:16];
      job_rot_step_q <= ctl_job_desc[MGN_DW_ROT*32+MGN_ROT_STEP_LSB+:16];
      job_rot_freq_q <= ctl_job_desc[MGN_DW_ROT_FREQ*32+:32];
      job_code_slip_q <= ctl_job_desc[MGN_DW_CODE_SLIP*32+:32];
      job_sub_slip_q <= ctl_job_desc[MGN_DW_SUB_SLIP*32+:32];
      job_segments_q <= ctl_job_desc[MGN_DW_CTRL*32+MGN_CTRL_SEGMENTS_LSB+:MGN_SEG_W];
      job_rows_q <= desc_rows[7:0];
      job_row_first_q <= desc_row_first[7:0];
    end
  end

  // the controller's state, so reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_segment_q     <= 1'b0;
      job_code_planes_q <= 1'b0;
    end else if (ctl_job_start) begin
      job_segment_q     <= ctl_job_desc[MGN_DW_CTRL*32+MGN_CTRL_SEGMENT];
      job_code_planes_q <= ctl_job_desc[MGN_DW_GRID*32+MGN_GRID_CODE_PLANES];
    end
  end

  // P x N, the first point that is dropped
  always @(posedge clk) begin
    job_point_limit_q <= {13'd0, job_periods_q} << job_log2n_q;
  end

  // sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      su_state_q      <= SU_IDLE;
      su_op_q         <= OP_X0;
      su_bit_q        <= 6'd0;
      su_rem_q        <= 4'd0;
      su_tick_shift_q <= {MGN_TICK_W{1'b0}};
      mul_start_q     <= 1'b0;
    end else if (setup_clear) begin
      su_state_q  <= SU_IDLE;
      su_op_q     <= OP_X0;
      mul_start_q <= 1'b0;
    end else begin
      mul_start_q <= 1'b0;
      case (su_state_q)
        SU_IDLE: begin
          if (ctl_job_start) begin
            su_state_q <= SU_T0;
            su_bit_q <= 6'd47;
            su_rem_q <= 4'd0;
            su_tick_shift_q <= {
              ctl_job_desc[MGN_DW_TICK_HI*32+:16], ctl_job_desc[MGN_DW_TICK_LO*32+:32]
            };
          end
        end

        // START_TICK mod R, one bit per cycle from the top
        SU_T0: begin
          su_rem_q <= rem_next;
          su_tick_shift_q <= {su_tick_shift_q[MGN_TICK_W-2:0], 1'b0};
          su_bit_q <= su_bit_q - 6'd1;
          if (su_bit_q == 6'd0) begin
            su_state_q <= SU_MUL_START;
            su_op_q    <= first_op;
          end
        end

        // a code block of a segmented job needs no start values
        SU_MUL_START: begin
          if (seg_code_now) begin
            su_state_q <= SU_HOLD;
          end else begin
            mul_start_q <= 1'b1;
            su_state_q  <= SU_MUL_WAIT;
          end
        end

        SU_MUL_WAIT: begin
          if (mul_done) begin
            if (su_op_q == OP_RT) begin
              su_state_q <= SU_PHASE;
            end else if (su_op_q == OP_X0B) begin
              su_op_q    <= OP_PHI;
              su_state_q <= SU_MUL_START;
            end else begin
              su_op_q    <= su_op_q + 4'd1;
              su_state_q <= SU_MUL_START;
            end
          end
        end

        SU_PHASE: begin
          su_state_q <= SU_HOLD;
        end

        SU_HOLD: begin
          if (prm_take) begin
            su_op_q <= first_op;
            if (block_last) begin
              su_state_q <= SU_DONE;
            end else begin
              su_state_q <= SU_MUL_START;
            end
          end
        end

        SU_DONE: begin
          su_state_q <= SU_IDLE;
        end

        default: su_state_q <= SU_IDLE;
      endcase
    end
  end

  // first tick
  always @(posedge clk) begin
    if (su_state_q == SU_T0 && su_bit_q == 6'd0) begin
      su_t0_q <= job_start_tick_q + {44'd0, ticks_per_sample - 4'd1 - rem_next};
    end
  end

  // block position, advanced when the fill side takes a block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_pass_q         <= {MGN_PASS_W{1'b0}};
      blk_plane_q        <= {MGN_PLANE_W{1'b0}};
      blk_sub_q          <= 3'd0;
      blk_pass_period_q  <= 16'd0;
      blk_plane_period_q <= 16'd0;
      blk_freq32_q       <= 32'd0;
    end else if (ctl_job_start) begin
      blk_pass_q         <= {MGN_PASS_W{1'b0}};
      blk_plane_q        <= {MGN_PLANE_W{1'b0}};
      blk_sub_q          <= 3'd0;
      blk_pass_period_q  <= 16'd0;
      blk_plane_period_q <= 16'd0;
      blk_freq32_q       <= ctl_job_desc[MGN_DW_CARR_FREQ*32+:32];
    end else if (su_state_q == SU_HOLD && prm_take && job_segment_q) begin
      if (group_end && last_seg) begin
        if (!last_plane) begin
          blk_plane_q        <= blk_plane_q + 1'b1;
          blk_plane_period_q <= blk_plane_period_q + {8'd0, job_hoff_q};
        end else begin
          blk_plane_q        <= {MGN_PLANE_W{1'b0}};
          blk_plane_period_q <= 16'd0;
          blk_pass_q         <= blk_pass_q + 1'b1;
          blk_pass_period_q  <= blk_pass_period_q + {11'd0, job_periods_q};
        end
      end
    end else if (su_state_q == SU_HOLD && prm_take) begin
      if (!last_sub) begin
        blk_sub_q    <= blk_sub_q + 3'd1;
        blk_freq32_q <= blk_freq32_q + job_sub_freq_q;
      end else begin
        blk_sub_q    <= 3'd0;
        blk_freq32_q <= job_carr_freq_q;
        if (!last_plane) begin
          blk_plane_q        <= blk_plane_q + 1'b1;
          blk_plane_period_q <= blk_plane_period_q + {8'd0, job_hoff_q};
        end else begin
          blk_plane_q        <= {MGN_PLANE_W{1'b0}};
          blk_plane_period_q <= 16'd0;
          blk_pass_q         <= blk_pass_q + 1'b1;
          blk_pass_period_q  <= blk_pass_period_q + {11'd0, job_periods_q};
        end
      end
    end
  end

  // segmented block order: per segment a code block, then rows and bins
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_code_q <= 1'b0;
      seg_j_q <= 8'd0;
      seg_q_q <= 8'd0;
      seg_rho_q <= 8'd0;
      seg_bin_q <= 7'd0;
      seg_rot_q <= 24'd0;
    end else if (ctl_job_start) begin
      seg_code_q <= 1'b1;
      seg_j_q <= 8'd0;
      seg_q_q <= 8'd0;
      seg_rho_q <= desc_row_first[7:0];
      seg_bin_q <= 7'd0;
      seg_rot_q <= {
        {8{ctl_job_desc[MGN_DW_ROT*32+MGN_ROT_FIRST_LSB+15]}},
        ctl_job_desc[MGN_DW_ROT*32+MGN_ROT_FIRST_LSB+:16]
      };
    end else if (su_state_q == SU_HOLD && prm_take && job_segment_q) begin
      if (seg_code_q) begin
        seg_code_q <= 1'b0;
      end else if (!last_bin) begin
        seg_bin_q <= seg_bin_q + 7'd1;
        seg_rot_q <= seg_rot_q + {{8{job_rot_step_q[15]}}, job_rot_step_q};
      end else begin
        seg_bin_q <= 7'd0;
        seg_rot_q <= {{8{job_rot_first_q[15]}}, job_rot_first_q};
        if (!last_row) begin
          seg_q_q   <= seg_q_q + 8'd1;
          seg_rho_q <= (seg_rho_q + 8'd1 >= job_segments_q) ? 8'd0 : seg_rho_q + 8'd1;
        end else begin
          seg_q_q    <= 8'd0;
          seg_rho_q  <= job_row_first_q;
          seg_code_q <= 1'b1;
          seg_j_q    <= last_seg ? 8'd0 : seg_j_q + 8'd1;
        end
      end
    end
  end

  // multiplier operands
  always @(*) begin
    case (su_op_q)
      OP_ROTF: begin
        mul_a = rot48;
        mul_b = {16'd0, job_rot_freq_q};
      end
      OP_ROTS: begin
        mul_a = rot48;
        mul_b = {{16{job_code_slip_q[31]}}, job_code_slip_q};
      end
      OP_ROTP: begin
        mul_a = rot48;
        mul_b = {{16{job_sub_slip_q[31]}}, job_sub_slip_q};
      end
      OP_PER: begin
        mul_a = {40'd0, job_segments_q};
        mul_b = seg_spp_q;
      end
      OP_X0A: begin
        mul_a = {32'd0, blk_first_period};
        mul_b = seg_period_q;
      end
      OP_X0B: begin
        mul_a = {32'd0, seg_index};
        mul_b = seg_spp_q;
      end
      OP_X0: begin
        mul_a = {32'd0, blk_first_period};
        mul_b = job_spp_q;
      end
      OP_X1: begin
        mul_a = {32'd0, blk_first_period + {11'd0, job_periods_q}};
        mul_b = job_spp_q;
      end
      OP_PHI: begin
        mul_a = {24'd0, x0_frac};
        mul_b = {16'd0, job_segment_q ? seg_point_rate_q : job_point_rate_q};
      end
      OP_NF: begin
        mul_a = {8'd0, su_n0_q};
        mul_b = freq48;
      end
      OP_NR: begin
        mul_a = {8'd0, su_n0_q};
        mul_b = rate48;
      end
      OP_TRI: begin
        mul_a = tri_a;
        mul_b = tri_b;
      end
      default: begin
        mul_a = rate48;
        mul_b = su_tri_q;
      end
    endcase
  end

  mgn_wipe_mul u_mul (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_clear  (setup_clear),
      .mul_start  (mul_start_q),
      .mul_a      (mul_a),
      .mul_b      (mul_b),
      .mul_done   (mul_done),
      .mul_product(mul_product)
  );

  // products
  always @(posedge clk) begin
    if (su_state_q == SU_MUL_WAIT && mul_done) begin
      case (su_op_q)
        OP_ROTF: seg_freq32_q <= job_carr_freq_q + mul_product[31:0];
        OP_ROTS: seg_spp_q <= job_spp_q + mul_product[47:0];
        OP_ROTP: seg_point_rate_q <= job_point_rate_q + sub_slip_shifted[31:0];
        OP_PER:  seg_period_q <= mul_product[47:0];
        OP_X0A:  seg_x0a_q <= mul_product;
        OP_X0B:  su_x0_q <= seg_x0a_q + mul_product;
        OP_X0:   su_x0_q <= mul_product;
        OP_X1:   su_x1_q <= mul_product[47:0];
        OP_PHI:  su_phi_q <= mul_product[55:24];
        OP_NF:   su_nf_q <= mul_product[47:0];
        OP_NR:   su_nr_q <= mul_product[47:0];
        OP_TRI:  su_tri_q <= mul_product[47:0];
        default: su_rt_q <= mul_product[47:0];
      endcase
    end else if (job_segment_q && su_state_q == SU_MUL_START && su_op_q == OP_PHI) begin
      // the window of a segmented data block ends two segments after it starts
      su_x1_q <= su_x0_q[47:0] + {seg_spp_q[46:0], 1'b0};
    end
  end

  // window; these settle within three cycles of each product, long before use
  always @(posedge clk) begin
    su_n0_q  <= su_x0_q[63:24] + {39'd0, su_x0_q[23:0] != 24'd0};
    su_n1_q  <= su_x1_q[47:24] + {23'd0, su_x1_q[23:0] != 24'd0};
    su_len_q <= su_n1_q - su_n0_q[23:0];
    if (job_rate_q == MGN_RATE_2M) begin
      su_n0_ticks_q <= {5'd0, su_n0_q, 3'd0} + {7'd0, su_n0_q, 1'b0};
    end else if (job_rate_q == MGN_RATE_4M) begin
      su_n0_ticks_q <= {6'd0, su_n0_q, 2'd0} + {8'd0, su_n0_q};
    end else begin
      su_n0_ticks_q <= {8'd0, su_n0_q};
    end
    su_tick_q <= su_t0_q + su_n0_ticks_q;
  end

  // NCO at the first sample
  always @(posedge clk) begin
    if (su_state_q == SU_MUL_WAIT && mul_done && su_op_q == OP_RT) begin
      su_freq_q  <= freq48 + su_nr_q;
      su_phase_q <= {job_carr_phase_q, 16'd0} + su_nf_q;
    end else if (su_state_q == SU_PHASE) begin
      su_phase_q <= su_phase_q + su_rt_q;
    end
  end

  assign setup_idle = (su_state_q == SU_IDLE);

  assign cfg_log2n = job_log2n_q;
  assign cfg_point_limit = job_point_limit_q;
  assign cfg_carr_rate = job_carr_rate_q;
  assign cfg_chip_rate = job_chip_rate_q;
  assign cfg_code_phase = job_code_phase_q;
  assign cfg_segment = job_segment_q;
  assign cfg_slot_keep = job_slot_keep_q;
  assign cfg_boc_k = job_boc_k_q;
  assign cfg_boc_cos = job_boc_cos_q;

  assign prm_valid = (su_state_q == SU_HOLD);
  assign prm_tick = su_tick_q;
  assign prm_len = su_len_q;
  assign prm_phase = su_phase_q;
  assign prm_freq = su_freq_q;
  assign prm_phi = su_phi_q;
  assign prm_pass = seg_code_now ? {MGN_PASS_W{1'b0}} : blk_pass_q;
  assign prm_plane = seg_code_now ? {MGN_PLANE_W{1'b0}} : blk_plane_q;
  assign prm_sub = blk_sub_q;
  assign prm_point_rate = job_segment_q ? seg_point_rate_q : job_point_rate_q;
  assign prm_code = seg_code_now;

  // Only the first code block of a code-planes job seeks. Plane 0 of a later pass starts where
  // plane 0 of the pass before ended, so the end of plane 0 is bookmarked.
  wire first_pass = (blk_pass_q == {MGN_PASS_W{1'b0}});
  wire first_plane = (blk_plane_q == {MGN_PLANE_W{1'b0}});
  assign prm_code_load = seg_code_now && (seg_j_q == 8'd0) &&
      (!job_code_planes_q || (first_pass && first_plane));
  assign prm_code_restore = seg_code_now && job_code_planes_q && (seg_j_q == 8'd0) &&
      !first_pass && first_plane;
  assign prm_code_mark = seg_code_now && job_code_planes_q && last_seg && first_plane;
  assign prm_bin = job_segment_q ? seg_bin_q : 7'd0;
  assign prm_seg = job_segment_q ? seg_j_q : 8'd0;
  assign prm_row = (job_segment_q && !seg_code_q) ? seg_rho_q : 8'd0;
  assign prm_last_pass = last_pass && !seg_code_now;
  assign prm_last = block_last;

  wire unused_bits = ^{sub_slip_shifted[47:32], desc_rows[15:8], desc_row_first[15:8]};

endmodule
