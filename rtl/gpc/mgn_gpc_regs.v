// Confirmation register window: control, candidate table, counters and the
// per-candidate result read-back. Result reads go through the result RAM
// and are answered three cycles after the request.
module mgn_gpc_regs (
    input wire clk,
    input wire rst_n,

    // register bus
    input  wire        ctl_rb_req,
    input  wire        ctl_rb_write,
    input  wire [11:0] ctl_rb_addr,
    input  wire [31:0] ctl_rb_wdata,
    output reg         gpc_rb_ack,
    output reg  [31:0] gpc_rb_rdata,
    output reg         gpc_rb_err,

    // settings
    output wire [1727:0] gpc_cand_table,
    output reg  [   3:0] reg_lag_shift,
    output reg  [   5:0] reg_res_sel,

    // status
    input wire        unit_idle,
    input wire        result_valid,
    input wire [ 6:0] result_count,
    input wire        result_lag_sat,
    input wire        result_dft_sat,
    input wire [31:0] stall_count,
    input wire [31:0] tap_count,

    // selected candidate
    input  wire         sel_data,
    input  wire         sel_amb_lo,
    input  wire         sel_amb_hi,
    input  wire [  2:0] sel_seen,
    input  wire [ 31:0] sel_centre,
    input  wire [ 31:0] sel_lower,
    input  wire [ 31:0] sel_upper,
    output wire         res_rd_en,
    input  wire [143:0] res_rdata
);

  `include "mgn_gpc_defs.vh"

  localparam [11:0] ADDR_STATUS = 12'h000;
  localparam [11:0] ADDR_CTRL = 12'h004;
  localparam [11:0] ADDR_STALLS = 12'h008;
  localparam [11:0] ADDR_TAPPED = 12'h00C;
  localparam [11:0] ADDR_RES_SEL = 12'h010;
  localparam [11:0] ADDR_RES_INFO = 12'h014;
  localparam [11:0] ADDR_RES_STAT_LO = 12'h018;
  localparam [11:0] ADDR_RES_STAT_HI = 12'h01C;
  localparam [11:0] ADDR_RES_NEXT_LO = 12'h020;
  localparam [11:0] ADDR_RES_NEXT_HI = 12'h024;
  localparam [11:0] ADDR_RES_CENTRE = 12'h028;
  localparam [11:0] ADDR_RES_LOWER = 12'h02C;
  localparam [11:0] ADDR_RES_UPPER = 12'h030;
  localparam [3:0] TABLE_PAGE = 4'h1;

  reg [GPC_CAND_W-1:0] cand_entry[0:GPC_CANDS-1];

  genvar g;
  generate
    for (g = 0; g < GPC_CANDS; g = g + 1) begin : g_table
      assign gpc_cand_table[GPC_CAND_W*g+:GPC_CAND_W] = cand_entry[g];
    end
  endgenerate

  wire table_hit = ctl_rb_addr[11:8] == TABLE_PAGE;
  wire [5:0] table_index = ctl_rb_addr[7:2];
  wire result_read = ctl_rb_req && !ctl_rb_write && ctl_rb_addr >= ADDR_RES_INFO &&
      ctl_rb_addr <= ADDR_RES_UPPER;
  wire shown = result_valid && ({1'b0, reg_res_sel} < result_count);

  assign res_rd_en = result_read;

  // result read in flight
  reg  [ 2:0] result_pipe;
  reg  [11:0] result_addr;

  wire [63:0] res_stat = res_rdata[GPC_RES_STAT_LSB+:64];
  wire [63:0] res_next = res_rdata[GPC_RES_NEXT_LSB+:64];
  wire [ 4:0] res_k = res_rdata[GPC_RES_K_LSB+:5];
  wire [ 4:0] res_phase = res_rdata[GPC_RES_PHASE_LSB+:5];

  reg  [31:0] result_word;

  always @(*) begin
    case (result_addr)
      ADDR_RES_INFO: begin
        result_word = {
          11'd0,
          res_phase,
          3'd0,
          res_k,
          2'd0,
          sel_seen[0],
          sel_seen[2],
          sel_seen[1],
          sel_amb_hi,
          sel_amb_lo,
          sel_data
        };
      end
      ADDR_RES_STAT_LO: result_word = res_stat[31:0];
      ADDR_RES_STAT_HI: result_word = res_stat[63:32];
      ADDR_RES_NEXT_LO: result_word = res_next[31:0];
      ADDR_RES_NEXT_HI: result_word = res_next[63:32];
      ADDR_RES_CENTRE:  result_word = sel_centre;
      ADDR_RES_LOWER:   result_word = sel_lower;
      ADDR_RES_UPPER:   result_word = sel_upper;
      default:          result_word = 32'd0;
    endcase
    if (!shown) begin
      result_word = 32'd0;
    end
  end

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gpc_rb_ack    <= 1'b0;
      gpc_rb_rdata  <= 32'd0;
      gpc_rb_err    <= 1'b0;
      reg_lag_shift <= 4'd0;
      reg_res_sel   <= 6'd0;
      result_pipe   <= 3'd0;
      result_addr   <= 12'd0;
      for (i = 0; i < GPC_CANDS; i = i + 1) begin
        cand_entry[i] <= {GPC_CAND_W{1'b0}};
      end
    end else begin
      gpc_rb_ack   <= 1'b0;
      gpc_rb_rdata <= 32'd0;
      gpc_rb_err   <= 1'b0;
      result_pipe  <= {result_pipe[1:0], result_read};
      if (result_read) begin
        result_addr <= ctl_rb_addr;
      end
      if (result_pipe[2]) begin
        gpc_rb_ack   <= 1'b1;
        gpc_rb_rdata <= result_word;
      end
      if (ctl_rb_req && !result_read) begin
        gpc_rb_ack <= 1'b1;
        if (ctl_rb_write) begin
          if (ctl_rb_addr == ADDR_CTRL) begin
            reg_lag_shift <= ctl_rb_wdata[3:0];
          end else if (ctl_rb_addr == ADDR_RES_SEL) begin
            reg_res_sel <= ctl_rb_wdata[5:0];
          end else if (table_hit) begin
            cand_entry[table_index] <= {
              ctl_rb_wdata[30:24], ctl_rb_wdata[22:16], ctl_rb_wdata[12:0]
            };
          end else begin
            gpc_rb_err <= 1'b1;
          end
        end else if (table_hit) begin
          gpc_rb_rdata <= {
            1'b0,
            cand_entry[table_index][GPC_CAND_PLANE_LSB+:7],
            1'b0,
            cand_entry[table_index][GPC_CAND_BIN_LSB+:7],
            3'd0,
            cand_entry[table_index][GPC_CAND_POINT_LSB+:13]
          };
        end else begin
          case (ctl_rb_addr)
            ADDR_STATUS: begin
              gpc_rb_rdata <= {28'd0, result_dft_sat, result_lag_sat, result_valid, unit_idle};
            end
            ADDR_CTRL:    gpc_rb_rdata <= {28'd0, reg_lag_shift};
            ADDR_STALLS:  gpc_rb_rdata <= stall_count;
            ADDR_TAPPED:  gpc_rb_rdata <= tap_count;
            ADDR_RES_SEL: gpc_rb_rdata <= {26'd0, reg_res_sel};
            default:      gpc_rb_err <= 1'b1;
          endcase
        end
      end
    end
  end

  wire unused_result = ^{res_rdata[143:138], ctl_rb_addr[1:0], ctl_rb_wdata[31],
                         ctl_rb_wdata[23], ctl_rb_wdata[15:13]};

endmodule
