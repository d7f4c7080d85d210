// Confirmation and fine frequency. Candidate outputs from the grid tap pass
// through a RAM FIFO into the lag multiply-accumulate, and the final-pass
// grid statistics of each candidate and its neighbours land in flops. After
// det_done we combine every candidate (GPCDD branches or MCDD overlay
// phases), keep the best one for the report and pulse gpc_done. Jobs with
// other detectors only see det_done passed on.
module mgn_gpc (
    input wire clk_core,
    input wire core_rst_n,

    // register bus
    input  wire        ctl_rb_req,
    input  wire        ctl_rb_write,
    input  wire [11:0] ctl_rb_addr,
    input  wire [31:0] ctl_rb_wdata,
    output wire        gpc_rb_ack,
    output wire [31:0] gpc_rb_rdata,
    output wire        gpc_rb_err,

    // job
    input  wire          ctl_job_start,
    input  wire [1023:0] ctl_job_desc,
    input  wire [  31:0] ctl_job_seq,
    input  wire          ctl_job_abort,
    output wire          gpc_idle,
    input  wire          det_done,
    output reg           gpc_done,

    // candidate tap
    output wire [1727:0] gpc_cand_table,
    input  wire [1727:0] det_tap_cands,
    input  wire          det_tap_valid,
    input  wire [   5:0] det_tap_cand,
    input  wire [   3:0] det_tap_pass,
    input  wire [  15:0] det_tap_re,
    input  wire [  15:0] det_tap_im,
    input  wire          det_tap_ctr_valid,
    input  wire [   5:0] det_tap_ctr_cand,
    input  wire          det_tap_lo_valid,
    input  wire [   5:0] det_tap_lo_cand,
    input  wire          det_tap_hi_valid,
    input  wire [   5:0] det_tap_hi_cand,
    input  wire [  31:0] det_tap_stat,
    output wire          gpc_tap_ready,

    // report
    input  wire [ 4:0] ctl_rpt_idx,
    output reg  [63:0] gpc_rpt_word
);

  `include "mgn_defs.vh"
  `include "mgn_gpc_defs.vh"

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_FOLLOW = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_COMBINE = 3'd3;
  localparam [2:0] ST_FINISH = 3'd4;
  localparam [2:0] ST_ABORT = 3'd5;

  localparam [2:0] ABORT_CYCLES = 3'd5;
  localparam [GPC_FIFO_ADDR_W:0] READY_MAX = GPC_FIFO_READY_MAX[GPC_FIFO_ADDR_W:0];

  wire         clk = clk_core;
  wire         rst_n = core_rst_n;

  // descriptor fields
  wire [  2:0] desc_detector = ctl_job_desc[32*MGN_DW_CTRL+MGN_CTRL_DET_LSB+:3];
  wire [  4:0] desc_m = ctl_job_desc[32*MGN_DW_PASS+MGN_PASS_GPC_M_LSB+:5];
  wire [  6:0] desc_cand_n = ctl_job_desc[32*MGN_DW_THRESH+MGN_THRESH_CAND_N_LSB+:7];
  wire [  4:0] desc_ovl_len = ctl_job_desc[32*MGN_DW_GEN_CTRL+MGN_GEN_OVL_LEN_LSB+:5];
  wire [ 19:0] desc_overlay = ctl_job_desc[32*MGN_DW_OVERLAY+:20];
  wire         desc_gpc = (desc_detector == MGN_DET_GPCDD) || (desc_detector == MGN_DET_MCDD);

  // registers
  wire [  3:0] reg_lag_shift;
  wire [  5:0] reg_res_sel;
  wire         res_rd_en;
  wire [143:0] res_rdata;

  // job settings
  reg  [  2:0] cfg_detector;
  reg          cfg_nh;
  reg  [  4:0] cfg_m;
  reg  [  6:0] cfg_cand_n;
  reg          cfg_len20;
  reg  [ 19:0] cfg_overlay;
  reg  [  3:0] cfg_lag_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_detector  <= 3'd0;
      cfg_nh        <= 1'b0;
      cfg_m         <= 5'd0;
      cfg_cand_n    <= 7'd0;
      cfg_len20     <= 1'b0;
      cfg_overlay   <= 20'd0;
      cfg_lag_shift <= 4'd0;
    end else if (ctl_job_start) begin
      cfg_detector  <= desc_detector;
      cfg_nh        <= desc_detector == MGN_DET_MCDD;
      cfg_m         <= desc_m;
      cfg_cand_n    <= desc_cand_n;
      cfg_len20     <= desc_ovl_len == 5'd20;
      cfg_overlay   <= desc_overlay;
      cfg_lag_shift <= reg_lag_shift;
    end
  end

  // job state
  reg [2:0] state;
  reg [2:0] abort_count;
  reg det_done_seen;
  reg [1:0] follow_done;
  reg result_valid;
  wire mac_busy;
  wire comb_done;
  wire [GPC_FIFO_ADDR_W:0] fifo_count;

  wire flush = ctl_job_abort || state == ST_ABORT;
  wire drained = det_done_seen && fifo_count == {(GPC_FIFO_ADDR_W + 1) {1'b0}} && !mac_busy;
  wire comb_start = state == ST_RUN && drained && !ctl_job_abort;

  assign gpc_idle = state == ST_IDLE || state == ST_FOLLOW;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      abort_count   <= 3'd0;
      det_done_seen <= 1'b0;
      follow_done   <= 2'd0;
      gpc_done      <= 1'b0;
      result_valid  <= 1'b0;
    end else begin
      gpc_done    <= 1'b0;
      follow_done <= {follow_done[0], 1'b0};
      if (ctl_job_abort) begin
        state        <= ST_ABORT;
        abort_count  <= ABORT_CYCLES;
        result_valid <= 1'b0;
        follow_done  <= 2'd0;
      end else if (ctl_job_start) begin
        state         <= desc_gpc ? ST_RUN : ST_FOLLOW;
        det_done_seen <= 1'b0;
        result_valid  <= 1'b0;
      end else begin
        case (state)
          ST_FOLLOW: begin
            if (det_done) begin
              follow_done <= 2'b01;
            end
            if (follow_done[0]) begin
              gpc_done <= 1'b1;
              state    <= ST_IDLE;
            end
          end
          ST_RUN: begin
            if (det_done) begin
              det_done_seen <= 1'b1;
            end
            if (comb_start) begin
              state <= ST_COMBINE;
            end
          end
          ST_COMBINE: begin
            if (comb_done) begin
              state <= ST_FINISH;
            end
          end
          ST_FINISH: begin
            gpc_done     <= 1'b1;
            result_valid <= 1'b1;
            state        <= ST_IDLE;
          end
          ST_ABORT: begin
            abort_count <= abort_count - 3'd1;
            if (abort_count == 3'd0) begin
              state <= ST_IDLE;
            end
          end
          default: state <= ST_IDLE;
        endcase
      end
    end
  end

  // tap FIFO
  wire                  fifo_out_valid;
  wire                  fifo_out_ready;
  wire [GPC_FIFO_W-1:0] fifo_out_data;
  wire                  fifo_overflow;

  mgn_gpc_fifo #(
      .WIDTH (GPC_FIFO_W),
      .ADDR_W(GPC_FIFO_ADDR_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (det_tap_valid),
      .in_data  ({det_tap_cand, det_tap_pass, det_tap_im, det_tap_re}),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count),
      .overflow (fifo_overflow)
  );

  assign gpc_tap_ready = fifo_count <= READY_MAX;

  // lag sums
  wire        mac_lag_en;
  wire        mac_lag_we;
  wire [10:0] mac_lag_addr;
  wire [63:0] mac_lag_wdata;
  wire        comb_lag_en;
  wire [10:0] comb_lag_addr;
  wire [63:0] lag_rdata;
  wire        lag_sat;
  wire        combining = state == ST_COMBINE;

  mgn_gpc_mac u_mac (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .clear_start  (ctl_job_start && desc_gpc),
      .cfg_nh       (cfg_nh),
      .cfg_m        (cfg_m),
      .cfg_len20    (cfg_len20),
      .cfg_lag_shift(cfg_lag_shift),
      .in_valid     (fifo_out_valid),
      .in_ready     (fifo_out_ready),
      .in_data      (fifo_out_data),
      .lag_en       (mac_lag_en),
      .lag_we       (mac_lag_we),
      .lag_addr     (mac_lag_addr),
      .lag_wdata    (mac_lag_wdata),
      .lag_rdata    (lag_rdata),
      .busy         (mac_busy),
      .lag_sat      (lag_sat)
  );

  mgn_ram_1p #(
      .WIDTH (64),
      .DEPTH (GPC_LAG_DEPTH),
      .ADDR_W(GPC_LAG_ADDR_W)
  ) u_lag (
      .clk  (clk),
      .rst_n(core_rst_n),
      .en   (combining ? comb_lag_en : mac_lag_en),
      .we   (combining ? 1'b0 : mac_lag_we),
      .addr (combining ? comb_lag_addr : mac_lag_addr),
      .wdata(mac_lag_wdata),
      .rdata(lag_rdata)
  );

  // candidates with data and their final-pass grid statistics
  reg [GPC_CANDS-1:0] cand_data;
  reg [GPC_CANDS-1:0] seen_centre;
  reg [GPC_CANDS-1:0] seen_lower;
  reg [GPC_CANDS-1:0] seen_upper;
  reg [31:0] stat_centre[0:GPC_CANDS-1];
  reg [31:0] stat_lower[0:GPC_CANDS-1];
  reg [31:0] stat_upper[0:GPC_CANDS-1];
  reg [31:0] tap_count;
  reg [31:0] stall_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_data   <= {GPC_CANDS{1'b0}};
      seen_centre <= {GPC_CANDS{1'b0}};
      seen_lower  <= {GPC_CANDS{1'b0}};
      seen_upper  <= {GPC_CANDS{1'b0}};
      tap_count   <= 32'd0;
      stall_count <= 32'd0;
    end else if (ctl_job_start) begin
      cand_data   <= {GPC_CANDS{1'b0}};
      seen_centre <= {GPC_CANDS{1'b0}};
      seen_lower  <= {GPC_CANDS{1'b0}};
      seen_upper  <= {GPC_CANDS{1'b0}};
      tap_count   <= 32'd0;
      stall_count <= 32'd0;
    end else if (!flush) begin
      if (det_tap_valid) begin
        cand_data[det_tap_cand] <= 1'b1;
        tap_count               <= tap_count + 32'd1;
      end
      if (det_tap_ctr_valid) begin
        seen_centre[det_tap_ctr_cand] <= 1'b1;
      end
      if (det_tap_lo_valid) begin
        seen_lower[det_tap_lo_cand] <= 1'b1;
      end
      if (det_tap_hi_valid) begin
        seen_upper[det_tap_hi_cand] <= 1'b1;
      end
      if (state == ST_RUN && !gpc_tap_ready && stall_count != 32'hFFFF_FFFF) begin
        stall_count <= stall_count + 32'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (det_tap_ctr_valid) begin
      stat_centre[det_tap_ctr_cand] <= det_tap_stat;
    end
    if (det_tap_lo_valid) begin
      stat_lower[det_tap_lo_cand] <= det_tap_stat;
    end
    if (det_tap_hi_valid) begin
      stat_upper[det_tap_hi_cand] <= det_tap_stat;
    end
  end

  // candidates with data
  reg [6:0] data_total;
  reg [6:0] data_count;
  integer n;

  always @(*) begin
    data_total = 7'd0;
    for (n = 0; n < GPC_CANDS; n = n + 1) begin
      data_total = data_total + {6'd0, cand_data[n]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_count <= 7'd0;
    end else begin
      data_count <= data_total;
    end
  end

  // combination
  wire         res_en;
  wire [  5:0] res_addr;
  wire [143:0] res_wdata;
  wire         best_valid;
  wire [  5:0] best_cand;
  wire [ 63:0] best_stat;
  wire [ 63:0] best_next;
  wire [  4:0] best_k;
  wire [  4:0] best_phase;
  wire         dft_sat;

  mgn_gpc_comb u_comb (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .start      (comb_start),
      .cfg_nh     (cfg_nh),
      .cfg_m      (cfg_m),
      .cfg_len20  (cfg_len20),
      .cfg_cand_n (cfg_cand_n),
      .cfg_overlay(cfg_overlay),
      .cand_data  (cand_data),
      .lag_en     (comb_lag_en),
      .lag_addr   (comb_lag_addr),
      .lag_rdata  (lag_rdata),
      .res_en     (res_en),
      .res_addr   (res_addr),
      .res_wdata  (res_wdata),
      .done       (comb_done),
      .best_valid (best_valid),
      .best_cand  (best_cand),
      .best_stat  (best_stat),
      .best_next  (best_next),
      .best_k     (best_k),
      .best_phase (best_phase),
      .dft_sat    (dft_sat)
  );

  mgn_ram_1p #(
      .WIDTH (GPC_RES_W),
      .DEPTH (GPC_CANDS),
      .ADDR_W(GPC_CAND_IDX_W)
  ) u_result (
      .clk  (clk),
      .rst_n(core_rst_n),
      .en   (res_en || res_rd_en),
      .we   (res_en),
      .addr (res_en ? res_addr : reg_res_sel),
      .wdata(res_wdata),
      .rdata(res_rdata)
  );

  // report words 28 to 31
  reg [63:0] rpt_stat;
  reg [63:0] rpt_cell;
  reg [63:0] rpt_extra;
  reg [63:0] rpt_last;

  wire [GPC_CAND_W-1:0] best_entry = det_tap_cands[GPC_CAND_W*best_cand+:GPC_CAND_W];
  wire [31:0] best_centre = seen_centre[best_cand] ? stat_centre[best_cand] : 32'd0;
  wire [31:0] best_lower = seen_lower[best_cand] ? stat_lower[best_cand] : 32'd0;
  wire [31:0] best_upper = seen_upper[best_cand] ? stat_upper[best_cand] : 32'd0;
  wire [1:0] best_ambiguity = {
    !cfg_nh && seen_upper[best_cand] && seen_centre[best_cand] && best_upper > best_centre,
    !cfg_nh && seen_lower[best_cand] && seen_centre[best_cand] && best_lower > best_centre
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_stat  <= 64'd0;
      rpt_cell  <= 64'd0;
      rpt_extra <= 64'd0;
      rpt_last  <= 64'd0;
    end else if (ctl_job_start || ctl_job_abort) begin
      rpt_stat  <= 64'd0;
      rpt_cell  <= 64'd0;
      rpt_extra <= 64'd0;
      rpt_last  <= 64'd0;
    end else if (state == ST_FINISH && best_valid) begin
      rpt_stat <= best_stat;
      rpt_cell <= {
        cfg_detector,
        dft_sat,
        lag_sat,
        best_ambiguity[1],
        best_ambiguity[0],
        1'b1,
        3'd0,
        best_phase,
        3'd0,
        best_k,
        2'd0,
        best_cand,
        1'b0,
        best_entry[GPC_CAND_PLANE_LSB+:7],
        1'b0,
        best_entry[GPC_CAND_BIN_LSB+:7],
        3'd0,
        best_entry[GPC_CAND_POINT_LSB+:13]
      };
      if (cfg_nh) begin
        rpt_extra <= best_next;
        rpt_last  <= best_stat - best_next;
      end else begin
        rpt_extra <= {best_upper, best_lower};
        rpt_last  <= {25'd0, data_count, best_centre};
      end
    end
  end

  always @(*) begin
    case (ctl_rpt_idx)
      5'd28:   gpc_rpt_word = rpt_stat;
      5'd29:   gpc_rpt_word = rpt_cell;
      5'd30:   gpc_rpt_word = rpt_extra;
      5'd31:   gpc_rpt_word = rpt_last;
      default: gpc_rpt_word = 64'd0;
    endcase
  end

  // register window
  // a candidate without data shows no grid statistics either
  wire sel_data = cand_data[reg_res_sel];
  wire [2:0] sel_seen = {
    seen_upper[reg_res_sel], seen_lower[reg_res_sel], seen_centre[reg_res_sel]
  } & {3{sel_data}};
  wire [31:0] sel_centre = sel_seen[0] ? stat_centre[reg_res_sel] : 32'd0;
  wire [31:0] sel_lower = sel_seen[1] ? stat_lower[reg_res_sel] : 32'd0;
  wire [31:0] sel_upper = sel_seen[2] ? stat_upper[reg_res_sel] : 32'd0;
  wire [1:0] sel_ambiguity = {
    !cfg_nh && sel_seen[2] && sel_seen[0] && sel_upper > sel_centre,
    !cfg_nh && sel_seen[1] && sel_seen[0] && sel_lower > sel_centre
  };

  mgn_gpc_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_rb_req    (ctl_rb_req),
      .ctl_rb_write  (ctl_rb_write),
      .ctl_rb_addr   (ctl_rb_addr),
      .ctl_rb_wdata  (ctl_rb_wdata),
      .gpc_rb_ack    (gpc_rb_ack),
      .gpc_rb_rdata  (gpc_rb_rdata),
      .gpc_rb_err    (gpc_rb_err),
      .gpc_cand_table(gpc_cand_table),
      .reg_lag_shift (reg_lag_shift),
      .reg_res_sel   (reg_res_sel),
      .unit_idle     (gpc_idle),
      .result_valid  (result_valid),
      .result_count  (cfg_cand_n),
      .result_lag_sat(lag_sat),
      .result_dft_sat(dft_sat),
      .stall_count   (stall_count),
      .tap_count     (tap_count),
      .sel_data      (sel_data),
      .sel_amb_lo    (sel_ambiguity[0]),
      .sel_amb_hi    (sel_ambiguity[1]),
      .sel_seen      (sel_seen),
      .sel_centre    (sel_centre),
      .sel_lower     (sel_lower),
      .sel_upper     (sel_upper),
      .res_rd_en     (res_rd_en),
      .res_rdata     (res_rdata)
  );

  wire unused_inputs = ^{ctl_job_seq, fifo_overflow, follow_done[1]};

endmodule
