// Channel page words of one lane's three channels: the words firmware
// writes, the frequency words that the loop assist and hand-offs also write,
// and the read-only FREQ_TICK, REFUSE and JUMP_TICK. The memory and
// subcarrier checks of a start or hand-off, which REFUSE records, sit here too.

module mgn_trk_page (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        wr_en,
    input  wire [ 1:0] wr_slot,
    input  wire [ 4:0] wr_word,
    input  wire [31:0] wr_data,
    input  wire        nco_valid,
    input  wire [ 1:0] nco_slot,
    input  wire [31:0] nco_carr_freq,
    input  wire [31:0] nco_code_freq,
    input  wire        ho_valid,
    input  wire [ 1:0] ho_slot,
    input  wire [31:0] ho_carr_freq,
    input  wire [31:0] ho_code_freq,
    input  wire        take,
    input  wire [ 1:0] take_slot,
    input  wire [31:0] take_tick,
    input  wire        jump_begin,
    input  wire        refused_valid,
    input  wire [ 1:0] refused_slot,
    input  wire [ 3:0] refused_reason,
    input  wire        jump_refused,
    input  wire [ 1:0] jump_slot,
    input  wire [ 1:0] check_slot,
    input  wire        check_ho,
    input  wire [31:0] check_code_freq,
    input  wire [11:0] check_boc_k,
    input  wire [ 2:0] check_mem_range,
    input  wire [ 2:0] check_mem_ovl,
    output reg  [ 3:0] check_reason,
    output wire [95:0] ctrl,
    output wire [95:0] carr_freq,
    output wire [95:0] code_freq,
    output wire [59:0] epoch_steps,
    output wire [95:0] spacing,
    output wire [59:0] data_bits,
    input  wire [ 1:0] rd_slot,
    input  wire [ 4:0] rd_word,
    output reg  [31:0] rd_data
);

  `include "mgn_defs.vh"
  `include "mgn_trk_defs.vh"

  localparam integer LANE_CH = 3;
  localparam [31:0] SPACING_MASK = 32'h01FF_01FF;

  reg [31:0] ctrl_q        [0:LANE_CH-1];
  reg [31:0] carr_freq_q   [0:LANE_CH-1];
  reg [31:0] code_freq_q   [0:LANE_CH-1];
  reg [19:0] epoch_steps_q [0:LANE_CH-1];
  reg [31:0] spacing_q     [0:LANE_CH-1];
  reg [19:0] data_bits_q   [0:LANE_CH-1];
  reg [31:0] freq_tick_q   [0:LANE_CH-1];
  reg        fresh_q       [0:LANE_CH-1];
  reg [31:0] jump_tick_q   [0:LANE_CH-1];
  reg [ 3:0] refuse_q      [0:LANE_CH-1];
  reg [ 7:0] refuse_count_q[0:LANE_CH-1];

  function [7:0] refuse_count_next(input [7:0] count, input [1:0] more);
    reg [8:0] total;
    begin
      total = {1'b0, count} + {7'd0, more};
      refuse_count_next = total[8] ? 8'hFF : total[7:0];
    end
  endfunction

  always @(*) begin
    case (rd_word)
      TRK_W_CTRL:        rd_data = `TRK_PICK3(ctrl_q, rd_slot);
      TRK_W_CARR_FREQ:   rd_data = `TRK_PICK3(carr_freq_q, rd_slot);
      TRK_W_CODE_FREQ:   rd_data = `TRK_PICK3(code_freq_q, rd_slot);
      TRK_W_EPOCH_STEPS: rd_data = {12'd0, `TRK_PICK3(epoch_steps_q, rd_slot)};
      TRK_W_SPACING:     rd_data = `TRK_PICK3(spacing_q, rd_slot);
      TRK_W_DATA_BITS:   rd_data = {12'd0, `TRK_PICK3(data_bits_q, rd_slot)};
      TRK_W_FREQ_TICK:   rd_data = `TRK_PICK3(freq_tick_q, rd_slot);
      TRK_W_REFUSE: begin
        rd_data = {16'd0, `TRK_PICK3(refuse_count_q, rd_slot), 4'd0, `TRK_PICK3(refuse_q, rd_slot)};
      end
      TRK_W_JUMP_TICK:   rd_data = `TRK_PICK3(jump_tick_q, rd_slot);
      default:           rd_data = 32'd0;
    endcase
  end

  // start and hand-off checks
  wire [15:0] check_boc_k_wide = {4'd0, check_boc_k};
  wire [ 3:0] check_mem_range_wide = {1'b0, check_mem_range};
  wire [ 3:0] check_mem_ovl_wide = {1'b0, check_mem_ovl};
  wire [31:0] check_freq = check_ho ? check_code_freq : `TRK_PICK3(code_freq_q, check_slot);
  wire [ 3:0] check_rate_k = check_boc_k_wide[check_slot*4+:4];
  wire [35:0] check_rate = {4'd0, check_freq} * {32'd0, check_rate_k};

  always @(*) begin
    if (check_mem_range_wide[check_slot]) begin
      check_reason = TRK_REFUSE_MEM_RANGE;
    end else if (check_mem_ovl_wide[check_slot]) begin
      check_reason = TRK_REFUSE_MEM_OVL;
    end else if (check_rate > TRK_BOC_RATE_MAX) begin
      check_reason = TRK_REFUSE_BOC_RATE;
    end else begin
      check_reason = TRK_REFUSE_NONE;
    end
  end

  integer ch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ch = 0; ch < LANE_CH; ch = ch + 1) begin
        ctrl_q[ch]         <= 32'd0;
        carr_freq_q[ch]    <= 32'd0;
        code_freq_q[ch]    <= 32'd0;
        epoch_steps_q[ch]  <= 20'd0;
        spacing_q[ch]      <= 32'd0;
        data_bits_q[ch]    <= 20'd0;
        freq_tick_q[ch]    <= 32'd0;
        fresh_q[ch]        <= 1'b0;
        jump_tick_q[ch]    <= 32'd0;
        refuse_q[ch]       <= TRK_REFUSE_NONE;
        refuse_count_q[ch] <= 8'd0;
      end
    end else begin
      // first sample stepped with a new frequency word, and the first of a jump
      if (take && `TRK_PICK3(fresh_q, take_slot)) begin
        fresh_q[take_slot]     <= 1'b0;
        freq_tick_q[take_slot] <= take_tick;
      end
      if (jump_begin) begin
        jump_tick_q[take_slot] <= take_tick;
      end

      // refusals: a start or hand-off and a jump can be refused in one cycle
      for (ch = 0; ch < LANE_CH; ch = ch + 1) begin
        if (refused_valid && refused_slot == ch[1:0]) begin
          refuse_q[ch] <= refused_reason;
        end else if (jump_refused && jump_slot == ch[1:0]) begin
          refuse_q[ch] <= TRK_REFUSE_JUMP;
        end
        refuse_count_q[ch] <= refuse_count_next(
            refuse_count_q[ch],
            {1'b0, refused_valid && refused_slot == ch[1:0]} +
            {1'b0, jump_refused && jump_slot == ch[1:0]}
        );
      end

      // frequency words: loop-assist update, then hand-off, then firmware
      if (nco_valid) begin
        carr_freq_q[nco_slot] <= nco_carr_freq;
        code_freq_q[nco_slot] <= nco_code_freq;
        fresh_q[nco_slot]     <= 1'b1;
      end
      if (ho_valid) begin
        carr_freq_q[ho_slot] <= ho_carr_freq;
        code_freq_q[ho_slot] <= ho_code_freq;
        fresh_q[ho_slot]     <= 1'b1;
      end

      if (wr_en) begin
        case (wr_word)
          TRK_W_CTRL:        ctrl_q[wr_slot] <= wr_data & TRK_CTRL_MASK;
          TRK_W_CARR_FREQ: begin
            carr_freq_q[wr_slot] <= wr_data;
            fresh_q[wr_slot]     <= 1'b1;
          end
          TRK_W_CODE_FREQ: begin
            code_freq_q[wr_slot] <= wr_data;
            fresh_q[wr_slot]     <= 1'b1;
          end
          TRK_W_EPOCH_STEPS: epoch_steps_q[wr_slot] <= wr_data[19:0];
          TRK_W_SPACING:     spacing_q[wr_slot] <= wr_data & SPACING_MASK;
          TRK_W_DATA_BITS:   data_bits_q[wr_slot] <= wr_data[19:0];
          default:           ;
        endcase
      end
    end
  end

  assign ctrl        = {ctrl_q[2], ctrl_q[1], ctrl_q[0]};
  assign carr_freq   = {carr_freq_q[2], carr_freq_q[1], carr_freq_q[0]};
  assign code_freq   = {code_freq_q[2], code_freq_q[1], code_freq_q[0]};
  assign epoch_steps = {epoch_steps_q[2], epoch_steps_q[1], epoch_steps_q[0]};
  assign spacing     = {spacing_q[2], spacing_q[1], spacing_q[0]};
  assign data_bits   = {data_bits_q[2], data_bits_q[1], data_bits_q[0]};

endmodule
