// Reference tick of the report, T0 + R x ceil(p_mid x P x SPP), worked out
// once per job while the grid runs. START_TICK mod R is taken one bit per
// clock beside a shift-add product, and the closing additions run in 24-bit
// slices over five clocks to keep every carry chain short.
module mgn_pk_tick (
    input wire clk,
    input wire rst_n,
    input wire ctl_job_start,

    input wire [ 1:0] cfg_rate,
    input wire [10:0] cfg_mid_pass,
    input wire [ 7:0] cfg_block_units,
    input wire [47:0] cfg_spp,
    input wire [47:0] cfg_start_tick,

    output reg  [47:0] ref_tick,
    output wire        tick_busy
);

  `include "mgn_defs.vh"

  reg  [ 3:0] tick_rate;
  reg  [ 5:0] tick_step;
  reg  [ 3:0] tick_rem;
  reg  [47:0] tick_bits;
  reg         tick_rem_busy;
  reg         tick_mul_start;
  reg         tick_pending;
  wire        tick_mul_busy;
  wire [66:0] tick_product;
  wire [ 4:0] tick_rem_next = {tick_rem, tick_bits[47]};
  wire [ 4:0] tick_rem_less = tick_rem_next - {1'b0, tick_rate};

  always @(*) begin
    case (cfg_rate)
      MGN_RATE_2M: tick_rate = 4'd10;
      MGN_RATE_4M: tick_rate = 4'd5;
      default:     tick_rate = 4'd1;
    endcase
  end

  mgn_pk_mul #(
      .A_W(19),
      .B_W(48)
  ) u_tick_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (tick_mul_start),
      .a      (cfg_mid_pass * cfg_block_units),
      .b      (cfg_spp),
      .busy   (tick_mul_busy),
      .product(tick_product)
  );

  // closing additions
  reg [2:0] tick_finish;
  reg [39:0] tick_periods;
  reg [43:0] tick_span;
  reg [47:0] tick_first;
  reg tick_carry;
  wire [43:0] span_one = (cfg_rate == MGN_RATE_2M) ? {1'b0, tick_periods, 3'd0} :
      (cfg_rate == MGN_RATE_4M) ? {2'd0, tick_periods, 2'd0} : {4'd0, tick_periods};
  wire [43:0] span_two = (cfg_rate == MGN_RATE_2M) ? {3'd0, tick_periods, 1'b0} :
      (cfg_rate == MGN_RATE_4M) ? {4'd0, tick_periods} : 44'd0;
  wire [24:0] first_low = {1'b0, cfg_start_tick[23:0]} + {21'd0, tick_rate - 4'd1 - tick_rem};
  wire [24:0] span_low = {1'b0, span_one[23:0]} + {1'b0, span_two[23:0]};
  wire [24:0] ref_low = {1'b0, tick_first[23:0]} + {1'b0, tick_span[23:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_step      <= 6'd0;
      tick_rem       <= 4'd0;
      tick_bits      <= 48'd0;
      tick_rem_busy  <= 1'b0;
      tick_mul_start <= 1'b0;
      tick_pending   <= 1'b0;
      ref_tick       <= 48'd0;
      tick_finish    <= 3'd0;
      tick_carry     <= 1'b0;
      tick_periods   <= 40'd0;
      tick_span      <= 44'd0;
      tick_first     <= 48'd0;
    end else begin
      tick_mul_start <= 1'b0;
      if (ctl_job_start) begin
        tick_pending  <= 1'b1;
        tick_rem_busy <= 1'b0;
        tick_finish   <= 3'd0;
      end else if (tick_pending) begin
        tick_pending   <= 1'b0;
        tick_rem_busy  <= 1'b1;
        tick_mul_start <= 1'b1;
        tick_step      <= 6'd48;
        tick_rem       <= 4'd0;
        tick_bits      <= cfg_start_tick;
      end else if (tick_rem_busy) begin
        // START_TICK mod R, one bit per clock
        if (tick_step != 6'd0) begin
          tick_rem  <= (tick_rem_next >= {1'b0, tick_rate}) ? tick_rem_less[3:0] :
              tick_rem_next[3:0];
          tick_bits <= tick_bits << 1;
          tick_step <= tick_step - 6'd1;
        end else if (!tick_mul_busy) begin
          tick_finish <= tick_finish + 3'd1;
          case (tick_finish)
            3'd0: begin
              tick_periods     <= tick_product[63:24] + {39'd0, tick_product[23:0] != 24'd0};
              tick_first[23:0] <= first_low[23:0];
              tick_carry       <= first_low[24];
            end
            3'd1: begin
              tick_first[47:24] <= cfg_start_tick[47:24] + {23'd0, tick_carry};
              tick_span[23:0]   <= span_low[23:0];
              tick_carry        <= span_low[24];
            end
            3'd2: begin
              tick_span[43:24] <= span_one[43:24] + span_two[43:24] + {19'd0, tick_carry};
            end
            3'd3: begin
              ref_tick[23:0] <= ref_low[23:0];
              tick_carry     <= ref_low[24];
            end
            default: begin
              ref_tick[47:24] <= tick_first[47:24] + {4'd0, tick_span[43:24]} + {23'd0, tick_carry};
              tick_rem_busy <= 1'b0;
              tick_finish <= 3'd0;
            end
          endcase
        end
      end
    end
  end

  assign tick_busy = tick_rem_busy || tick_pending;

  wire unused_bits = ^{tick_product[66:64], tick_rem_less[4]};

endmodule
