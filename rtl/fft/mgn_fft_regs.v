// Register window, saturation counts and pass timing of the engine
module mgn_fft_regs (
    input  wire        clk,
    input  wire        rst_n,
    // register bus
    input  wire        ctl_rb_req,
    input  wire        ctl_rb_write,
    input  wire [11:0] ctl_rb_addr,
    output reg         fft_rb_ack,
    output reg  [31:0] fft_rb_rdata,
    output reg         fft_rb_err,
    // job
    input  wire        job_start,
    input  wire        job_active,
    input  wire        idle,
    input  wire [ 1:0] half_ready,
    input  wire        code_ready,
    input  wire [ 7:0] code_exp,
    input  wire [ 7:0] signal_exp,
    input  wire [ 3:0] signal_shift,
    // saturation events
    input  wire [25:0] bf_sat_count,
    input  wire [25:0] bf_sat_id,
    input  wire [ 5:0] tw_sat,
    input  wire [11:0] tw_sat_id,
    input  wire        conj_sat,
    input  wire [ 1:0] conj_sat_id,
    input  wire        prod_sat,
    input  wire [ 1:0] prod_sat_id,
    input  wire        exp_sat,
    input  wire [ 1:0] exp_sat_id,
    // frames
    input  wire        alloc_valid,
    input  wire [ 1:0] alloc_id,
    input  wire        done_valid,
    input  wire [ 1:0] done_id,
    input  wire        done_inv,
    input  wire        done_pass_end,
    input  wire [ 7:0] done_exp,
    output reg  [31:0] fft_sat_count
);

  localparam integer SLOTS = 4;
  localparam integer STAGES = 13;
  localparam integer TWIDDLES = 6;
  localparam integer EVENT_W = 6;
  localparam integer SETTLE = 4;
  localparam [31:0] COUNT_MAX = 32'hffff_ffff;

  localparam [11:0] ADDR_STATUS = 12'h000;
  localparam [11:0] ADDR_FWD_FRAMES = 12'h004;
  localparam [11:0] ADDR_INV_FRAMES = 12'h008;
  localparam [11:0] ADDR_EXPONENTS = 12'h00C;
  localparam [11:0] ADDR_SAT_COUNT = 12'h010;
  localparam [11:0] ADDR_FRAME_SAT = 12'h014;
  localparam [11:0] ADDR_PASS_COUNT = 12'h018;
  localparam [11:0] ADDR_PASS_FIRST = 12'h01C;
  localparam [11:0] ADDR_PASS_LAST = 12'h020;
  localparam [11:0] ADDR_PASS_MAX = 12'h024;

  // events per frame slot
  reg     [EVENT_W-1:0] slot_events   [0:SLOTS-1];
  reg     [EVENT_W-1:0] slot_events_s1[0:SLOTS-1];
  reg     [EVENT_W-1:0] job_events_s1;
  integer               slot;
  integer               source;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_events[slot] = {EVENT_W{1'b0}};
      for (source = 0; source < STAGES; source = source + 1) begin
        if (bf_sat_id[2*source+:2] == slot[1:0])
          slot_events[slot] = slot_events[slot] + {{(EVENT_W - 2) {1'b0}}, bf_sat_count[2*source+:2]};
      end
      for (source = 0; source < TWIDDLES; source = source + 1) begin
        if (tw_sat_id[2*source+:2] == slot[1:0])
          slot_events[slot] = slot_events[slot] + {{(EVENT_W - 1) {1'b0}}, tw_sat[source]};
      end
      if (conj_sat_id == slot[1:0])
        slot_events[slot] = slot_events[slot] + {{(EVENT_W - 1) {1'b0}}, conj_sat};
      if (prod_sat_id == slot[1:0])
        slot_events[slot] = slot_events[slot] + {{(EVENT_W - 1) {1'b0}}, prod_sat};
      if (exp_sat_id == slot[1:0])
        slot_events[slot] = slot_events[slot] + {{(EVENT_W - 1) {1'b0}}, exp_sat};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) slot_events_s1[slot] <= {EVENT_W{1'b0}};
      job_events_s1 <= {EVENT_W{1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) slot_events_s1[slot] <= slot_events[slot];
      job_events_s1 <= slot_events[0] + slot_events[1] + slot_events[2] + slot_events[3];
    end
  end

  // counters
  reg [31:0] slot_count[0:SLOTS-1];
  reg [31:0] frame_sat;
  reg [SETTLE-1:0] settle_valid;
  reg [1:0] settle_id[0:SETTLE-1];
  reg [31:0] fwd_frames;
  reg [31:0] inv_frames;
  reg [7:0] last_exp;
  reg [31:0] cycle_count;
  reg [31:0] pass_count;
  reg [31:0] pass_first;
  reg [31:0] pass_last;
  reg [31:0] pass_max;
  reg [31:0] pass_stamp;
  wire [32:0] sat_sum = {1'b0, fft_sat_count} + {27'd0, job_events_s1};
  wire [31:0] pass_interval = cycle_count - pass_stamp;

  function [31:0] add_events(input [31:0] count, input [EVENT_W-1:0] events);
    reg [32:0] sum;
    begin
      sum = {1'b0, count} + {27'd0, events};
      add_events = sum[32] ? COUNT_MAX : sum[31:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_sat_count <= 32'd0;
      for (slot = 0; slot < SLOTS; slot = slot + 1) slot_count[slot] <= 32'd0;
      for (slot = 0; slot < SETTLE; slot = slot + 1) settle_id[slot] <= 2'd0;
      frame_sat    <= 32'd0;
      settle_valid <= {SETTLE{1'b0}};
      fwd_frames   <= 32'd0;
      inv_frames   <= 32'd0;
      last_exp     <= 8'd0;
      cycle_count  <= 32'd0;
      pass_count   <= 32'd0;
      pass_first   <= 32'd0;
      pass_last    <= 32'd0;
      pass_max     <= 32'd0;
      pass_stamp   <= 32'd0;
    end else begin
      // saturation
      fft_sat_count <= job_start ? 32'd0 : sat_sum[32] ? COUNT_MAX : sat_sum[31:0];
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (alloc_valid && alloc_id == slot[1:0]) slot_count[slot] <= 32'd0;
        else slot_count[slot] <= add_events(slot_count[slot], slot_events_s1[slot]);
      end

      // a frame's own count is final a few cycles after its last cell
      settle_valid <= {settle_valid[SETTLE-2:0], done_valid};
      settle_id[0] <= done_id;
      for (slot = 1; slot < SETTLE; slot = slot + 1) settle_id[slot] <= settle_id[slot-1];
      if (settle_valid[SETTLE-1]) frame_sat <= slot_count[settle_id[SETTLE-1]];

      // frames and passes
      cycle_count <= job_start ? 32'd0 : cycle_count + 1'b1;
      if (job_start) begin
        fwd_frames <= 32'd0;
        inv_frames <= 32'd0;
        pass_count <= 32'd0;
        pass_first <= 32'd0;
        pass_last  <= 32'd0;
        pass_max   <= 32'd0;
        pass_stamp <= 32'd0;
        frame_sat  <= 32'd0;
      end else if (done_valid) begin
        if (done_inv) begin
          inv_frames <= inv_frames + 1'b1;
          last_exp   <= done_exp;
        end else begin
          fwd_frames <= fwd_frames + 1'b1;
        end
        if (done_inv && done_pass_end) begin
          pass_count <= pass_count + 1'b1;
          pass_stamp <= cycle_count;
          if (pass_count == 32'd0) begin
            pass_first <= cycle_count;
          end else begin
            pass_last <= pass_interval;
            if (pass_interval > pass_max) pass_max <= pass_interval;
          end
        end
      end
    end
  end

  // register read
  reg [31:0] read_value;
  reg        read_hit;

  always @(*) begin
    read_hit = 1'b1;
    case (ctl_rb_addr)
      ADDR_STATUS: read_value = {27'd0, half_ready, code_ready, job_active, idle};
      ADDR_FWD_FRAMES: read_value = fwd_frames;
      ADDR_INV_FRAMES: read_value = inv_frames;
      ADDR_EXPONENTS: read_value = {4'd0, signal_shift, signal_exp, code_exp, last_exp};
      ADDR_SAT_COUNT: read_value = fft_sat_count;
      ADDR_FRAME_SAT: read_value = frame_sat;
      ADDR_PASS_COUNT: read_value = pass_count;
      ADDR_PASS_FIRST: read_value = pass_first;
      ADDR_PASS_LAST: read_value = pass_last;
      ADDR_PASS_MAX: read_value = pass_max;
      default: begin
        read_value = 32'd0;
        read_hit   = 1'b0;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_rb_ack   <= 1'b0;
      fft_rb_rdata <= 32'd0;
      fft_rb_err   <= 1'b0;
    end else begin
      fft_rb_ack   <= ctl_rb_req;
      fft_rb_err   <= ctl_rb_req & (ctl_rb_write | ~read_hit);
      fft_rb_rdata <= (ctl_rb_req && !ctl_rb_write && read_hit) ? read_value : 32'd0;
    end
  end

endmodule
