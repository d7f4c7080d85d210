// Lag engine of the interference monitor. Every sample goes into a
// 1024-entry delay line, and in the next cycle x(n - 16g) comes back into a
// 16-sample window, so the window holds the delayed samples of the 16 lags
// of group g. Eight complex multiply-accumulates take lags 0 to 7 and then
// 8 to 15, and at the end of a group the 16 sums go to the lag store.
module mgn_icm_lag (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire        abort,
    input  wire [ 3:0] log2k,
    // samples
    input  wire        in_valid,
    input  wire [ 7:0] in_i,
    input  wire [ 7:0] in_q,
    output wire        in_take,
    // lag store writes
    output reg         store_write,
    output reg  [ 9:0] store_addr,
    output reg  [63:0] store_data,
    // result
    output wire        busy,
    output reg         done,
    output reg  [30:0] magnitude_or
);

  `include "mgn_icm_defs.vh"

  localparam integer SAMPLE_W = 8;
  localparam integer PROD_W = 2 * SAMPLE_W;
  localparam integer TERM_W = PROD_W + 1;
  localparam integer SUM_W = ICM_LAG_SUM_W;
  localparam integer UNITS = ICM_MAC_UNITS;
  localparam integer LAGS = ICM_GROUP_LAGS;
  localparam integer LINE_W = 10;
  localparam integer POS_W = 14;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PRIME = 2'd1;
  localparam [1:0] ST_GROUP = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;

  // sample position
  reg  [       1:0] state_q;
  reg  [LINE_W-1:0] line_count_q;
  reg  [LINE_W-1:0] write_addr_q;
  reg  [       5:0] group_q;
  reg  [ POS_W-1:0] pos_q;
  reg               slot_busy_q;

  wire [   POS_W:0] group_span = ({{POS_W{1'b0}}, 1'b1} << log2k) + LAGS[POS_W:0];
  wire              pos_last = ({1'b0, pos_q} == group_span - 1'b1);
  wire              group_last = (group_q == ICM_GROUPS[5:0] - 1'b1);

  assign in_take = in_valid && !slot_busy_q && !abort &&
      ((state_q == ST_PRIME) || (state_q == ST_GROUP));
  assign busy = (state_q != ST_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      line_count_q <= {LINE_W{1'b0}};
      write_addr_q <= {LINE_W{1'b0}};
      group_q      <= 6'd0;
      pos_q        <= {POS_W{1'b0}};
      slot_busy_q  <= 1'b0;
    end else if (abort) begin
      state_q     <= ST_IDLE;
      slot_busy_q <= 1'b0;
    end else begin
      slot_busy_q <= in_take;
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q      <= ST_PRIME;
            line_count_q <= {LINE_W{1'b0}};
            write_addr_q <= {LINE_W{1'b0}};
            group_q      <= 6'd0;
            pos_q        <= {POS_W{1'b0}};
          end
        end
        ST_PRIME: begin
          if (in_take) begin
            write_addr_q <= write_addr_q + 1'b1;
            line_count_q <= line_count_q + 1'b1;
            if (line_count_q == {LINE_W{1'b1}}) state_q <= ST_GROUP;
          end
        end
        ST_GROUP: begin
          if (in_take) begin
            write_addr_q <= write_addr_q + 1'b1;
            pos_q <= pos_last ? {POS_W{1'b0}} : pos_q + 1'b1;
            if (pos_last) begin
              group_q <= group_q + 1'b1;
              if (group_last) state_q <= ST_DRAIN;
            end
          end
        end
        default: begin
          if (done) state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // delay line, write in the sample's cycle and read x(n - 16g) in the next
  reg                   read_s1;
  reg  [    LINE_W-1:0] read_addr_s1;
  reg                   group_s1;
  reg                   acc_s1;
  reg                   first_s1;
  reg                   last_s1;
  reg  [           5:0] group_id_s1;
  reg  [2*SAMPLE_W-1:0] sample_s1;

  wire                  take_group = in_take && (state_q == ST_GROUP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1  <= 1'b0;
      group_s1 <= 1'b0;
    end else begin
      read_s1  <= take_group && !abort;
      group_s1 <= take_group && !abort;
    end
  end

  always @(posedge clk) begin
    if (in_take) begin
      read_addr_s1 <= write_addr_q - {group_q, 4'd0};
      acc_s1       <= (pos_q >= LAGS[POS_W-1:0]);
      first_s1     <= (pos_q == LAGS[POS_W-1:0]);
      last_s1      <= pos_last;
      group_id_s1  <= group_q;
      sample_s1    <= {in_q, in_i};
    end
  end

  wire [2*SAMPLE_W-1:0] line_rdata;

  mgn_ram_1p #(
      .WIDTH (2 * SAMPLE_W),
      .DEPTH (ICM_LINE_DEPTH),
      .ADDR_W(LINE_W)
  ) u_line (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (in_take || read_s1),
      .we   (in_take),
      .addr (in_take ? write_addr_q : read_addr_s1),
      .wdata({in_q, in_i}),
      .rdata(line_rdata)
  );

  // control beside the read, three cycles to the window
  localparam integer WAIT = 3;
  reg [WAIT-1:0] wait_valid;
  reg [WAIT-1:0] wait_acc;
  reg [WAIT-1:0] wait_first;
  reg [WAIT-1:0] wait_last;
  reg [5:0] wait_group[0:WAIT-1];
  reg [2*SAMPLE_W-1:0] wait_sample[0:WAIT-1];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid <= {WAIT{1'b0}};
    end else if (abort) begin
      wait_valid <= {WAIT{1'b0}};
    end else begin
      wait_valid <= {wait_valid[WAIT-2:0], group_s1};
    end
  end

  always @(posedge clk) begin
    wait_acc[0]    <= acc_s1;
    wait_first[0]  <= first_s1;
    wait_last[0]   <= last_s1;
    wait_group[0]  <= group_id_s1;
    wait_sample[0] <= sample_s1;
    for (stage = 1; stage < WAIT; stage = stage + 1) begin
      wait_acc[stage]    <= wait_acc[stage-1];
      wait_first[stage]  <= wait_first[stage-1];
      wait_last[stage]   <= wait_last[stage-1];
      wait_group[stage]  <= wait_group[stage-1];
      wait_sample[stage] <= wait_sample[stage-1];
    end
  end

  // lag window, shifted as the delayed sample arrives
  wire window_shift = wait_valid[1];
  reg [2*SAMPLE_W-1:0] window_q[0:LAGS-1];
  integer lag;

  always @(posedge clk) begin
    if (window_shift) begin
      window_q[0] <= line_rdata;
      for (lag = 1; lag < LAGS; lag = lag + 1) window_q[lag] <= window_q[lag-1];
    end
  end

  // two halves of eight lags each, products then terms then sums
  wire mac_half0 = wait_valid[2] && wait_acc[2];
  reg mac_half1;
  reg mac_first1;
  reg mac_last1;
  reg [5:0] mac_group1;
  reg [2*SAMPLE_W-1:0] mac_sample1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mac_half1 <= 1'b0;
    else mac_half1 <= mac_half0 && !abort;
  end

  always @(posedge clk) begin
    mac_first1  <= wait_first[2];
    mac_last1   <= wait_last[2];
    mac_group1  <= wait_group[2];
    mac_sample1 <= wait_sample[2];
  end

  wire mac_any = mac_half0 || mac_half1;
  wire mac_sel = mac_half1;
  wire [2*SAMPLE_W-1:0] mac_sample = mac_half1 ? mac_sample1 : wait_sample[2];
  wire signed [SAMPLE_W-1:0] x_i = mac_sample[SAMPLE_W-1:0];
  wire signed [SAMPLE_W-1:0] x_q = mac_sample[2*SAMPLE_W-1:SAMPLE_W];

  reg product_valid;
  reg product_half;
  reg product_first;
  reg product_last;
  reg [5:0] product_group;
  reg signed [PROD_W-1:0] product_ii[0:UNITS-1];
  reg signed [PROD_W-1:0] product_qq[0:UNITS-1];
  reg signed [PROD_W-1:0] product_qi[0:UNITS-1];
  reg signed [PROD_W-1:0] product_iq[0:UNITS-1];
  integer unit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) product_valid <= 1'b0;
    else product_valid <= mac_any && !abort;
  end

  always @(posedge clk) begin
    product_half  <= mac_sel;
    product_first <= mac_half1 ? mac_first1 : wait_first[2];
    product_last  <= mac_half1 ? mac_last1 : wait_last[2];
    product_group <= mac_half1 ? mac_group1 : wait_group[2];
    for (unit = 0; unit < UNITS; unit = unit + 1) begin
      product_ii[unit] <= x_i * $signed(window_q[unit+UNITS*mac_sel][SAMPLE_W-1:0]);
      product_qq[unit] <= x_q * $signed(window_q[unit+UNITS*mac_sel][2*SAMPLE_W-1:SAMPLE_W]);
      product_qi[unit] <= x_q * $signed(window_q[unit+UNITS*mac_sel][SAMPLE_W-1:0]);
      product_iq[unit] <= x_i * $signed(window_q[unit+UNITS*mac_sel][2*SAMPLE_W-1:SAMPLE_W]);
    end
  end

  reg term_valid;
  reg term_half;
  reg term_first;
  reg term_last;
  reg [5:0] term_group;
  reg signed [TERM_W-1:0] term_re[0:UNITS-1];
  reg signed [TERM_W-1:0] term_im[0:UNITS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) term_valid <= 1'b0;
    else term_valid <= product_valid && !abort;
  end

  always @(posedge clk) begin
    term_half  <= product_half;
    term_first <= product_first;
    term_last  <= product_last;
    term_group <= product_group;
    for (unit = 0; unit < UNITS; unit = unit + 1) begin
      term_re[unit] <= {product_ii[unit][PROD_W-1], product_ii[unit]} +
          {product_qq[unit][PROD_W-1], product_qq[unit]};
      term_im[unit] <= {product_qi[unit][PROD_W-1], product_qi[unit]} -
          {product_iq[unit][PROD_W-1], product_iq[unit]};
    end
  end

  // sums of the group, restarted by its first accumulated sample
  reg signed [SUM_W-1:0] sum_re_q[0:LAGS-1];
  reg signed [SUM_W-1:0] sum_im_q[0:LAGS-1];
  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < LAGS; index = index + 1) begin
        sum_re_q[index] <= {SUM_W{1'b0}};
        sum_im_q[index] <= {SUM_W{1'b0}};
      end
    end else if (term_valid) begin
      for (unit = 0; unit < UNITS; unit = unit + 1) begin
        sum_re_q[unit+UNITS*term_half] <= (term_first ? {SUM_W{1'b0}} :
            sum_re_q[unit+UNITS*term_half]) + {{(SUM_W - TERM_W) {term_re[unit][TERM_W-1]}},
            term_re[unit]};
        sum_im_q[unit+UNITS*term_half] <= (term_first ? {SUM_W{1'b0}} :
            sum_im_q[unit+UNITS*term_half]) + {{(SUM_W - TERM_W) {term_im[unit][TERM_W-1]}},
            term_im[unit]};
      end
    end
  end

  // copy to the lag store after the last half of the last sample
  reg        copy_q;
  reg  [3:0] copy_lag_q;
  reg  [5:0] copy_group_q;
  reg        copy_final_q;
  wire       copy_start = term_valid && term_half && term_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q       <= 1'b0;
      copy_lag_q   <= 4'd0;
      copy_group_q <= 6'd0;
      copy_final_q <= 1'b0;
      store_write  <= 1'b0;
      store_addr   <= 10'd0;
      store_data   <= 64'd0;
      done         <= 1'b0;
      magnitude_or <= 31'd0;
    end else if (abort) begin
      copy_q      <= 1'b0;
      store_write <= 1'b0;
      done        <= 1'b0;
    end else begin
      done        <= 1'b0;
      store_write <= copy_q;
      if (start) magnitude_or <= 31'd0;
      if (copy_start) begin
        copy_q       <= 1'b1;
        copy_lag_q   <= 4'd0;
        copy_group_q <= term_group;
        copy_final_q <= (term_group == ICM_GROUPS[5:0] - 1'b1);
      end else if (copy_q) begin
        copy_lag_q <= copy_lag_q + 1'b1;
        if (copy_lag_q == 4'd15) begin
          copy_q <= 1'b0;
          done   <= copy_final_q;
        end
      end
      if (copy_q) begin
        store_addr <= {copy_group_q, copy_lag_q};
        store_data <= {sum_im_q[copy_lag_q], sum_re_q[copy_lag_q]};
        if ({copy_group_q, copy_lag_q} != 10'd0 && {copy_group_q, copy_lag_q} != 10'd1023) begin
          magnitude_or <= magnitude_or | magnitude(sum_re_q[copy_lag_q]) |
              magnitude(sum_im_q[copy_lag_q]);
        end
      end
    end
  end

  function [30:0] magnitude(input [SUM_W-1:0] value);
    begin
      magnitude = value[30:0] ^ {31{value[SUM_W-1]}};
    end
  endfunction

endmodule
