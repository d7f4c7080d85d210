// Tone tables of both streams. After a sweep the peaks are taken one per
// cycle, strongest first, and each matches, fills or replaces an entry of
// the swept stream's table; a last step ages the entries that were left
// alone. Entry t drives notch t of its stream. A flush on a stream empties
// its table and stops an update of that table in progress.
module mgn_icm_tone (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         update,
    input  wire         update_stream,
    input  wire [  3:0] peak_valid,
    input  wire [ 39:0] peak_bin,
    input  wire [127:0] peak_power,
    input  wire [  3:0] match,
    input  wire [  7:0] age_max,
    input  wire [  1:0] clear,
    input  wire [  1:0] flush_clear,
    input  wire [  1:0] engage_enable,
    // tables, entry t of stream s at index 4s + t
    output wire [  7:0] tone_valid,
    output wire [255:0] tone_freq,
    output wire [255:0] tone_power,
    output wire [151:0] tone_info,
    output wire [  7:0] notch_engage,
    output reg  [  7:0] notch_seed,
    // events
    output reg  [  1:0] evt_new,
    output reg  [  1:0] evt_lost,
    output reg          evt_done
);

  `include "mgn_defs.vh"
  `include "mgn_icm_defs.vh"

  localparam integer ENTRIES = 2 * MGN_TONES;
  localparam integer BW = ICM_BIN_W;
  localparam integer PW = ICM_POWER_W;
  localparam integer AGW = ICM_AGE_W;
  localparam [2:0] STEP_AGE = 3'd4;

  reg valid_q[0:ENTRIES-1];
  reg [BW-1:0] bin_q[0:ENTRIES-1];
  reg [PW-1:0] power_q[0:ENTRIES-1];
  reg [AGW-1:0] age_q[0:ENTRIES-1];

  // update sequence
  reg active_q;
  reg [2:0] step_q;
  reg stream_q;
  reg [3:0] touched_q;

  wire halt = active_q && flush_clear[stream_q];
  wire [1:0] peak_index = step_q[1:0];
  wire peak_here = active_q && !halt && (step_q != STEP_AGE) && peak_valid[peak_index];
  wire [BW-1:0] this_bin = peak_bin[BW*peak_index+:BW];
  wire [PW-1:0] this_power = peak_power[PW*peak_index+:PW];

  // candidates in the swept table
  reg [3:0] local_valid;
  reg [3:0] near;
  reg [BW-1:0] distance;
  integer entry;

  always @(*) begin
    for (entry = 0; entry < MGN_TONES; entry = entry + 1) begin
      local_valid[entry] = valid_q[{stream_q, entry[1:0]}];
      distance = bin_q[{stream_q, entry[1:0]}] - this_bin;
      if (distance[BW-1]) distance = -distance;
      near[entry] = local_valid[entry] && !touched_q[entry] &&
          (distance <= {{(BW - 4) {1'b0}}, match});
    end
  end

  function [1:0] lowest(input [2:0] flags);
    begin
      lowest = flags[0] ? 2'd0 : flags[1] ? 2'd1 : flags[2] ? 2'd2 : 2'd3;
    end
  endfunction

  // weakest entry not touched in this sweep, lowest index of equal powers
  reg [   1:0] weakest;
  reg          weakest_found;
  reg [PW-1:0] weakest_power;

  always @(*) begin
    weakest       = 2'd0;
    weakest_found = 1'b0;
    weakest_power = {PW{1'b0}};
    for (entry = 0; entry < MGN_TONES; entry = entry + 1) begin
      if (!touched_q[entry] && (!weakest_found || power_q[{stream_q, entry[1:0]}] < weakest_power)) begin
        weakest       = entry[1:0];
        weakest_found = 1'b1;
        weakest_power = power_q[{stream_q, entry[1:0]}];
      end
    end
  end

  wire do_match = peak_here && (near != 4'd0);
  wire do_fill = peak_here && !do_match && (local_valid != 4'hF);
  wire         do_replace = peak_here && !do_match && !do_fill && weakest_found &&
      (this_power > weakest_power);
  wire [1:0] target = do_match ? lowest(near[2:0]) : do_fill ? lowest(~local_valid[2:0]) : weakest;
  wire [2:0] target_index = {stream_q, target};
  wire ageing = active_q && !halt && (step_q == STEP_AGE);
  reg [AGW-1:0] older[0:MGN_TONES-1];

  always @(*) begin
    for (entry = 0; entry < MGN_TONES; entry = entry + 1) begin
      older[entry] = age_q[{stream_q, entry[1:0]}];
      if (older[entry] != {AGW{1'b1}}) older[entry] = older[entry] + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      step_q     <= 3'd0;
      stream_q   <= 1'b0;
      touched_q  <= 4'd0;
      notch_seed <= 8'd0;
      evt_new    <= 2'd0;
      evt_lost   <= 2'd0;
      evt_done   <= 1'b0;
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        valid_q[entry] <= 1'b0;
        bin_q[entry]   <= {BW{1'b0}};
        power_q[entry] <= {PW{1'b0}};
        age_q[entry]   <= {AGW{1'b0}};
      end
    end else begin
      notch_seed <= 8'd0;
      evt_new    <= 2'd0;
      evt_lost   <= 2'd0;
      evt_done   <= 1'b0;

      if (update && !active_q) begin
        active_q  <= 1'b1;
        step_q    <= 3'd0;
        stream_q  <= update_stream;
        touched_q <= 4'd0;
      end else if (halt) begin
        active_q <= 1'b0;
      end else if (active_q) begin
        step_q <= step_q + 1'b1;
        if (ageing) begin
          active_q <= 1'b0;
          evt_done <= 1'b1;
        end
      end

      // one peak per step
      if (do_match || do_fill || do_replace) begin
        touched_q[target]     <= 1'b1;
        valid_q[target_index] <= 1'b1;
        bin_q[target_index]   <= this_bin;
        power_q[target_index] <= this_power;
        age_q[target_index]   <= {AGW{1'b0}};
      end
      if (do_fill || do_replace) begin
        notch_seed[target_index] <= 1'b1;
        evt_new[stream_q]        <= 1'b1;
      end
      if (do_replace) evt_lost[stream_q] <= 1'b1;

      // ageing of the entries left alone
      if (ageing) begin
        for (entry = 0; entry < MGN_TONES; entry = entry + 1) begin
          if (local_valid[entry] && !touched_q[entry]) begin
            age_q[{stream_q, entry[1:0]}] <= older[entry];
            if (older[entry] > age_max) begin
              valid_q[{stream_q, entry[1:0]}] <= 1'b0;
              evt_lost[stream_q]              <= 1'b1;
            end
          end
        end
      end

      // firmware clear and flush, after everything else
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (clear[entry/MGN_TONES] || flush_clear[entry/MGN_TONES]) valid_q[entry] <= 1'b0;
      end

      // a flush that empties a table reports the entries it dropped
      if (flush_clear[0] && (tone_valid[MGN_TONES-1:0] != {MGN_TONES{1'b0}})) evt_lost[0] <= 1'b1;
      if (flush_clear[1] && (tone_valid[ENTRIES-1:MGN_TONES] != {MGN_TONES{1'b0}}))
        evt_lost[1] <= 1'b1;
    end
  end

  genvar index;
  generate
    for (index = 0; index < ENTRIES; index = index + 1) begin : g_out
      assign tone_valid[index]        = valid_q[index];
      assign tone_freq[32*index+:32]  = {bin_q[index], 22'd0};
      assign tone_power[32*index+:32] = power_q[index];
      assign tone_info[19*index+:19]  = {bin_q[index], age_q[index], valid_q[index]};
      assign notch_engage[index]      = valid_q[index] && engage_enable[index/MGN_TONES];
    end
  endgenerate

endmodule
