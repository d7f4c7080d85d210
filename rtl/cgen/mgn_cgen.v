// Code generator unit: job field latch, acquisition generator, code memory with its arbiter, and
// register window.

module mgn_cgen (
    input  wire          clk_core,
    input  wire          core_rst_n,
    input  wire          ctl_rb_req,
    input  wire          ctl_rb_write,
    input  wire [  11:0] ctl_rb_addr,
    input  wire [  31:0] ctl_rb_wdata,
    output wire          cgen_rb_ack,
    output wire [  31:0] cgen_rb_rdata,
    output wire          cgen_rb_err,
    input  wire          ctl_job_start,
    input  wire [1023:0] ctl_job_desc,
    input  wire          ctl_job_abort,
    input  wire          wipe_gen_load,
    input  wire [  19:0] wipe_gen_chip,
    input  wire          wipe_gen_step,
    input  wire          wipe_gen_mark,
    input  wire          wipe_gen_restore,
    output wire          cgen_acq_ready,
    output wire          cgen_acq_chip,
    output wire          cgen_acq_ovl,
    output wire          cgen_acq_slot,
    output wire          cgen_idle,
    input  wire [   7:0] trk_mem_req,
    input  wire [ 103:0] trk_mem_addr,
    input  wire [   7:0] trk_mem_seek,
    input  wire [  63:0] trk_mem_age,
    output wire [   7:0] cgen_mem_gnt,
    output wire [   7:0] cgen_mem_rvalid,
    output wire [  31:0] cgen_mem_rdata
);

  `include "mgn_defs.vh"

  localparam [MGN_RB_ADDR_W-1:0] REG_STATUS = 12'h000;
  localparam [MGN_RB_ADDR_W-1:0] REG_CHIP = 12'h004;
  localparam [MGN_RB_ADDR_W-1:0] REG_G1_STATE = 12'h008;
  localparam [MGN_RB_ADDR_W-1:0] REG_G2_STATE = 12'h00C;
  localparam [MGN_RB_ADDR_W-1:0] REG_L2C_SEL = 12'h010;
  localparam [MGN_RB_ADDR_W-1:0] REG_PERIOD = 12'h014;
  localparam [MGN_RB_ADDR_W-1:0] REG_MEM_ADDR = 12'h020;
  localparam [MGN_RB_ADDR_W-1:0] REG_MEM_DATA = 12'h024;
  localparam [MGN_RB_ADDR_W-1:0] REG_MEM_WAIT = 12'h028;
  localparam integer LANES = MGN_CMEM_REQS - 2;
  localparam integer REQ_W = 4;
  localparam [7:0] WAIT_MAX = 8'd255;
  localparam [1:0] L2C_BOTH = 2'd0;

  // descriptor fields
  wire [31:0] cgen_desc_ctrl = ctl_job_desc[MGN_DW_GEN_CTRL*32+:32];
  wire [19:0] cgen_desc_len = ctl_job_desc[MGN_DW_GEN_LEN*32+:20];
  wire [26:0] cgen_desc_g1_taps = ctl_job_desc[MGN_DW_G1_TAPS*32+:27];
  wire [26:0] cgen_desc_g1_init = ctl_job_desc[MGN_DW_G1_INIT*32+:27];
  wire [26:0] cgen_desc_g2_taps = ctl_job_desc[MGN_DW_G2_TAPS*32+:27];
  wire [26:0] cgen_desc_g2_init = ctl_job_desc[MGN_DW_G2_INIT*32+:27];
  wire [19:0] cgen_desc_g1_reset = ctl_job_desc[MGN_DW_G1_RESET*32+:20];
  wire [19:0] cgen_desc_overlay = ctl_job_desc[MGN_DW_OVERLAY*32+:20];
  wire [ 1:0] cgen_desc_slot_keep = cgen_desc_ctrl[MGN_GEN_SLOT_KEEP_LSB+:2];

  // job fields
  reg  [ 1:0] cgen_mode_q;
  reg  [ 1:0] cgen_l2c_sel_q;
  reg  [ 1:0] cgen_slot_keep_q;
  reg  [ 4:0] cgen_g1_len_q;
  reg  [ 4:0] cgen_g2_len_q;
  reg  [ 4:0] cgen_ovl_len_q;
  reg         cgen_ovl_en_q;
  reg         cgen_ovl_mem_q;
  reg  [19:0] cgen_code_last_q;
  reg  [26:0] cgen_g1_taps_q;
  reg  [26:0] cgen_g1_init_q;
  reg  [26:0] cgen_g2_taps_q;
  reg  [26:0] cgen_g2_init_q;
  reg  [19:0] cgen_g1_reset_q;
  reg  [19:0] cgen_overlay_q;
  reg         cgen_job_seen_q;
  reg  [ 1:0] cgen_l2c_sel_reg_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cgen_mode_q      <= 2'd0;
      cgen_l2c_sel_q   <= 2'd0;
      cgen_slot_keep_q <= MGN_SLOT_KEEP_ALL;
      cgen_g1_len_q    <= 5'd0;
      cgen_g2_len_q    <= 5'd0;
      cgen_ovl_len_q   <= 5'd0;
      cgen_ovl_en_q    <= 1'b0;
      cgen_ovl_mem_q   <= 1'b0;
      cgen_code_last_q <= 20'd0;
      cgen_g1_taps_q   <= 27'd0;
      cgen_g1_init_q   <= 27'd0;
      cgen_g2_taps_q   <= 27'd0;
      cgen_g2_init_q   <= 27'd0;
      cgen_g1_reset_q  <= 20'd0;
      cgen_overlay_q   <= 20'd0;
      cgen_job_seen_q  <= 1'b0;
    end else if (ctl_job_start) begin
      cgen_mode_q <= cgen_desc_ctrl[MGN_GEN_MODE_LSB+:2];
      cgen_l2c_sel_q <= (cgen_desc_slot_keep != MGN_SLOT_KEEP_ALL) ? L2C_BOTH : cgen_l2c_sel_reg_q;
      cgen_slot_keep_q <= cgen_desc_slot_keep;
      cgen_g1_len_q <= cgen_desc_ctrl[MGN_GEN_G1_LEN_LSB+:5];
      cgen_g2_len_q <= cgen_desc_ctrl[MGN_GEN_G2_LEN_LSB+:5];
      cgen_ovl_len_q <= cgen_desc_ctrl[MGN_GEN_OVL_LEN_LSB+:5];
      cgen_ovl_en_q <= cgen_desc_ctrl[MGN_GEN_OVL_EN];
      cgen_ovl_mem_q <= cgen_desc_ctrl[MGN_GEN_OVL_MEM];
      cgen_code_last_q <= cgen_desc_len;
      cgen_g1_taps_q <= cgen_desc_g1_taps;
      cgen_g1_init_q <= cgen_desc_g1_init;
      cgen_g2_taps_q <= cgen_desc_g2_taps;
      cgen_g2_init_q <= cgen_desc_g2_init;
      cgen_g1_reset_q <= cgen_desc_g1_reset;
      cgen_overlay_q <= cgen_desc_overlay;
      cgen_job_seen_q <= 1'b1;
    end
  end

  // code memory requests: acquisition, eight lanes, APB
  wire        acq_mem_req;
  wire [12:0] acq_mem_addr;
  wire [ 7:0] acq_mem_age;
  reg                      apb_pend_q;
  reg                      apb_write_q;
  reg  [             31:0] apb_wdata_q;
  reg  [              7:0] apb_age_q;
  reg  [   MGN_CMEM_AW-1:0] mem_addr_reg_q;
  wire [MGN_CMEM_REQS-1:0] mem_req = {apb_pend_q, trk_mem_req, acq_mem_req};
  wire [MGN_CMEM_REQS-1:0] mem_gnt;
  wire                     mem_gnt_any;
  reg  [MGN_CMEM_REQS-1:0] mem_read_s1;
  reg  [MGN_CMEM_REQS-1:0] mem_read_s2;
  reg                      apb_done_s1;
  reg                      apb_done_s2;
  wire [   MGN_CMEM_DW-1:0] mem_rdata;

  mgn_cgen_arb #(
      .REQS (MGN_CMEM_REQS),
      .PTR_W(REQ_W)
  ) u_arb (
      .clk      (clk_core),
      .rst_n    (core_rst_n),
      .req      (mem_req),
      .gnt      (mem_gnt),
      .gnt_any  (mem_gnt_any)
  );

  // granted address and the wait it ends with, the data following two cycles later
  reg     [MGN_CMEM_AW-1:0] mem_addr;
  reg     [            7:0] mem_age;
  reg                       mem_age_seek;
  integer                   lane;

  always @(*) begin
    mem_addr     = acq_mem_addr;
    mem_age      = acq_mem_age;
    mem_age_seek = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (mem_gnt[MGN_CMEM_REQ_LANE0+lane]) begin
        mem_addr     = trk_mem_addr[lane*MGN_CMEM_AW+:MGN_CMEM_AW];
        mem_age      = trk_mem_age[lane*8+:8];
        mem_age_seek = trk_mem_seek[lane];
      end
    end
    if (mem_gnt[MGN_CMEM_REQ_APB]) begin
      mem_addr = mem_addr_reg_q;
      mem_age  = apb_age_q;
    end
  end

  wire mem_write = mem_gnt[MGN_CMEM_REQ_APB] && apb_write_q;

  mgn_ram_1p #(
      .WIDTH (MGN_CMEM_DW),
      .DEPTH (MGN_CMEM_WORDS),
      .ADDR_W(MGN_CMEM_AW)
  ) u_mem (
      .clk  (clk_core),
      .rst_n(core_rst_n),
      .en   (mem_gnt_any),
      .we   (mem_write),
      .addr (mem_addr),
      .wdata(apb_wdata_q),
      .rdata(mem_rdata)
  );

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mem_read_s1 <= {MGN_CMEM_REQS{1'b0}};
      mem_read_s2 <= {MGN_CMEM_REQS{1'b0}};
      apb_done_s1 <= 1'b0;
      apb_done_s2 <= 1'b0;
    end else begin
      mem_read_s1 <= mem_write ? {MGN_CMEM_REQS{1'b0}} : mem_gnt;
      mem_read_s2 <= mem_read_s1;
      apb_done_s1 <= mem_gnt[MGN_CMEM_REQ_APB];
      apb_done_s2 <= apb_done_s1;
    end
  end

  assign cgen_mem_gnt    = mem_gnt[MGN_CMEM_REQ_LANE0+:LANES];
  assign cgen_mem_rvalid = mem_read_s2[MGN_CMEM_REQ_LANE0+:LANES];
  assign cgen_mem_rdata  = mem_rdata;

  // longest waits per requester class
  wire [8:0] mem_wait_full = {1'b0, mem_age} + 9'd2;
  wire [7:0] mem_wait = mem_wait_full[8] ? WAIT_MAX : mem_wait_full[7:0];
  reg  [7:0] wait_acq_q;
  reg  [7:0] wait_lane_q;
  reg  [7:0] wait_seek_q;
  reg  [7:0] wait_apb_q;
  wire [3:0] wait_clear;

  // per class: a grant of that class, then the field after a clear or a new maximum
  wire       seen_acq = mem_gnt[MGN_CMEM_REQ_ACQ];
  wire       seen_apb = mem_gnt[MGN_CMEM_REQ_APB];
  wire       seen_lanes = mem_gnt[MGN_CMEM_REQ_LANE0+:LANES] != {LANES{1'b0}};
  wire       seen_seek = seen_lanes && mem_age_seek;
  wire       seen_lane = seen_lanes && !mem_age_seek;

  // A grant in the cycle of a clear starts the field again from its own wait.
  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wait_acq_q  <= 8'd0;
      wait_lane_q <= 8'd0;
      wait_seek_q <= 8'd0;
      wait_apb_q  <= 8'd0;
    end else begin
      if (seen_acq && (wait_clear[0] || mem_wait > wait_acq_q)) begin
        wait_acq_q <= mem_wait;
      end else if (wait_clear[0]) begin
        wait_acq_q <= 8'd0;
      end
      if (seen_lane && (wait_clear[1] || mem_wait > wait_lane_q)) begin
        wait_lane_q <= mem_wait;
      end else if (wait_clear[1]) begin
        wait_lane_q <= 8'd0;
      end
      if (seen_seek && (wait_clear[2] || mem_wait > wait_seek_q)) begin
        wait_seek_q <= mem_wait;
      end else if (wait_clear[2]) begin
        wait_seek_q <= 8'd0;
      end
      if (seen_apb && (wait_clear[3] || mem_wait > wait_apb_q)) begin
        wait_apb_q <= mem_wait;
      end else if (wait_clear[3]) begin
        wait_apb_q <= 8'd0;
      end
    end
  end

  // acquisition generator
  wire        acq_ready;
  wire        acq_seeking;
  wire        acq_chip;
  wire        acq_ovl;
  wire        acq_slot;
  wire [19:0] acq_index;
  wire [10:0] acq_period;
  wire [26:0] acq_g1_state;
  wire [26:0] acq_g2_state;
  wire        cgen_both_codes = (cgen_mode_q == MGN_GEN_CMCL) && (cgen_l2c_sel_q == L2C_BOTH);

  mgn_cgen_core u_acq (
      .clk          (clk_core),
      .rst_n        (core_rst_n),
      .cfg_mode     (cgen_mode_q),
      .cfg_l2c_sel  (cgen_l2c_sel_q),
      .cfg_g1_len   (cgen_g1_len_q),
      .cfg_g2_len   (cgen_g2_len_q),
      .cfg_g1_taps  (cgen_g1_taps_q),
      .cfg_g1_init  (cgen_g1_init_q),
      .cfg_g2_taps  (cgen_g2_taps_q),
      .cfg_g2_init  (cgen_g2_init_q),
      .cfg_code_last(cgen_code_last_q),
      .cfg_g1_reset (cgen_g1_reset_q),
      .cfg_ovl_en   (cgen_ovl_en_q),
      .cfg_ovl_len  (cgen_ovl_len_q),
      .cfg_overlay  (cgen_overlay_q),
      .cfg_ovl_mem  (cgen_ovl_mem_q),
      .load         (wipe_gen_load),
      .load_chip    (wipe_gen_chip),
      .load_period  (11'd0),
      .step         (wipe_gen_step),
      .mark         (wipe_gen_mark),
      .restore      (wipe_gen_restore),
      .halt         (ctl_job_start | ctl_job_abort),
      .ready        (acq_ready),
      .seeking      (acq_seeking),
      .chip         (acq_chip),
      .ovl          (acq_ovl),
      .slot         (acq_slot),
      .index        (acq_index),
      .period       (acq_period),
      .g1_state     (acq_g1_state),
      .g2_state     (acq_g2_state),
      .mem_req      (acq_mem_req),
      .mem_addr     (acq_mem_addr),
      .mem_age      (acq_mem_age),
      .mem_gnt      (mem_gnt[MGN_CMEM_REQ_ACQ]),
      .mem_rvalid   (mem_read_s2[MGN_CMEM_REQ_ACQ]),
      .mem_rdata    (mem_rdata)
  );

  assign cgen_acq_ready = acq_ready;
  assign cgen_acq_chip  = acq_chip;
  assign cgen_acq_ovl   = acq_ovl;
  // The core keeps the slot of the last job until its next load, so the slot is masked by the
  // mode of the current job.
  assign cgen_acq_slot  = acq_slot && cgen_both_codes;
  assign cgen_idle      = !acq_seeking;

  // register window
  reg                     cgen_rb_ack_q;
  reg [MGN_RB_DATA_W-1:0] cgen_rb_rdata_q;
  reg                     cgen_rb_err_q;
  reg [MGN_RB_DATA_W-1:0] cgen_read_data;
  reg                     cgen_read_hit;
  reg                     cgen_read_only;

  always @(*) begin
    cgen_read_data = {MGN_RB_DATA_W{1'b0}};
    cgen_read_hit  = 1'b1;
    cgen_read_only = 1'b1;
    case (ctl_rb_addr)
      REG_STATUS: begin
        cgen_read_data[0]   = acq_ready;
        cgen_read_data[1]   = acq_seeking;
        cgen_read_data[2]   = cgen_job_seen_q;
        cgen_read_data[5:4] = cgen_mode_q;
        cgen_read_data[7:6] = cgen_l2c_sel_q;
        cgen_read_data[9:8] = cgen_slot_keep_q;
      end
      REG_CHIP: begin
        cgen_read_data[19:0]  = acq_index;
        cgen_read_data[20]    = cgen_acq_slot;
        cgen_read_data[21]    = acq_chip;
        cgen_read_data[22]    = acq_ovl;
        cgen_read_data[28:24] = acq_period[4:0];
      end
      REG_G1_STATE: cgen_read_data[26:0] = acq_g1_state;
      REG_G2_STATE: cgen_read_data[26:0] = acq_g2_state;
      REG_L2C_SEL: begin
        cgen_read_data[1:0] = cgen_l2c_sel_reg_q;
        cgen_read_only      = 1'b0;
      end
      REG_PERIOD: cgen_read_data[MGN_OVL_PERIOD_W-1:0] = acq_period;
      REG_MEM_ADDR: begin
        cgen_read_data[MGN_CMEM_AW-1:0] = mem_addr_reg_q;
        cgen_read_only                  = 1'b0;
      end
      REG_MEM_DATA: cgen_read_only = 1'b0;
      REG_MEM_WAIT: begin
        cgen_read_data = {wait_apb_q, wait_seek_q, wait_lane_q, wait_acq_q};
        cgen_read_only = 1'b0;
      end
      default:      cgen_read_hit = 1'b0;
    endcase
  end

  wire cgen_rb_fail = !cgen_read_hit || (ctl_rb_write && cgen_read_only);
  wire cgen_rb_write_ok = ctl_rb_req && ctl_rb_write && !cgen_rb_fail;

  // A MEM_DATA access is answered when its turn at the memory comes and its data is back.
  wire cgen_data_access = ctl_rb_req && !cgen_rb_fail && (ctl_rb_addr == REG_MEM_DATA);

  wire wait_write = cgen_rb_write_ok && (ctl_rb_addr == REG_MEM_WAIT);
  assign wait_clear[0] = wait_write && (ctl_rb_wdata[7:0] != 8'd0);
  assign wait_clear[1] = wait_write && (ctl_rb_wdata[15:8] != 8'd0);
  assign wait_clear[2] = wait_write && (ctl_rb_wdata[23:16] != 8'd0);
  assign wait_clear[3] = wait_write && (ctl_rb_wdata[31:24] != 8'd0);

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cgen_rb_ack_q      <= 1'b0;
      cgen_rb_rdata_q    <= {MGN_RB_DATA_W{1'b0}};
      cgen_rb_err_q      <= 1'b0;
      cgen_l2c_sel_reg_q <= 2'd0;
      mem_addr_reg_q     <= {MGN_CMEM_AW{1'b0}};
      apb_pend_q         <= 1'b0;
      apb_write_q        <= 1'b0;
      apb_wdata_q        <= 32'd0;
      apb_age_q          <= 8'd0;
    end else begin
      cgen_rb_ack_q <= (ctl_rb_req && !cgen_data_access) || apb_done_s2;
      cgen_rb_err_q <= ctl_rb_req && cgen_rb_fail;
      if (apb_done_s2) begin
        cgen_rb_rdata_q <= apb_write_q ? {MGN_RB_DATA_W{1'b0}} : mem_rdata;
      end else begin
        cgen_rb_rdata_q <= (ctl_rb_req && !ctl_rb_write && !cgen_rb_fail) ?
            cgen_read_data : {MGN_RB_DATA_W{1'b0}};
      end
      if (cgen_rb_write_ok && ctl_rb_addr == REG_L2C_SEL) begin
        cgen_l2c_sel_reg_q <= ctl_rb_wdata[1:0];
      end

      // memory port
      if (cgen_data_access) begin
        apb_pend_q  <= 1'b1;
        apb_write_q <= ctl_rb_write;
        apb_wdata_q <= ctl_rb_wdata;
        apb_age_q   <= 8'd0;
      end else if (mem_gnt[MGN_CMEM_REQ_APB]) begin
        apb_pend_q <= 1'b0;
      end else if (apb_pend_q && apb_age_q != WAIT_MAX) begin
        apb_age_q <= apb_age_q + 8'd1;
      end
      if (cgen_rb_write_ok && ctl_rb_addr == REG_MEM_ADDR) begin
        mem_addr_reg_q <= ctl_rb_wdata[MGN_CMEM_AW-1:0];
      end else if (mem_gnt[MGN_CMEM_REQ_APB]) begin
        mem_addr_reg_q <= mem_addr_reg_q + 1'b1;
      end
    end
  end

  assign cgen_rb_ack   = cgen_rb_ack_q;
  assign cgen_rb_rdata = cgen_rb_rdata_q;
  assign cgen_rb_err   = cgen_rb_err_q;

endmodule
