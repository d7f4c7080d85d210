// Epoch count and dump boundaries of one lane's three channels. In the slot
// cycle of a channel it numbers the epoch that begins, decides whether the
// sample opens or closes a dump, picks the sample's data-wipe sign and
// builds the fields that a closing dump carries.

module mgn_trk_epoch (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] slot,
    input  wire        take,
    input  wire        running,
    input  wire        epoch_begin,
    input  wire [ 4:0] dump_ms_field,
    input  wire        data_wipe,
    input  wire [19:0] data_bits,
    input  wire [ 3:0] gen,
    input  wire [47:0] tick,
    input  wire        gap,
    input  wire        slewed,
    input  wire        boc,
    input  wire        start_valid,
    input  wire [ 1:0] start_slot,
    input  wire        start_pilot,
    input  wire [ 4:0] start_epoch_field,
    input  wire        sync_valid,
    input  wire [ 1:0] sync_slot,
    input  wire [ 4:0] sync_ms,
    output wire        window,
    output wire        new_dump,
    output wire        close,
    output wire        negate,
    output wire [72:0] meta,
    input  wire [ 1:0] rd_slot,
    output wire        rd_bitsync,
    output wire [ 4:0] rd_edge
);

  `include "mgn_defs.vh"
  `include "mgn_trk_defs.vh"

  localparam integer LANE_CH = 3;
  localparam [4:0] MS_LAST = 5'd19;

  reg        pilot_q    [0:LANE_CH-1];
  reg [ 4:0] num_q      [0:LANE_CH-1];
  reg        bitsync_q  [0:LANE_CH-1];
  reg [ 4:0] edge_q     [0:LANE_CH-1];
  reg        window_q   [0:LANE_CH-1];
  reg [ 4:0] ms_q       [0:LANE_CH-1];
  reg [19:0] data_copy_q[0:LANE_CH-1];
  reg        data_wipe_q[0:LANE_CH-1];
  reg        aligned_q  [0:LANE_CH-1];
  reg        gap_pend_q [0:LANE_CH-1];
  reg        jump_q     [0:LANE_CH-1];
  reg [ 3:0] dump_gen_q [0:LANE_CH-1];
  reg [47:0] last_tick_q[0:LANE_CH-1];
  reg [ 4:0] epoch_ms_q [0:LANE_CH-1];
  reg [ 4:0] epoch_cap_q[0:LANE_CH-1];

  // most epochs per dump for an epoch length, so that a dump stays within 20 ms
  function [4:0] epoch_cap(input [4:0] length);
    begin
      case (length)
        5'd1: epoch_cap = 5'd20;
        5'd2: epoch_cap = 5'd10;
        5'd3: epoch_cap = 5'd6;
        5'd4: epoch_cap = 5'd5;
        5'd5: epoch_cap = 5'd4;
        5'd6: epoch_cap = 5'd3;
        5'd7, 5'd8, 5'd9, 5'd10: epoch_cap = 5'd2;
        default: epoch_cap = 5'd1;
      endcase
    end
  endfunction

  wire [4:0] start_epoch_ms = (start_epoch_field == 5'd0) ? 5'd1 :
      ((start_epoch_field > TRK_EPOCH_MS_MAX[4:0]) ? TRK_EPOCH_MS_MAX[4:0] : start_epoch_field);

  // epoch number and dump length
  wire [4:0] ms_clamped = (dump_ms_field == 5'd0) ? 5'd1 :
      ((dump_ms_field > TRK_MS_MAX[4:0]) ? TRK_MS_MAX[4:0] : dump_ms_field);
  wire [4:0] cap = `TRK_PICK3(epoch_cap_q, slot);
  wire [4:0] dump_ms = (ms_clamped > cap) ? cap : ms_clamped;
  wire [4:0] num = `TRK_PICK3(num_q, slot);
  wire epoch = epoch_begin && running;
  wire [4:0] num_next = !epoch ? num : ((num == MS_LAST) ? 5'd0 : num + 5'd1);
  wire on_edge = `TRK_PICK3(bitsync_q, slot) && (num_next == `TRK_PICK3(edge_q, slot));

  // dump boundaries
  wire was_open = `TRK_PICK3(window_q, slot);
  wire [4:0] ms_inc = `TRK_PICK3(ms_q, slot) + 5'd1;
  wire opening = epoch && !was_open;
  wire closing = epoch && was_open && ((ms_inc >= dump_ms) || on_edge);
  wire fresh = opening || closing;
  wire [4:0] ms_next = fresh ? 5'd0 : (epoch ? ms_inc : `TRK_PICK3(ms_q, slot));

  // data-wipe sign of the sample
  wire [19:0] bits = fresh ? data_bits : `TRK_PICK3(data_copy_q, slot);
  wire [31:0] bits_wide = {12'd0, bits};
  wire wipe = fresh ? data_wipe : `TRK_PICK3(data_wipe_q, slot);

  // fields of the closing dump
  wire [4:0] flags = {
    `TRK_PICK3(jump_q, slot),
    `TRK_PICK3(pilot_q, slot),
    `TRK_PICK3(data_wipe_q, slot),
    `TRK_PICK3(aligned_q, slot),
    `TRK_PICK3(gap_pend_q, slot)
  };
  wire [4:0] epoch_ms = `TRK_PICK3(epoch_ms_q, slot);
  wire [9:0] true_ms = {5'd0, ms_inc} * {5'd0, epoch_ms};
  wire unused_true_ms = ^true_ms[9:5];

  integer ch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ch = 0; ch < LANE_CH; ch = ch + 1) begin
        pilot_q[ch]     <= 1'b0;
        num_q[ch]       <= 5'd0;
        bitsync_q[ch]   <= 1'b0;
        edge_q[ch]      <= 5'd0;
        window_q[ch]    <= 1'b0;
        ms_q[ch]        <= 5'd0;
        data_copy_q[ch] <= 20'd0;
        data_wipe_q[ch] <= 1'b0;
        aligned_q[ch]   <= 1'b0;
        gap_pend_q[ch]  <= 1'b0;
        jump_q[ch]      <= 1'b0;
        dump_gen_q[ch]  <= 4'd0;
        last_tick_q[ch] <= 48'd0;
        epoch_ms_q[ch]  <= 5'd1;
        epoch_cap_q[ch] <= 5'd20;
      end
    end else begin
      if (take) begin
        last_tick_q[slot] <= tick;
        num_q[slot]       <= num_next;
        window_q[slot]    <= was_open || opening;
        ms_q[slot]        <= ms_next;
        if (fresh) begin
          data_copy_q[slot] <= data_bits;
          data_wipe_q[slot] <= data_wipe;
          aligned_q[slot]   <= on_edge || (epoch_ms != 5'd1);
          dump_gen_q[slot]  <= gen;
        end
        if (closing) begin
          gap_pend_q[slot] <= gap;
        end else begin
          gap_pend_q[slot] <= `TRK_PICK3(gap_pend_q, slot) || gap;
        end
        if (fresh) begin
          jump_q[slot] <= slewed;
        end else if (was_open && slewed) begin
          jump_q[slot] <= 1'b1;
        end
      end

      if (sync_valid) begin
        bitsync_q[sync_slot] <= 1'b1;
        edge_q[sync_slot]    <= sync_ms;
      end

      if (start_valid) begin
        pilot_q[start_slot]     <= start_pilot;
        num_q[start_slot]       <= 5'd0;
        bitsync_q[start_slot]   <= 1'b0;
        window_q[start_slot]    <= 1'b0;
        ms_q[start_slot]        <= 5'd0;
        gap_pend_q[start_slot]  <= 1'b0;
        jump_q[start_slot]      <= 1'b0;
        epoch_ms_q[start_slot]  <= start_epoch_ms;
        epoch_cap_q[start_slot] <= epoch_cap(start_epoch_ms);
      end
    end
  end

  assign window = was_open || opening;
  assign new_dump = fresh;
  assign close = closing;
  assign negate = wipe && bits_wide[ms_next];
  assign meta = {
    num_next,
    `TRK_PICK3(last_tick_q, slot),
    true_ms[4:0],
    boc,
    ms_inc,
    flags,
    `TRK_PICK3(dump_gen_q, slot)
  };
  assign rd_bitsync = `TRK_PICK3(bitsync_q, rd_slot);
  assign rd_edge = `TRK_PICK3(edge_q, rd_slot);

endmodule
