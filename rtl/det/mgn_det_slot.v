// Store slot of a kept cell from its row base and window index
module mgn_det_slot (
    input  wire [14:0] base,
    input  wire [12:0] index,
    input  wire [13:0] win_len,
    input  wire [12:0] half_points,
    output reg  [13:0] word,
    output reg         half
);

  wire        paired = win_len > {1'b0, half_points};
  wire [13:0] pairs = win_len - {1'b0, half_points};
  wire        odd = base[0];
  wire [15:0] base_wide = {1'b0, base};
  wire [15:0] index_wide = {3'd0, index};
  wire [15:0] pairs_wide = {2'd0, pairs};
  wire [15:0] half_wide = {3'd0, half_points};
  wire [15:0] single = index_wide - pairs_wide;

  reg  [15:0] slot;

  always @(*) begin
    if (!paired) begin
      slot = base_wide + index_wide;
    end else if (index_wide < pairs_wide) begin
      slot = base_wide + {15'd0, odd} + {index_wide[14:0], 1'b0};
    end else if (index_wide >= half_wide) begin
      slot = base_wide + {15'd0, odd} + {index_wide[14:0] - half_wide[14:0], 1'b1};
    end else if (odd && single == 16'd0) begin
      slot = base_wide;
    end else begin
      slot = base_wide + {pairs_wide[14:0], 1'b0} + single;
    end
    // slots stop below 32,768, so bit 15 is always zero
    word = slot[14:1];
    half = slot[0];
  end

  wire unused_top = slot[15];

endmodule
