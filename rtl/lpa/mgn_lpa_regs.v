// Loop-assist register window: configuration, per-channel coefficients and
// status, event registers, counters, the interrupt and the generation bumps
// that OVERRIDE changes request. Every access is
// answered in the next cycle.
module mgn_lpa_regs (
    input  wire         clk,
    input  wire         rst_n,
    // register bus
    input  wire         ctl_rb_req,
    input  wire         ctl_rb_write,
    input  wire [ 11:0] ctl_rb_addr,
    input  wire [ 31:0] ctl_rb_wdata,
    output reg          lpa_rb_ack,
    output reg  [ 31:0] lpa_rb_rdata,
    output reg          lpa_rb_err,
    output wire         lpa_irq,
    // configuration
    output wire         cfg_hold,
    output wire [ 23:0] cfg_override,
    output wire [767:0] cfg_carr_k,
    output wire [767:0] cfg_carr_f,
    output wire [767:0] cfg_code_k,
    output wire [767:0] cfg_spm,
    output wire [ 14:0] cfg_pl_on,
    output wire [ 14:0] cfg_pl_off,
    output wire [  2:0] cfg_pl_shift,
    output wire [  3:0] cfg_cn_log2w,
    output wire [ 15:0] cfg_cn_on,
    output wire [ 15:0] cfg_cn_off,
    output wire [  7:0] cfg_bs_min,
    output wire         cfg_epoch_en,
    output reg          epoch_arm,
    output wire [ 47:0] cfg_epoch_start,
    output wire [ 31:0] cfg_epoch_period,
    output reg          broken_clear,
    output reg          ho_go,
    output wire [  4:0] cfg_ho_ch,
    output wire [  2:0] cfg_ho_peak,
    output wire [ 31:0] cfg_ho_seq,
    output wire [ 23:0] cfg_ho_margin,
    output wire [ 31:0] cfg_ho_ratio,
    // generation bumps
    output reg          lpa_gen_bump,
    output reg  [  4:0] lpa_gen_bump_ch,
    // events
    input  wire         event_pop,
    input  wire         event_stale,
    input  wire         event_gap,
    input  wire         event_lock,
    input  wire         event_loss,
    input  wire         event_cn_loss,
    input  wire [  4:0] event_ch,
    input  wire         event_bitsync,
    input  wire [  4:0] event_bitsync_ch,
    input  wire         event_side_peak,
    input  wire         event_drop,
    input  wire         event_epoch,
    input  wire         event_broken,
    input  wire         event_ho_done,
    input  wire         event_ho_err,
    // status
    input  wire [  5:0] queue_level,
    input  wire [  5:0] queue_high,
    input  wire [ 47:0] epoch_next,
    input  wire [ 47:0] epoch_last,
    input  wire [ 31:0] epoch_count,
    input  wire         epoch_armed,
    input  wire         epoch_broken,
    input  wire         ho_busy,
    input  wire [  3:0] ho_result,
    input  wire [ 47:0] ho_tick,
    input  wire [ 19:0] ho_chip,
    input  wire [ 31:0] ho_code_phase,
    input  wire [ 31:0] ho_code_freq,
    input  wire [ 31:0] ho_carr_freq,
    input  wire [  3:0] kept_complete,
    input  wire [  3:0] kept_job,
    input  wire [127:0] kept_seq,
    input  wire [ 23:0] status_seen,
    input  wire [ 95:0] status_gen,
    input  wire [ 23:0] status_plock,
    input  wire [ 23:0] status_clock,
    input  wire [ 23:0] status_bitsync,
    input  wire [119:0] status_bs_ms,
    input  wire [383:0] status_cn0,
    input  wire [359:0] status_lock_avg,
    input  wire [239:0] status_spm
);

  `include "mgn_defs.vh"
  `include "mgn_lpa_defs.vh"

  localparam integer COUNT_W = 16;

  reg     [LPA_IRQ_BITS-1:0] reg_irq_status_q;
  reg     [LPA_IRQ_BITS-1:0] reg_irq_enable_q;
  reg                        reg_hold_q;
  reg     [MGN_CHANNELS-1:0] reg_override_q;
  reg     [MGN_CHANNELS-1:0] reg_bump_pending_q;
  reg     [  LPA_LOCK_W-1:0] reg_pl_on_q;
  reg     [  LPA_LOCK_W-1:0] reg_pl_off_q;
  reg     [             2:0] reg_pl_shift_q;
  reg     [             3:0] reg_cn_log2w_q;
  reg     [    LPA_BS_W-1:0] reg_bs_min_q;
  reg     [            31:0] reg_cn_cfg_q;
  reg     [MGN_CHANNELS-1:0] reg_lock_evt_q;
  reg     [MGN_CHANNELS-1:0] reg_loss_evt_q;
  reg     [MGN_CHANNELS-1:0] reg_cnloss_evt_q;
  reg     [MGN_CHANNELS-1:0] reg_bitsync_evt_q;
  reg     [     COUNT_W-1:0] reg_drop_count_q;
  reg     [     COUNT_W-1:0] reg_stale_count_q;
  reg     [     COUNT_W-1:0] reg_gap_count_q;
  reg     [            31:0] reg_dump_count_q;
  reg                        reg_epoch_en_q;
  reg     [            31:0] reg_epoch_period_q;
  reg     [  MGN_TICK_W-1:0] reg_epoch_start_q;
  reg     [    MGN_CH_W-1:0] reg_ho_ch_q;
  reg     [  LPA_PEAK_W-1:0] reg_ho_peak_q;
  reg     [            31:0] reg_ho_seq_q;
  reg     [LPA_MARGIN_W-1:0] reg_ho_margin_q;
  reg     [            31:0] reg_ho_ratio_q;
  reg     [    MGN_CH_W-1:0] reg_ho_last_ch_q;
  reg     [            31:0] reg_carr_k_q       [0:MGN_CHANNELS-1];
  reg     [            31:0] reg_carr_f_q       [0:MGN_CHANNELS-1];
  reg     [            31:0] reg_code_k_q       [0:MGN_CHANNELS-1];
  reg     [            31:0] reg_spm_cfg_q      [0:MGN_CHANNELS-1];

  reg     [            31:0] reg_rdata;
  reg                        reg_err;
  reg                        reg_writable;

  wire                       reg_write;
  wire    [             4:0] reg_ch;
  wire                       reg_ch_ok;
  wire    [             4:0] reg_array;
  wire    [MGN_CHANNELS-1:0] reg_bump_sent;
  wire    [MGN_CHANNELS-1:0] reg_bump_request;
  wire    [MGN_CHANNELS-1:0] reg_override_next;
  wire    [LPA_IRQ_BITS-1:0] reg_irq_set;
  wire    [MGN_CHANNELS-1:0] reg_clear_bits;
  wire    [MGN_CHANNELS-1:0] reg_lock_set;
  wire    [MGN_CHANNELS-1:0] reg_loss_set;
  wire    [MGN_CHANNELS-1:0] reg_cnloss_set;
  wire    [MGN_CHANNELS-1:0] reg_bitsync_set;

  reg     [    MGN_CH_W-1:0] reg_bump_pick;
  reg                        reg_bump_any;

  integer                    index;

  // sticky channel events: a new event wins over a clearing write
  function [MGN_CHANNELS-1:0] event_next;
    input [MGN_CHANNELS-1:0] current;
    input clear;
    input [MGN_CHANNELS-1:0] clear_bits;
    input [MGN_CHANNELS-1:0] event_set;
    begin
      event_next = (current & ~(clear ? clear_bits : {MGN_CHANNELS{1'b0}})) | event_set;
    end
  endfunction

  function [COUNT_W-1:0] count_next;
    input [COUNT_W-1:0] count;
    input event_valid;
    begin
      count_next = (event_valid && count != {COUNT_W{1'b1}}) ? count + 1'b1 : count;
    end
  endfunction

  genvar channel;

  assign reg_write = ctl_rb_req & ctl_rb_write;
  assign reg_ch = ctl_rb_addr[6:2];
  assign reg_ch_ok = (reg_ch < MGN_CHANNELS[4:0]);
  assign reg_array = ctl_rb_addr[11:7];

  // configuration outputs
  assign cfg_hold = reg_hold_q;
  assign cfg_override = reg_override_q;
  assign cfg_pl_on = reg_pl_on_q;
  assign cfg_pl_off = reg_pl_off_q;
  assign cfg_pl_shift = reg_pl_shift_q;
  assign cfg_cn_log2w = reg_cn_log2w_q;
  assign cfg_bs_min = reg_bs_min_q;
  assign cfg_cn_on = reg_cn_cfg_q[15:0];
  assign cfg_cn_off = reg_cn_cfg_q[31:16];
  assign cfg_epoch_en = reg_epoch_en_q;
  assign cfg_epoch_start = reg_epoch_start_q;
  assign cfg_epoch_period = reg_epoch_period_q;
  assign cfg_ho_ch = reg_ho_ch_q;
  assign cfg_ho_peak = reg_ho_peak_q;
  assign cfg_ho_seq = reg_ho_seq_q;
  assign cfg_ho_margin = reg_ho_margin_q;
  assign cfg_ho_ratio = reg_ho_ratio_q;

  generate
    for (channel = 0; channel < MGN_CHANNELS; channel = channel + 1) begin : g_cfg
      assign cfg_carr_k[channel*32+:32] = reg_carr_k_q[channel];
      assign cfg_carr_f[channel*32+:32] = reg_carr_f_q[channel];
      assign cfg_code_k[channel*32+:32] = reg_code_k_q[channel];
      assign cfg_spm[channel*32+:32] = reg_spm_cfg_q[channel];
    end
  endgenerate

  // interrupt
  assign reg_irq_set = {
    event_side_peak,
    event_drop,
    event_broken,
    event_epoch,
    event_ho_err,
    event_ho_done,
    event_bitsync,
    event_cn_loss,
    event_loss,
    event_lock
  };
  assign lpa_irq = |(reg_irq_status_q & reg_irq_enable_q);

  // channel events
  assign reg_clear_bits = ctl_rb_wdata[MGN_CHANNELS-1:0];
  assign reg_lock_set = {{(MGN_CHANNELS - 1) {1'b0}}, event_lock} << event_ch;
  assign reg_loss_set = {{(MGN_CHANNELS - 1) {1'b0}}, event_loss} << event_ch;
  assign reg_cnloss_set = {{(MGN_CHANNELS - 1) {1'b0}}, event_cn_loss} << event_ch;
  assign reg_bitsync_set = {{(MGN_CHANNELS - 1) {1'b0}}, event_bitsync} << event_bitsync_ch;

  // generation bumps, lowest pending channel first
  assign reg_override_next = (reg_write && ctl_rb_addr == LPA_REG_OVERRIDE)
      ? ctl_rb_wdata[MGN_CHANNELS-1:0] : reg_override_q;
  assign reg_bump_request = reg_override_next ^ reg_override_q;
  assign reg_bump_sent = {{(MGN_CHANNELS - 1) {1'b0}}, reg_bump_any} << reg_bump_pick;

  always @(*) begin
    reg_bump_any  = 1'b0;
    reg_bump_pick = {MGN_CH_W{1'b0}};
    for (index = MGN_CHANNELS - 1; index >= 0; index = index - 1) begin
      if (reg_bump_pending_q[index]) begin
        reg_bump_any  = 1'b1;
        reg_bump_pick = index[MGN_CH_W-1:0];
      end
    end
  end

  // read decode
  always @(*) begin
    reg_rdata = 32'd0;
    reg_err   = 1'b0;
    if (ctl_rb_addr >= LPA_REG_CARR_K) begin
      if (!reg_ch_ok) begin
        reg_err = 1'b1;
      end else begin
        case (reg_array)
          5'd2: reg_rdata = reg_carr_k_q[reg_ch];
          5'd3: reg_rdata = reg_carr_f_q[reg_ch];
          5'd4: reg_rdata = reg_code_k_q[reg_ch];
          5'd5: begin
            reg_rdata = {
              status_cn0[reg_ch*LPA_CN_W+:LPA_CN_W],
              status_gen[reg_ch*MGN_GEN_W+:MGN_GEN_W],
              3'd0,
              status_bs_ms[reg_ch*LPA_EPOCH_W+:LPA_EPOCH_W],
              status_seen[reg_ch],
              status_bitsync[reg_ch],
              status_clock[reg_ch],
              status_plock[reg_ch]
            };
          end
          5'd6: begin
            reg_rdata = {17'd0, status_lock_avg[reg_ch*LPA_LOCK_W+:LPA_LOCK_W]};
          end
          5'd7: reg_rdata = reg_spm_cfg_q[reg_ch];
          5'd8: begin
            reg_rdata = {22'd0, status_spm[reg_ch*LPA_SPM_STATUS_W+:LPA_SPM_STATUS_W]};
          end
          default: reg_err = 1'b1;
        endcase
      end
    end else begin
      case (ctl_rb_addr)
        LPA_REG_IRQ_STATUS: reg_rdata = {{(32 - LPA_IRQ_BITS) {1'b0}}, reg_irq_status_q};
        LPA_REG_IRQ_ENABLE: reg_rdata = {{(32 - LPA_IRQ_BITS) {1'b0}}, reg_irq_enable_q};
        LPA_REG_OVERRIDE: reg_rdata = {8'd0, reg_override_q};
        LPA_REG_PL_CFG: reg_rdata = {1'b0, reg_pl_off_q, 1'b0, reg_pl_on_q};
        LPA_REG_LOCK_CFG:
        reg_rdata = {8'd0, reg_bs_min_q, 4'd0, reg_cn_log2w_q, 5'd0, reg_pl_shift_q};
        LPA_REG_CN_CFG: reg_rdata = reg_cn_cfg_q;
        LPA_REG_LOCK_EVT: reg_rdata = {8'd0, reg_lock_evt_q};
        LPA_REG_LOSS_EVT: reg_rdata = {8'd0, reg_loss_evt_q};
        LPA_REG_CNLOSS_EVT: reg_rdata = {8'd0, reg_cnloss_evt_q};
        LPA_REG_BITSYNC_EVT: reg_rdata = {8'd0, reg_bitsync_evt_q};
        LPA_REG_DROP_COUNT: reg_rdata = {16'd0, reg_drop_count_q};
        LPA_REG_STALE_COUNT: reg_rdata = {16'd0, reg_stale_count_q};
        LPA_REG_GAP_COUNT: reg_rdata = {16'd0, reg_gap_count_q};
        LPA_REG_DUMP_COUNT: reg_rdata = reg_dump_count_q;
        LPA_REG_QUEUE: reg_rdata = {18'd0, queue_high, 2'd0, queue_level};
        LPA_REG_CTRL: reg_rdata = {31'd0, reg_hold_q};
        LPA_REG_EPOCH_CTRL: reg_rdata = {31'd0, reg_epoch_en_q};
        LPA_REG_EPOCH_PERIOD: reg_rdata = reg_epoch_period_q;
        LPA_REG_EPOCH_START_LO: reg_rdata = reg_epoch_start_q[31:0];
        LPA_REG_EPOCH_START_HI: reg_rdata = {16'd0, reg_epoch_start_q[47:32]};
        LPA_REG_EPOCH_NEXT_LO: reg_rdata = epoch_next[31:0];
        LPA_REG_EPOCH_NEXT_HI: reg_rdata = {16'd0, epoch_next[47:32]};
        LPA_REG_EPOCH_LAST_LO: reg_rdata = epoch_last[31:0];
        LPA_REG_EPOCH_LAST_HI: reg_rdata = {16'd0, epoch_last[47:32]};
        LPA_REG_EPOCH_COUNT: reg_rdata = epoch_count;
        LPA_REG_EPOCH_STATUS: reg_rdata = {30'd0, epoch_armed, epoch_broken};
        LPA_REG_HO_CTRL: reg_rdata = {21'd0, reg_ho_peak_q, 3'd0, reg_ho_ch_q};
        LPA_REG_HO_SEQ: reg_rdata = reg_ho_seq_q;
        LPA_REG_HO_MARGIN: reg_rdata = {8'd0, reg_ho_margin_q};
        LPA_REG_HO_RATIO: reg_rdata = reg_ho_ratio_q;
        LPA_REG_HO_STATUS: reg_rdata = {19'd0, reg_ho_last_ch_q, ho_result, 3'd0, ho_busy};
        LPA_REG_HO_TICK_LO: reg_rdata = ho_tick[31:0];
        LPA_REG_HO_TICK_HI: reg_rdata = {16'd0, ho_tick[47:32]};
        LPA_REG_HO_CHIP: reg_rdata = {12'd0, ho_chip};
        LPA_REG_HO_CODE_PHASE: reg_rdata = ho_code_phase;
        LPA_REG_HO_CODE_FREQ: reg_rdata = ho_code_freq;
        LPA_REG_HO_CARR_FREQ: reg_rdata = ho_carr_freq;
        LPA_REG_RPT_KEPT: reg_rdata = {24'd0, kept_job, kept_complete};
        LPA_REG_RPT_SEQ, LPA_REG_RPT_SEQ + 12'h4, LPA_REG_RPT_SEQ + 12'h8, LPA_REG_RPT_SEQ + 12'hC:
        reg_rdata = kept_seq[ctl_rb_addr[3:2]*32+:32];
        default: reg_err = 1'b1;
      endcase
    end
  end

  // read-only addresses
  always @(*) begin
    case (ctl_rb_addr)
      LPA_REG_DROP_COUNT, LPA_REG_STALE_COUNT, LPA_REG_GAP_COUNT, LPA_REG_DUMP_COUNT, LPA_REG_QUEUE,
      LPA_REG_EPOCH_NEXT_LO, LPA_REG_EPOCH_NEXT_HI, LPA_REG_EPOCH_LAST_LO, LPA_REG_EPOCH_LAST_HI,
      LPA_REG_EPOCH_COUNT, LPA_REG_HO_STATUS, LPA_REG_HO_TICK_LO, LPA_REG_HO_TICK_HI, LPA_REG_HO_CHIP,
      LPA_REG_HO_CODE_PHASE, LPA_REG_HO_CODE_FREQ, LPA_REG_HO_CARR_FREQ, LPA_REG_RPT_KEPT,
      LPA_REG_RPT_SEQ, LPA_REG_RPT_SEQ + 12'h4, LPA_REG_RPT_SEQ + 12'h8, LPA_REG_RPT_SEQ + 12'hC:
      reg_writable = 1'b0;
      default:
      reg_writable = (ctl_rb_addr < LPA_REG_CARR_K)
          || (reg_array != 5'd5 && reg_array != 5'd6 && reg_array != 5'd8);
    endcase
  end

  // bus answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpa_rb_ack   <= 1'b0;
      lpa_rb_rdata <= 32'd0;
      lpa_rb_err   <= 1'b0;
    end else begin
      lpa_rb_ack   <= ctl_rb_req;
      lpa_rb_rdata <= (ctl_rb_req && !ctl_rb_write && !reg_err) ? reg_rdata : 32'd0;
      lpa_rb_err   <= ctl_rb_req & (reg_err | (ctl_rb_write & ~reg_writable));
    end
  end

  // registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_irq_status_q   <= {LPA_IRQ_BITS{1'b0}};
      reg_irq_enable_q   <= {LPA_IRQ_BITS{1'b0}};
      reg_hold_q         <= 1'b0;
      reg_override_q     <= {MGN_CHANNELS{1'b0}};
      reg_bump_pending_q <= {MGN_CHANNELS{1'b0}};
      reg_pl_on_q        <= LPA_PL_CFG_RESET[14:0];
      reg_pl_off_q       <= LPA_PL_CFG_RESET[30:16];
      reg_pl_shift_q     <= LPA_LOCK_CFG_RESET[2:0];
      reg_cn_log2w_q     <= LPA_LOCK_CFG_RESET[11:8];
      reg_bs_min_q       <= LPA_LOCK_CFG_RESET[23:16];
      reg_cn_cfg_q       <= LPA_CN_CFG_RESET;
      reg_lock_evt_q     <= {MGN_CHANNELS{1'b0}};
      reg_loss_evt_q     <= {MGN_CHANNELS{1'b0}};
      reg_cnloss_evt_q   <= {MGN_CHANNELS{1'b0}};
      reg_bitsync_evt_q  <= {MGN_CHANNELS{1'b0}};
      reg_drop_count_q   <= {COUNT_W{1'b0}};
      reg_stale_count_q  <= {COUNT_W{1'b0}};
      reg_gap_count_q    <= {COUNT_W{1'b0}};
      reg_dump_count_q   <= 32'd0;
      reg_epoch_en_q     <= 1'b0;
      reg_epoch_period_q <= LPA_EPOCH_PERIOD_RESET;
      reg_epoch_start_q  <= {MGN_TICK_W{1'b0}};
      reg_ho_ch_q        <= {MGN_CH_W{1'b0}};
      reg_ho_peak_q      <= {LPA_PEAK_W{1'b0}};
      reg_ho_seq_q       <= 32'd0;
      reg_ho_margin_q    <= LPA_HO_MARGIN_RESET;
      reg_ho_ratio_q     <= LPA_HO_RATIO_RESET;
      reg_ho_last_ch_q   <= {MGN_CH_W{1'b0}};
      for (index = 0; index < MGN_CHANNELS; index = index + 1) begin
        reg_carr_k_q[index]  <= 32'd0;
        reg_carr_f_q[index]  <= 32'd0;
        reg_code_k_q[index]  <= 32'd0;
        reg_spm_cfg_q[index] <= 32'd0;
      end
      epoch_arm       <= 1'b0;
      broken_clear    <= 1'b0;
      ho_go           <= 1'b0;
      lpa_gen_bump    <= 1'b0;
      lpa_gen_bump_ch <= {MGN_CH_W{1'b0}};
    end else begin
      epoch_arm    <= 1'b0;
      broken_clear <= 1'b0;
      ho_go        <= 1'b0;

      // configuration writes
      if (reg_write && !reg_err && reg_writable) begin
        case (ctl_rb_addr)
          LPA_REG_IRQ_ENABLE:     reg_irq_enable_q <= ctl_rb_wdata[LPA_IRQ_BITS-1:0];
          LPA_REG_OVERRIDE:       reg_override_q <= ctl_rb_wdata[MGN_CHANNELS-1:0];
          LPA_REG_CTRL:           reg_hold_q <= ctl_rb_wdata[0];
          LPA_REG_PL_CFG: begin
            reg_pl_on_q  <= ctl_rb_wdata[14:0];
            reg_pl_off_q <= ctl_rb_wdata[30:16];
          end
          LPA_REG_LOCK_CFG: begin
            reg_pl_shift_q <= ctl_rb_wdata[2:0];
            reg_cn_log2w_q <= ctl_rb_wdata[11:8];
            reg_bs_min_q   <= ctl_rb_wdata[23:16];
          end
          LPA_REG_CN_CFG:         reg_cn_cfg_q <= ctl_rb_wdata;
          LPA_REG_EPOCH_CTRL: begin
            reg_epoch_en_q <= ctl_rb_wdata[0];
            epoch_arm      <= ctl_rb_wdata[0] & ~reg_epoch_en_q;
          end
          LPA_REG_EPOCH_PERIOD:   reg_epoch_period_q <= ctl_rb_wdata;
          LPA_REG_EPOCH_START_LO: reg_epoch_start_q[31:0] <= ctl_rb_wdata;
          LPA_REG_EPOCH_START_HI: reg_epoch_start_q[47:32] <= ctl_rb_wdata[15:0];
          LPA_REG_EPOCH_STATUS:   broken_clear <= ctl_rb_wdata[0];
          LPA_REG_HO_CTRL: begin
            reg_ho_ch_q   <= ctl_rb_wdata[4:0];
            reg_ho_peak_q <= ctl_rb_wdata[10:8];
            if (ctl_rb_wdata[31] && !ho_busy) begin
              ho_go            <= 1'b1;
              reg_ho_last_ch_q <= ctl_rb_wdata[4:0];
            end
          end
          LPA_REG_HO_SEQ:         reg_ho_seq_q <= ctl_rb_wdata;
          LPA_REG_HO_MARGIN:      reg_ho_margin_q <= ctl_rb_wdata[LPA_MARGIN_W-1:0];
          LPA_REG_HO_RATIO:       reg_ho_ratio_q <= ctl_rb_wdata;
          default: begin
          end
        endcase
        if (ctl_rb_addr >= LPA_REG_CARR_K) begin
          case (reg_array)
            5'd2: reg_carr_k_q[reg_ch] <= ctl_rb_wdata;
            5'd3: reg_carr_f_q[reg_ch] <= ctl_rb_wdata & 32'h0F0F_FFFF;
            5'd4: reg_code_k_q[reg_ch] <= ctl_rb_wdata;
            5'd7: reg_spm_cfg_q[reg_ch] <= ctl_rb_wdata & 32'h00FF_FF01;
            default: begin
            end
          endcase
        end
      end

      // sticky status: a new event wins over a clearing write
      reg_irq_status_q <= (reg_irq_status_q
          & ~((reg_write && ctl_rb_addr == LPA_REG_IRQ_STATUS)
              ? ctl_rb_wdata[LPA_IRQ_BITS-1:0] : {LPA_IRQ_BITS{1'b0}}))
          | reg_irq_set;
      reg_lock_evt_q <= event_next(
          reg_lock_evt_q, reg_write && ctl_rb_addr == LPA_REG_LOCK_EVT, reg_clear_bits, reg_lock_set
      );
      reg_loss_evt_q <= event_next(
          reg_loss_evt_q, reg_write && ctl_rb_addr == LPA_REG_LOSS_EVT, reg_clear_bits, reg_loss_set
      );
      reg_cnloss_evt_q <= event_next(
          reg_cnloss_evt_q,
          reg_write && ctl_rb_addr == LPA_REG_CNLOSS_EVT,
          reg_clear_bits,
          reg_cnloss_set
      );
      reg_bitsync_evt_q <= event_next(
          reg_bitsync_evt_q,
          reg_write && ctl_rb_addr == LPA_REG_BITSYNC_EVT,
          reg_clear_bits,
          reg_bitsync_set
      );

      // saturating counters
      reg_drop_count_q <= count_next(reg_drop_count_q, event_drop);
      reg_stale_count_q <= count_next(reg_stale_count_q, event_stale);
      reg_gap_count_q <= count_next(reg_gap_count_q, event_gap);
      if (event_pop && reg_dump_count_q != 32'hFFFF_FFFF) begin
        reg_dump_count_q <= reg_dump_count_q + 1'b1;
      end

      // generation bumps
      reg_bump_pending_q <= (reg_bump_pending_q & ~reg_bump_sent) | reg_bump_request;
      lpa_gen_bump       <= reg_bump_any;
      lpa_gen_bump_ch    <= reg_bump_pick;
    end
  end

endmodule
