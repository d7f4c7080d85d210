// Snapshot unit: capture, two replay readers, four RAM banks and the register window.
// Each bank has one port. Capture always gets its bank, reader 0 comes next and
// reader 1 last; a reader that loses a bank retries in the next cycle.

module mgn_snap (
    input  wire        clk_core,
    input  wire        core_rst_n,
    input  wire        ctl_rb_req,
    input  wire        ctl_rb_write,
    input  wire [11:0] ctl_rb_addr,
    input  wire [31:0] ctl_rb_wdata,
    output wire        snap_rb_ack,
    output wire [31:0] snap_rb_rdata,
    output wire        snap_rb_err,
    input  wire        ctl_job_abort,
    input  wire        fe_a_out_valid,
    input  wire [ 7:0] fe_a_out_i,
    input  wire [ 7:0] fe_a_out_q,
    input  wire [47:0] fe_a_out_tick,
    input  wire        fe_a_out_gap,
    input  wire [ 1:0] fe_a_rate,
    input  wire        fe_b_out_valid,
    input  wire [ 7:0] fe_b_out_i,
    input  wire [ 7:0] fe_b_out_q,
    input  wire [47:0] fe_b_out_tick,
    input  wire        fe_b_out_gap,
    input  wire [ 1:0] fe_b_rate,
    input  wire        wipe_rd_req,
    input  wire [47:0] wipe_rd_tick,
    input  wire [23:0] wipe_rd_len,
    input  wire        wipe_rd_cancel,
    input  wire        wipe_rd_ready,
    output wire        snap_rd0_valid,
    output wire [ 1:0] snap_rd0_i,
    output wire [ 1:0] snap_rd0_q,
    output wire        snap_rd0_last,
    output wire [ 1:0] snap_rd0_err,
    input  wire        icm_rd_req,
    input  wire [47:0] icm_rd_tick,
    input  wire [23:0] icm_rd_len,
    input  wire        icm_rd_cancel,
    input  wire        icm_rd_ready,
    output wire        snap_rd1_valid,
    output wire [ 1:0] snap_rd1_i,
    output wire [ 1:0] snap_rd1_q,
    output wire        snap_rd1_last,
    output wire [ 1:0] snap_rd1_err,
    output wire        snap_evt,
    output wire        snap_idle
);

  `include "mgn_defs.vh"

  localparam integer BANKS = 4;
  localparam integer BANK_DEPTH = 8192;
  localparam integer BANK_ADDR_W = 13;

  localparam [11:0] REG_CTRL = 12'h000;
  localparam [11:0] REG_THRESH = 12'h004;
  localparam [11:0] REG_STATUS = 12'h008;
  localparam [11:0] REG_EVENTS = 12'h00C;
  localparam [11:0] REG_SESSION_LO = 12'h010;
  localparam [11:0] REG_SESSION_HI = 12'h014;
  localparam [11:0] REG_WRAP_LO = 12'h018;
  localparam [11:0] REG_WRAP_HI = 12'h01C;
  localparam [11:0] REG_LAST_LO = 12'h020;
  localparam [11:0] REG_LAST_HI = 12'h024;
  localparam [11:0] REG_WR_PTR = 12'h028;
  localparam [11:0] REG_RD0_STATUS = 12'h030;
  localparam [11:0] REG_RD1_STATUS = 12'h034;
  localparam [11:0] REG_RD1_TICK_LO = 12'h040;
  localparam [11:0] REG_RD1_TICK_HI = 12'h044;
  localparam [11:0] REG_RD1_LEN = 12'h048;
  localparam [11:0] REG_RD1_CTRL = 12'h04C;
  localparam [11:0] REG_RD1_CMD = 12'h050;
  localparam [11:0] REG_RD1_COUNT = 12'h054;
  localparam [11:0] REG_RD1_SIG = 12'h058;

  localparam [7:0] THRESH_RESET = 8'h10;

  // register state
  reg         snap_enable_q;
  reg         snap_mode_q;
  reg         snap_stream_q;
  reg  [ 7:0] snap_thresh_q;
  reg  [ 3:0] snap_events_q;
  reg  [15:0] snap_session_hold_q;
  reg  [15:0] snap_wrap_hold_q;
  reg  [15:0] snap_last_hold_q;
  reg  [47:0] snap_rd1_tick_q;
  reg  [23:0] snap_rd1_len_q;
  reg         snap_rd1_sink_q;
  reg  [23:0] snap_rd1_count_q;
  reg  [31:0] snap_rd1_sig_q;

  wire        rb_write = ctl_rb_req && ctl_rb_write;
  wire        rb_read = ctl_rb_req && !ctl_rb_write;
  wire        write_ctrl = rb_write && (ctl_rb_addr == REG_CTRL);
  wire        write_cmd = rb_write && (ctl_rb_addr == REG_RD1_CMD);
  wire        cfg_arm = write_ctrl && ctl_rb_wdata[0] && !snap_enable_q;
  wire        cfg_stop = write_ctrl && !ctl_rb_wdata[0];
  wire        reg_rd1_start = write_cmd && ctl_rb_wdata[0];
  wire        reg_rd1_cancel = write_cmd && ctl_rb_wdata[1];

  // capture
  wire        cap_wr_en;
  wire [14:0] cap_wr_addr;
  wire [31:0] cap_wr_data;
  wire        cap_running;
  wire        cap_session;
  wire        cap_rearm_wait;
  wire        cap_written;
  wire        cap_wrapped;
  wire        cap_full;
  wire        cap_stream;
  wire [ 1:0] cap_rate;
  wire [ 3:0] cap_tick_step;
  wire [15:0] cap_tag;
  wire [47:0] cap_t0;
  wire [47:0] cap_last_tick;
  wire [47:0] cap_oldest_tick;
  wire [47:0] cap_wrap_tick;
  wire [14:0] cap_wr_ptr;
  wire        cap_start;
  wire        cap_evt_full;
  wire        cap_evt_restart;

  mgn_snap_capture u_capture (
      .clk            (clk_core),
      .rst_n          (core_rst_n),
      .fe_a_out_valid (fe_a_out_valid),
      .fe_a_out_i     (fe_a_out_i),
      .fe_a_out_q     (fe_a_out_q),
      .fe_a_out_tick  (fe_a_out_tick),
      .fe_a_out_gap   (fe_a_out_gap),
      .fe_a_rate      (fe_a_rate),
      .fe_b_out_valid (fe_b_out_valid),
      .fe_b_out_i     (fe_b_out_i),
      .fe_b_out_q     (fe_b_out_q),
      .fe_b_out_tick  (fe_b_out_tick),
      .fe_b_out_gap   (fe_b_out_gap),
      .fe_b_rate      (fe_b_rate),
      .cfg_thresh     (snap_thresh_q),
      .cfg_arm        (cfg_arm),
      .cfg_stop       (cfg_stop),
      .cfg_mode       (ctl_rb_wdata[1]),
      .cfg_stream     (ctl_rb_wdata[2]),
      .cap_wr_en      (cap_wr_en),
      .cap_wr_addr    (cap_wr_addr),
      .cap_wr_data    (cap_wr_data),
      .cap_running    (cap_running),
      .cap_session    (cap_session),
      .cap_rearm_wait (cap_rearm_wait),
      .cap_written    (cap_written),
      .cap_wrapped    (cap_wrapped),
      .cap_full       (cap_full),
      .cap_stream     (cap_stream),
      .cap_rate       (cap_rate),
      .cap_tick_step  (cap_tick_step),
      .cap_tag        (cap_tag),
      .cap_t0         (cap_t0),
      .cap_last_tick  (cap_last_tick),
      .cap_oldest_tick(cap_oldest_tick),
      .cap_wrap_tick  (cap_wrap_tick),
      .cap_wr_ptr     (cap_wr_ptr),
      .cap_start      (cap_start),
      .cap_evt_full   (cap_evt_full),
      .cap_evt_restart(cap_evt_restart)
  );

  // readers
  wire [127:0] bank_rdata;
  wire         rd0_want;
  wire [ 14:0] rd0_addr;
  wire         rd0_grant;
  wire         rd0_busy;
  wire         rd0_waiting;
  wire [ 23:0] rd0_remain;
  wire [  1:0] rd0_last_err;
  wire         rd1_want;
  wire [ 14:0] rd1_addr;
  wire         rd1_grant;
  wire         rd1_busy;
  wire         rd1_waiting;
  wire [ 23:0] rd1_remain;
  wire [  1:0] rd1_last_err;
  wire         rd1_ready = snap_rd1_sink_q || icm_rd_ready;

  mgn_snap_reader u_reader0 (
      .clk            (clk_core),
      .rst_n          (core_rst_n),
      .req            (wipe_rd_req),
      .req_tick       (wipe_rd_tick),
      .req_len        (wipe_rd_len),
      .cancel         (wipe_rd_cancel | ctl_job_abort),
      .out_valid      (snap_rd0_valid),
      .out_ready      (wipe_rd_ready),
      .out_i          (snap_rd0_i),
      .out_q          (snap_rd0_q),
      .out_last       (snap_rd0_last),
      .out_err        (snap_rd0_err),
      .cap_running    (cap_running),
      .cap_session    (cap_session),
      .cap_rearm_wait (cap_rearm_wait),
      .cap_written    (cap_written),
      .cap_t0         (cap_t0),
      .cap_tick_step  (cap_tick_step),
      .cap_last_tick  (cap_last_tick),
      .cap_oldest_tick(cap_oldest_tick),
      .cap_start      (cap_start),
      .rd_want        (rd0_want),
      .rd_addr        (rd0_addr),
      .rd_grant       (rd0_grant),
      .bank_rdata     (bank_rdata),
      .busy           (rd0_busy),
      .waiting        (rd0_waiting),
      .remain         (rd0_remain),
      .last_err       (rd0_last_err)
  );

  mgn_snap_reader u_reader1 (
      .clk            (clk_core),
      .rst_n          (core_rst_n),
      .req            (icm_rd_req | reg_rd1_start),
      .req_tick       (reg_rd1_start ? snap_rd1_tick_q : icm_rd_tick),
      .req_len        (reg_rd1_start ? snap_rd1_len_q : icm_rd_len),
      .cancel         (icm_rd_cancel | reg_rd1_cancel),
      .out_valid      (snap_rd1_valid),
      .out_ready      (rd1_ready),
      .out_i          (snap_rd1_i),
      .out_q          (snap_rd1_q),
      .out_last       (snap_rd1_last),
      .out_err        (snap_rd1_err),
      .cap_running    (cap_running),
      .cap_session    (cap_session),
      .cap_rearm_wait (cap_rearm_wait),
      .cap_written    (cap_written),
      .cap_t0         (cap_t0),
      .cap_tick_step  (cap_tick_step),
      .cap_last_tick  (cap_last_tick),
      .cap_oldest_tick(cap_oldest_tick),
      .cap_start      (cap_start),
      .rd_want        (rd1_want),
      .rd_addr        (rd1_addr),
      .rd_grant       (rd1_grant),
      .bank_rdata     (bank_rdata),
      .busy           (rd1_busy),
      .waiting        (rd1_waiting),
      .remain         (rd1_remain),
      .last_err       (rd1_last_err)
  );

  // bank arbitration
  wire [1:0] cap_bank = cap_wr_addr[1:0];
  wire [1:0] rd0_bank = rd0_addr[1:0];
  wire [1:0] rd1_bank = rd1_addr[1:0];

  assign rd0_grant = !(cap_wr_en && cap_bank == rd0_bank);
  assign rd1_grant = !(cap_wr_en && cap_bank == rd1_bank) && !(rd0_want && rd0_bank == rd1_bank);

  wire [BANKS-1:0] bank_en;
  wire [BANKS-1:0] bank_we;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire bank_cap = cap_wr_en && (cap_bank == bank);
      wire bank_rd0 = rd0_want && rd0_grant && (rd0_bank == bank);
      wire bank_rd1 = rd1_want && rd1_grant && (rd1_bank == bank);
      wire [BANK_ADDR_W-1:0] bank_addr = bank_cap ? cap_wr_addr[14:2] :
          bank_rd0 ? rd0_addr[14:2] : rd1_addr[14:2];

      assign bank_en[bank] = bank_cap || bank_rd0 || bank_rd1;
      assign bank_we[bank] = bank_cap;

      mgn_ram_1p #(
          .WIDTH (32),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_ADDR_W)
      ) u_ram (
          .clk  (clk_core),
          .rst_n(core_rst_n),
          .en   (bank_en[bank]),
          .we   (bank_we[bank]),
          .addr (bank_addr),
          .wdata(cap_wr_data),
          .rdata(bank_rdata[bank*32+:32])
      );
    end
  endgenerate

  // events
  wire        rd0_err_evt = (snap_rd0_err != 2'd0);
  wire        rd1_err_evt = (snap_rd1_err != 2'd0);
  reg         snap_evt_q;

  // register read mux
  reg  [31:0] read_data;
  reg         read_hit;
  reg         read_only;

  always @(*) begin
    read_data = 32'd0;
    read_hit  = 1'b1;
    read_only = 1'b1;
    case (ctl_rb_addr)
      REG_CTRL: begin
        read_data[2:0] = {snap_stream_q, snap_mode_q, snap_enable_q};
        read_only      = 1'b0;
      end
      REG_THRESH: begin
        read_data[7:0] = snap_thresh_q;
        read_only      = 1'b0;
      end
      REG_STATUS: begin
        read_data[0]     = cap_running;
        read_data[1]     = cap_session;
        read_data[2]     = cap_wrapped;
        read_data[3]     = cap_full;
        read_data[5:4]   = cap_rate;
        read_data[6]     = cap_stream;
        read_data[31:16] = cap_tag;
      end
      REG_EVENTS: begin
        read_data[3:0] = snap_events_q;
        read_only      = 1'b0;
      end
      REG_SESSION_LO: read_data = cap_t0[31:0];
      REG_SESSION_HI: read_data[15:0] = snap_session_hold_q;
      REG_WRAP_LO:    read_data = cap_wrap_tick[31:0];
      REG_WRAP_HI:    read_data[15:0] = snap_wrap_hold_q;
      REG_LAST_LO:    read_data = cap_last_tick[31:0];
      REG_LAST_HI:    read_data[15:0] = snap_last_hold_q;
      REG_WR_PTR: begin
        read_data[14:0] = cap_wr_ptr;
        read_data[16]   = cap_written;
      end
      REG_RD0_STATUS: read_data = {rd0_remain, 2'b00, rd0_last_err, 2'b00, rd0_waiting, rd0_busy};
      REG_RD1_STATUS: read_data = {rd1_remain, 2'b00, rd1_last_err, 2'b00, rd1_waiting, rd1_busy};
      REG_RD1_TICK_LO: begin
        read_data = snap_rd1_tick_q[31:0];
        read_only = 1'b0;
      end
      REG_RD1_TICK_HI: begin
        read_data[15:0] = snap_rd1_tick_q[47:32];
        read_only       = 1'b0;
      end
      REG_RD1_LEN: begin
        read_data[23:0] = snap_rd1_len_q;
        read_only       = 1'b0;
      end
      REG_RD1_CTRL: begin
        read_data[0] = snap_rd1_sink_q;
        read_only    = 1'b0;
      end
      REG_RD1_CMD:    read_only = 1'b0;
      REG_RD1_COUNT:  read_data[23:0] = snap_rd1_count_q;
      REG_RD1_SIG:    read_data = snap_rd1_sig_q;
      default:        read_hit = 1'b0;
    endcase
  end

  wire        rb_fail = !read_hit || (ctl_rb_write && read_only);
  wire        rb_wr_ok = rb_write && !rb_fail;
  wire        rd1_take = snap_rd1_valid && rd1_ready;
  wire [31:0] rd1_sig_rot = {snap_rd1_sig_q[27:0], snap_rd1_sig_q[31:28]};

  reg         snap_rb_ack_q;
  reg  [31:0] snap_rb_rdata_q;
  reg         snap_rb_err_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      snap_rb_ack_q       <= 1'b0;
      snap_rb_rdata_q     <= 32'd0;
      snap_rb_err_q       <= 1'b0;
      snap_enable_q       <= 1'b0;
      snap_mode_q         <= 1'b0;
      snap_stream_q       <= 1'b0;
      snap_thresh_q       <= THRESH_RESET;
      snap_events_q       <= 4'd0;
      snap_session_hold_q <= 16'd0;
      snap_wrap_hold_q    <= 16'd0;
      snap_last_hold_q    <= 16'd0;
      snap_rd1_tick_q     <= 48'd0;
      snap_rd1_len_q      <= 24'd0;
      snap_rd1_sink_q     <= 1'b0;
      snap_rd1_count_q    <= 24'd0;
      snap_rd1_sig_q      <= 32'd0;
      snap_evt_q          <= 1'b0;
    end else begin
      snap_rb_ack_q   <= ctl_rb_req;
      snap_rb_err_q   <= ctl_rb_req && rb_fail;
      snap_rb_rdata_q <= (rb_read && !rb_fail) ? read_data : 32'd0;

      // tick halves
      if (rb_read && ctl_rb_addr == REG_SESSION_LO) snap_session_hold_q <= cap_t0[47:32];
      if (rb_read && ctl_rb_addr == REG_WRAP_LO) snap_wrap_hold_q <= cap_wrap_tick[47:32];
      if (rb_read && ctl_rb_addr == REG_LAST_LO) snap_last_hold_q <= cap_last_tick[47:32];

      // configuration
      if (rb_wr_ok) begin
        case (ctl_rb_addr)
          REG_CTRL: {snap_stream_q, snap_mode_q, snap_enable_q} <= ctl_rb_wdata[2:0];
          REG_THRESH: snap_thresh_q <= ctl_rb_wdata[7:0];
          REG_RD1_TICK_LO: snap_rd1_tick_q[31:0] <= ctl_rb_wdata;
          REG_RD1_TICK_HI: snap_rd1_tick_q[47:32] <= ctl_rb_wdata[15:0];
          REG_RD1_LEN: snap_rd1_len_q <= ctl_rb_wdata[23:0];
          REG_RD1_CTRL: snap_rd1_sink_q <= ctl_rb_wdata[0];
          default: ;
        endcase
      end

      // sticky events, a new event wins over the clearing write
      if (rb_wr_ok && ctl_rb_addr == REG_EVENTS) begin
        snap_events_q <= (snap_events_q & ~ctl_rb_wdata[3:0]) |
            {cap_evt_restart, rd1_err_evt, rd0_err_evt, cap_evt_full};
      end else begin
        snap_events_q <= snap_events_q | {cap_evt_restart, rd1_err_evt, rd0_err_evt, cap_evt_full};
      end
      snap_evt_q <= cap_evt_full || rd0_err_evt || rd1_err_evt;

      // reader 1 count and signature
      if (reg_rd1_start) begin
        snap_rd1_count_q <= 24'd0;
        snap_rd1_sig_q   <= 32'd0;
      end else if (rd1_take) begin
        snap_rd1_count_q <= snap_rd1_count_q + 24'd1;
        snap_rd1_sig_q   <= rd1_sig_rot ^ {28'd0, snap_rd1_q, snap_rd1_i};
      end
    end
  end

  assign snap_rb_ack   = snap_rb_ack_q;
  assign snap_rb_rdata = snap_rb_rdata_q;
  assign snap_rb_err   = snap_rb_err_q;
  assign snap_evt      = snap_evt_q;
  assign snap_idle     = !rd0_busy;

endmodule
