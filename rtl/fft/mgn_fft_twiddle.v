// Twiddle multiply after stage STAGE, three cycles
module mgn_fft_twiddle #(
    parameter integer STAGE = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               plain,
    input  wire               in_valid,
    input  wire        [12:0] in_pos,
    input  wire        [ 1:0] in_id,
    input  wire               in_inv,
    input  wire signed [15:0] in_re,
    input  wire signed [15:0] in_im,
    output wire               out_valid,
    output reg         [12:0] out_pos,
    output reg         [ 1:0] out_id,
    output reg                out_inv,
    output wire signed [15:0] out_re,
    output wire signed [15:0] out_im,
    output wire               sat,
    output reg         [ 1:0] sat_id
);

  localparam integer INDEX_W = 13;
  localparam integer OFFSET_W = 11;
  localparam integer LANES = 3;

  // table index
  wire [STAGE-1:0] offset = in_pos[STAGE-1:0];
  wire [INDEX_W-1:0] plain_index = in_pos[STAGE] ? ({{(INDEX_W-STAGE){1'b0}}, offset} << (12 - STAGE)) : {INDEX_W{1'b0}};
  wire [INDEX_W-1:0] group_index;

  generate
    if (STAGE < 12) begin : g_group
      wire [1:0] quarter = in_pos[STAGE+1:STAGE];
      wire [STAGE+1:0] product = {2'b00, offset} * {quarter[0], quarter[1]};
      assign group_index = {{(INDEX_W - STAGE - 2) {1'b0}}, product} << (OFFSET_W - STAGE);
    end else begin : g_plain_only
      assign group_index = {INDEX_W{1'b0}};
    end
  endgenerate

  wire [INDEX_W-1:0] index = plain ? plain_index : group_index;
  wire [1:0] quadrant = index[12:11];
  wire [29:0] rom_data;

  mgn_fft_twiddle_rom u_rom (
      .addr(index[10:0]),
      .data(rom_data)
  );

  // quadrant and direction
  wire signed [15:0] near_value = {1'b0, rom_data[14:0]};
  wire signed [15:0] far_value = {1'b0, rom_data[29:15]};
  reg signed  [15:0] cosine;
  reg signed  [15:0] sine;

  always @(*) begin
    case (quadrant)
      2'd0: begin
        cosine = near_value;
        sine   = far_value;
      end
      2'd1: begin
        cosine = -far_value;
        sine   = near_value;
      end
      default: begin
        cosine = -near_value;
        sine   = -far_value;
      end
    endcase
  end

  reg signed [15:0] data_re_s1;
  reg signed [15:0] data_im_s1;
  reg signed [15:0] twiddle_re_s1;
  reg signed [15:0] twiddle_im_s1;
  reg               bypass_s1;

  always @(posedge clk) begin
    data_re_s1    <= in_re;
    data_im_s1    <= in_im;
    twiddle_re_s1 <= cosine;
    twiddle_im_s1 <= in_inv ? sine : -sine;
    bypass_s1     <= index == {INDEX_W{1'b0}};
  end

  wire multiply_sat;

  mgn_fft_cmul u_cmul (
      .clk   (clk),
      .a_re  (data_re_s1),
      .a_im  (data_im_s1),
      .b_re  (twiddle_re_s1),
      .b_im  (twiddle_im_s1),
      .bypass(bypass_s1),
      .y_re  (out_re),
      .y_im  (out_im),
      .y_sat (multiply_sat)
  );

  // frame control beside the data
  reg     [LANES-1:0] valid_line;
  reg     [     12:0] pos_line   [0:LANES-2];
  reg     [      1:0] id_line    [0:LANES-2];
  reg     [LANES-2:0] inv_line;
  integer             lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_line <= {LANES{1'b0}};
    else if (clear) valid_line <= {LANES{1'b0}};
    else valid_line <= {valid_line[LANES-2:0], in_valid};
  end

  always @(posedge clk) begin
    pos_line[0] <= in_pos;
    id_line[0]  <= in_id;
    inv_line[0] <= in_inv;
    for (lane = 1; lane < LANES - 1; lane = lane + 1) begin
      pos_line[lane] <= pos_line[lane-1];
      id_line[lane]  <= id_line[lane-1];
      inv_line[lane] <= inv_line[lane-1];
    end
    out_pos <= pos_line[LANES-2];
    out_id  <= id_line[LANES-2];
    out_inv <= inv_line[LANES-2];
    sat_id  <= id_line[LANES-2];
  end

  assign out_valid = valid_line[LANES-1];

  assign sat = multiply_sat & valid_line[LANES-1];

endmodule
