// Spectrum unit of the interference monitor. It owns the lag store, which
// the lag engine fills, then normalizes the lag sums to 16 bits in place,
// runs a 1024-point radix-2 FFT over the store with one butterfly every
// four cycles (two reads and two writes of the single-port store), and
// scans the powers in bin order for the four strongest peaks.
module mgn_icm_fft (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire         abort,
    input  wire [ 30:0] magnitude_or,
    input  wire [ 31:0] thresh,
    // lag engine writes
    input  wire         lag_write,
    input  wire [  9:0] lag_addr,
    input  wire [ 63:0] lag_data,
    // result
    output wire         busy,
    output reg          done,
    output reg  [  4:0] shift,
    output reg  [  2:0] peak_count,
    output wire [  3:0] peak_valid,
    output wire [ 39:0] peak_bin,
    output wire [127:0] peak_power
);

  `include "mgn_icm_defs.vh"

  localparam integer AW = ICM_FFT_LOG2;
  localparam integer DW = ICM_FFT_W;
  localparam integer PW = ICM_POWER_W;
  localparam integer WORD_W = 64;
  localparam integer SLOTS = 514;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_NORM = 3'd1;
  localparam [2:0] ST_FFT = 3'd2;
  localparam [2:0] ST_SCAN = 3'd3;
  localparam [2:0] ST_FINISH = 3'd4;

  function [AW-1:0] reverse10(input [AW-1:0] value);
    integer bit_index;
    reg [AW-1:0] mirrored;
    begin
      for (bit_index = 0; bit_index < AW; bit_index = bit_index + 1) begin
        mirrored[bit_index] = value[AW-1-bit_index];
      end
      reverse10 = mirrored;
    end
  endfunction

  function [4:0] norm_shift(input [30:0] value);
    integer bit_index;
    reg [4:0] length;
    begin
      length = 5'd0;
      for (bit_index = 0; bit_index < 31; bit_index = bit_index + 1) begin
        if (value[bit_index]) length = bit_index[4:0] + 5'd1;
      end
      norm_shift = (length > 5'd15) ? length - 5'd15 : 5'd0;
    end
  endfunction

  function signed [DW-1:0] round15(input signed [2*DW:0] value);
    reg signed [2*DW:0] rounded;
    begin
      rounded = (value + 33'sd16384) >>> 15;
      if (rounded > 33'sd32767) round15 = 16'sh7fff;
      else if (rounded < -33'sd32768) round15 = 16'sh8000;
      else round15 = rounded[DW-1:0];
    end
  endfunction

  // sequencing
  reg  [ 2:0] state_q;
  reg  [11:0] count_q;
  reg  [ 3:0] stage_q;
  reg  [ 9:0] slot_q;
  reg  [ 1:0] phase_q;

  wire        norm_last = (count_q == 12'd2051);
  wire        fft_last = (stage_q == 4'd9) && (slot_q == SLOTS[9:0] - 1'b1) && (phase_q == 2'd3);
  wire        scan_last = (count_q == 12'd1031);

  assign busy = (state_q != ST_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      count_q <= 12'd0;
      stage_q <= 4'd0;
      slot_q  <= 10'd0;
      phase_q <= 2'd0;
      shift   <= 5'd0;
      done    <= 1'b0;
    end else if (abort) begin
      state_q <= ST_IDLE;
      done    <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q <= ST_NORM;
            count_q <= 12'd0;
            shift   <= norm_shift(magnitude_or);
          end
        end
        ST_NORM: begin
          count_q <= count_q + 1'b1;
          if (norm_last) begin
            state_q <= ST_FFT;
            stage_q <= 4'd0;
            slot_q  <= 10'd0;
            phase_q <= 2'd0;
          end
        end
        ST_FFT: begin
          phase_q <= phase_q + 1'b1;
          if (phase_q == 2'd3) begin
            slot_q <= (slot_q == SLOTS[9:0] - 1'b1) ? 10'd0 : slot_q + 1'b1;
            if (slot_q == SLOTS[9:0] - 1'b1) stage_q <= stage_q + 1'b1;
          end
          if (fft_last) begin
            state_q <= ST_SCAN;
            count_q <= 12'd0;
          end
        end
        ST_SCAN: begin
          count_q <= count_q + 1'b1;
          if (scan_last) state_q <= ST_FINISH;
        end
        default: begin
          state_q <= ST_IDLE;
          done    <= 1'b1;
        end
      endcase
    end
  end

  // normalization: reads on even counts, writes three cycles later
  wire norm_read = (state_q == ST_NORM) && !count_q[0] && (count_q < 12'd2048);
  wire [AW-1:0] norm_read_addr = count_q[AW:1];
  reg [1:0] norm_valid;
  reg [AW-1:0] norm_addr_line[0:1];
  reg norm_write;
  reg [AW-1:0] norm_write_addr;
  reg [DW-1:0] norm_re;
  reg [DW-1:0] norm_im;
  wire [WORD_W-1:0] store_rdata;
  wire signed [ICM_LAG_SUM_W-1:0] lag_re = store_rdata[31:0];
  wire signed [ICM_LAG_SUM_W-1:0] lag_im = store_rdata[63:32];
  wire signed [ICM_LAG_SUM_W-1:0] lag_re_shifted = lag_re >>> shift;
  wire signed [ICM_LAG_SUM_W-1:0] lag_im_shifted = lag_im >>> shift;
  wire edge_lag = (norm_addr_line[1] == {AW{1'b0}}) || (norm_addr_line[1] == {AW{1'b1}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid <= 2'd0;
      norm_write <= 1'b0;
    end else if (abort) begin
      norm_valid <= 2'd0;
      norm_write <= 1'b0;
    end else begin
      norm_valid <= {norm_valid[0], norm_read};
      norm_write <= norm_valid[1];
    end
  end

  always @(posedge clk) begin
    norm_addr_line[0] <= norm_read_addr;
    norm_addr_line[1] <= norm_addr_line[0];
    norm_write_addr   <= norm_addr_line[1];
    norm_re           <= edge_lag ? {DW{1'b0}} : lag_re_shifted[DW-1:0];
    norm_im           <= edge_lag ? {DW{1'b0}} : lag_im_shifted[DW-1:0];
  end

  // butterflies: read a and c in phases 0 and 1, write the results of the
  // slot before in phases 2 and 3
  wire          fft_on = (state_q == ST_FFT);
  wire          slot_real = fft_on && (slot_q < 10'd512);
  wire [AW-1:0] half_size = 10'd512 >> stage_q;
  wire [AW-1:0] low_mask = half_size - 1'b1;
  wire [AW-1:0] slot_addr_a = ((slot_q[AW-1:0] & ~low_mask) << 1) | (slot_q[AW-1:0] & low_mask);
  wire [AW-1:0] slot_addr_c = slot_addr_a | half_size;
  wire [   8:0] slot_twiddle = (slot_q[8:0] & low_mask[8:0]) << stage_q;
  wire          fft_read = slot_real && (phase_q[1] == 1'b0);
  wire [AW-1:0] fft_read_addr = phase_q[0] ? slot_addr_c : slot_addr_a;

  reg           bf_a_valid;
  reg           bf_c_valid;
  reg  [AW-1:0] bf_addr_a;
  reg  [AW-1:0] bf_addr_c;
  reg  [   8:0] bf_twiddle;
  reg  [DW-1:0] bf_a_re;
  reg  [DW-1:0] bf_a_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_a_valid <= 1'b0;
      bf_c_valid <= 1'b0;
    end else if (abort) begin
      bf_a_valid <= 1'b0;
      bf_c_valid <= 1'b0;
    end else begin
      bf_a_valid <= fft_read && (phase_q == 2'd0);
      bf_c_valid <= bf_a_valid;
    end
  end

  always @(posedge clk) begin
    if (fft_read && phase_q == 2'd0) begin
      bf_addr_a  <= slot_addr_a;
      bf_addr_c  <= slot_addr_c;
      bf_twiddle <= slot_twiddle;
    end
  end

  // phase 2: a arrives, phase 3: c arrives and the halved sum and difference are formed
  reg                 take_a;
  reg                 take_c;
  reg                 sum_valid;
  reg signed [DW-1:0] sum_re;
  reg signed [DW-1:0] sum_im;
  reg signed [DW-1:0] diff_re;
  reg signed [DW-1:0] diff_im;
  reg        [AW-1:0] write_addr_a;
  reg        [AW-1:0] write_addr_c;
  reg signed [DW-1:0] twiddle_cos;
  reg signed [DW-1:0] twiddle_sin;
  wire       [DW-1:0] rom_cos;
  wire       [DW-1:0] rom_sin;

  mgn_icm_twiddle_rom u_twiddle (
      .index (bf_twiddle),
      .cosine(rom_cos),
      .sine  (rom_sin)
  );

  wire signed [DW:0] add_re = $signed(
      {bf_a_re[DW-1], bf_a_re}
  ) + $signed(
      {store_rdata[DW-1], store_rdata[DW-1:0]}
  );
  wire signed [DW:0] add_im = $signed(
      {bf_a_im[DW-1], bf_a_im}
  ) + $signed(
      {store_rdata[2*DW-1], store_rdata[2*DW-1:DW]}
  );
  wire signed [DW:0] sub_re = $signed(
      {bf_a_re[DW-1], bf_a_re}
  ) - $signed(
      {store_rdata[DW-1], store_rdata[DW-1:0]}
  );
  wire signed [DW:0] sub_im = $signed(
      {bf_a_im[DW-1], bf_a_im}
  ) - $signed(
      {store_rdata[2*DW-1], store_rdata[2*DW-1:DW]}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_a    <= 1'b0;
      take_c    <= 1'b0;
      sum_valid <= 1'b0;
    end else if (abort) begin
      take_a    <= 1'b0;
      take_c    <= 1'b0;
      sum_valid <= 1'b0;
    end else begin
      take_a    <= bf_a_valid;
      take_c    <= take_a;
      sum_valid <= take_c;
    end
  end

  always @(posedge clk) begin
    if (take_a) begin
      bf_a_re <= store_rdata[DW-1:0];
      bf_a_im <= store_rdata[2*DW-1:DW];
    end
    if (take_c) begin
      sum_re       <= add_re[DW:1];
      sum_im       <= add_im[DW:1];
      diff_re      <= sub_re[DW:1];
      diff_im      <= sub_im[DW:1];
      write_addr_a <= bf_addr_a;
      write_addr_c <= bf_addr_c;
      twiddle_cos  <= rom_cos;
      twiddle_sin  <= rom_sin;
    end
  end

  // twiddle products, then the rounded product
  reg                   product_valid;
  reg signed [2*DW-1:0] product_rc;
  reg signed [2*DW-1:0] product_is;
  reg signed [2*DW-1:0] product_ic;
  reg signed [2*DW-1:0] product_rs;
  reg                   rotated_valid;
  reg signed [  DW-1:0] rotated_re;
  reg signed [  DW-1:0] rotated_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      rotated_valid <= 1'b0;
    end else if (abort) begin
      product_valid <= 1'b0;
      rotated_valid <= 1'b0;
    end else begin
      product_valid <= sum_valid;
      rotated_valid <= product_valid;
    end
  end

  always @(posedge clk) begin
    if (sum_valid) begin
      product_rc <= diff_re * twiddle_cos;
      product_is <= diff_im * twiddle_sin;
      product_ic <= diff_im * twiddle_cos;
      product_rs <= diff_re * twiddle_sin;
    end
    if (product_valid) begin
      rotated_re <= round15({product_rc[2*DW-1], product_rc} + {product_is[2*DW-1], product_is});
      rotated_im <= round15({product_ic[2*DW-1], product_ic} - {product_rs[2*DW-1], product_rs});
    end
  end

  // the sum goes back in phase 2 of the next slot, the product in phase 3
  reg write_sum;
  reg write_product;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_sum     <= 1'b0;
      write_product <= 1'b0;
    end else if (abort) begin
      write_sum     <= 1'b0;
      write_product <= 1'b0;
    end else begin
      write_sum     <= product_valid;
      write_product <= write_sum;
    end
  end

  // power scan over the bins 1023, 0, 1, ..., 1023, 0
  wire          scan_read = (state_q == ST_SCAN) && (count_q < 12'd1026);
  wire [AW-1:0] scan_bin = count_q[AW-1:0] - 1'b1;
  reg  [   1:0] scan_valid;
  reg  [AW-1:0] scan_bin_line                                            [0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) scan_valid <= 2'd0;
    else if (abort) scan_valid <= 2'd0;
    else scan_valid <= {scan_valid[0], scan_read};
  end

  always @(posedge clk) begin
    scan_bin_line[0] <= scan_bin;
    scan_bin_line[1] <= scan_bin_line[0];
  end

  // squares, then the power
  reg                    square_valid;
  reg         [  AW-1:0] square_bin;
  reg signed  [2*DW-1:0] square_re;
  reg signed  [2*DW-1:0] square_im;
  reg                    power_valid;
  reg         [  AW-1:0] power_bin;
  reg         [  PW-1:0] power;
  wire signed [  DW-1:0] bin_re = store_rdata[DW-1:0];
  wire signed [  DW-1:0] bin_im = store_rdata[2*DW-1:DW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid <= 1'b0;
      power_valid  <= 1'b0;
    end else if (abort) begin
      square_valid <= 1'b0;
      power_valid  <= 1'b0;
    end else begin
      square_valid <= scan_valid[1];
      power_valid  <= square_valid;
    end
  end

  always @(posedge clk) begin
    square_bin <= scan_bin_line[1];
    square_re  <= bin_re * bin_re;
    square_im  <= bin_im * bin_im;
    power_bin  <= square_bin;
    power      <= square_re + square_im;
  end

  // three powers in a row, the middle one tested as a peak
  reg [PW-1:0] power_left;
  reg [PW-1:0] power_mid;
  reg [AW-1:0] bin_mid;
  reg [1:0] power_seen;
  reg list_valid[0:ICM_PEAKS-1];
  reg [AW-1:0] list_bin[0:ICM_PEAKS-1];
  reg [PW-1:0] list_power[0:ICM_PEAKS-1];
  wire          mid_peak = (power_seen == 2'd2) && (power_mid > thresh) &&
      (power_mid > power_left) && (power_mid >= power);
  reg [ICM_PEAKS-1:0] above;
  integer entry;

  // the list is sorted, so the new peak goes where above first turns on
  always @(*) begin
    for (entry = 0; entry < ICM_PEAKS; entry = entry + 1) begin
      above[entry] = !list_valid[entry] || (power_mid > list_power[entry]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_seen <= 2'd0;
      power_left <= {PW{1'b0}};
      power_mid  <= {PW{1'b0}};
      bin_mid    <= {AW{1'b0}};
      peak_count <= 3'd0;
      for (entry = 0; entry < ICM_PEAKS; entry = entry + 1) begin
        list_valid[entry] <= 1'b0;
        list_bin[entry]   <= {AW{1'b0}};
        list_power[entry] <= {PW{1'b0}};
      end
    end else if (start) begin
      power_seen <= 2'd0;
      peak_count <= 3'd0;
      for (entry = 0; entry < ICM_PEAKS; entry = entry + 1) list_valid[entry] <= 1'b0;
    end else if (power_valid) begin
      power_left <= power_mid;
      power_mid  <= power;
      bin_mid    <= power_bin;
      if (power_seen != 2'd2) power_seen <= power_seen + 1'b1;
      if (mid_peak) begin
        if (peak_count != ICM_PEAKS[2:0]) peak_count <= peak_count + 1'b1;
        if (above[0]) begin
          list_valid[0] <= 1'b1;
          list_bin[0]   <= bin_mid;
          list_power[0] <= power_mid;
        end
        for (entry = 1; entry < ICM_PEAKS; entry = entry + 1) begin
          if (above[entry] && above[entry-1]) begin
            list_valid[entry] <= list_valid[entry-1];
            list_bin[entry]   <= list_bin[entry-1];
            list_power[entry] <= list_power[entry-1];
          end else if (above[entry]) begin
            list_valid[entry] <= 1'b1;
            list_bin[entry]   <= bin_mid;
            list_power[entry] <= power_mid;
          end
        end
      end
    end
  end

  genvar index;
  generate
    for (index = 0; index < ICM_PEAKS; index = index + 1) begin : g_peaks
      assign peak_valid[index]        = list_valid[index];
      assign peak_bin[10*index+:10]   = list_bin[index];
      assign peak_power[32*index+:32] = list_power[index];
    end
  endgenerate

  // halving drops the low bit, and normalization keeps 16 bits by construction
  wire unused_bits = ^{
    add_re[0],
    add_im[0],
    sub_re[0],
    sub_im[0],
    lag_re_shifted[31:16],
    lag_im_shifted[31:16],
    bf_c_valid,
    rotated_valid
  };

  // store port
  wire store_en;
  wire store_we;
  wire [AW-1:0] store_addr;
  wire [WORD_W-1:0] store_wdata;
  wire [WORD_W-1:0] fft_wdata = write_sum ? {32'd0, sum_im, sum_re} : {32'd0, rotated_im, rotated_re};

  assign store_we = lag_write || norm_write || write_sum || write_product;
  assign store_en = store_we || norm_read || fft_read || scan_read;
  assign store_addr = lag_write ? lag_addr :
                      norm_write ? norm_write_addr :
                      write_sum ? write_addr_a :
                      write_product ? write_addr_c :
                      norm_read ? norm_read_addr :
                      fft_read ? fft_read_addr :
                      reverse10(
      scan_bin
  );
  assign store_wdata = lag_write ? lag_data : norm_write ? {32'd0, norm_im, norm_re} : fft_wdata;

  mgn_ram_1p #(
      .WIDTH (WORD_W),
      .DEPTH (ICM_LAGS),
      .ADDR_W(AW)
  ) u_store (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (store_en),
      .we   (store_we),
      .addr (store_addr),
      .wdata(store_wdata),
      .rdata(store_rdata)
  );

endmodule
