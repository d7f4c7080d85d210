// Job-end combination. For GPCDD we load each candidate's M lag sums into
// the DFT buffer and keep the largest bin power and its bin. For MCDD we
// form, for every overlay phase, the overlay-weighted sums over the residues
// one lag at a time, run the 32-point DFT on them and keep the best and the
// next phase score. Candidates go one after the other, and the best
// candidate of the job is tracked as they finish.
module mgn_gpc_comb (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // job settings
    input wire        start,
    input wire        cfg_nh,
    input wire [ 4:0] cfg_m,
    input wire        cfg_len20,
    input wire [ 6:0] cfg_cand_n,
    input wire [19:0] cfg_overlay,
    input wire [63:0] cand_data,

    // lag sum RAM, read only
    output reg         lag_en,
    output reg  [10:0] lag_addr,
    input  wire [63:0] lag_rdata,

    // per-candidate results
    output reg         res_en,
    output reg [  5:0] res_addr,
    output reg [143:0] res_wdata,

    output reg        done,
    output reg        best_valid,
    output reg [ 5:0] best_cand,
    output reg [63:0] best_stat,
    output reg [63:0] best_next,
    output reg [ 4:0] best_k,
    output reg [ 4:0] best_phase,
    output reg        dft_sat
);

  `include "mgn_gpc_defs.vh"

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_NEXT = 3'd1;
  localparam [2:0] ST_READ = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_DFT = 3'd4;
  localparam [2:0] ST_WAIT = 3'd5;
  localparam [2:0] ST_STORE = 3'd6;

  localparam [4:0] NH_LAGS = GPC_NH_LAGS[4:0];
  localparam [2:0] DRAIN_CYCLES = 3'd5;

  reg  [   2:0] state;
  reg  [   6:0] cand;
  reg  [   4:0] phase;
  reg  [   4:0] lag;
  reg  [   4:0] residue;
  reg  [   4:0] index_now;
  reg  [   4:0] index_old;
  reg  [  10:0] read_addr;
  reg  [  10:0] lag_row;
  reg  [   2:0] drain_count;
  reg  [   4:0] overlay_len;

  // per-candidate phase scores
  reg  [  63:0] cand_stat;
  reg  [  63:0] cand_next;
  reg  [   4:0] cand_k;
  reg  [   4:0] cand_phase;
  reg           cand_scored;
  reg           cand_has_next;

  // DFT buffer
  reg  [  63:0] buffer        [0:GPC_DFT_IN_MAX-1];
  wire [1215:0] buffer_flat;
  reg           dft_start;
  wire          dft_done;
  wire [  63:0] dft_power;
  wire [   4:0] dft_bin;
  wire          dft_clipped;

  genvar g;
  generate
    for (g = 0; g < GPC_DFT_IN_MAX; g = g + 1) begin : g_flat
      assign buffer_flat[64*g+:64] = buffer[g];
    end
  endgenerate

  mgn_gpc_dft u_dft (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .start    (dft_start),
      .in_count (cfg_nh ? NH_LAGS : cfg_m),
      .half_size(!cfg_nh),
      .in_data  (buffer_flat),
      .done     (dft_done),
      .max_power(dft_power),
      .max_bin  (dft_bin),
      .clipped  (dft_clipped)
  );

  // read sequencing
  wire        read_issue = state == ST_READ;
  wire        residue_last = residue == overlay_len - 5'd1;
  wire        lag_last = cfg_nh ? (lag == NH_LAGS) : (lag == cfg_m);
  wire        read_last = cfg_nh ? (lag_last && residue_last) : lag_last;
  wire [31:0] overlay_padded = {12'd0, cfg_overlay};
  wire        weight_negative = overlay_padded[index_now] ^ overlay_padded[index_old];
  wire [ 4:0] wrap_now = (index_now == overlay_len - 5'd1) ? 5'd0 : index_now + 5'd1;
  wire [ 4:0] wrap_old = (index_old == overlay_len - 5'd1) ? 5'd0 : index_old + 5'd1;

  // (phase - lag) mod L for the next lag, lag counting up from 1
  reg  [ 4:0] index_start_old;
  wire [ 4:0] old_next = (index_start_old == 5'd0) ? overlay_len - 5'd1 : index_start_old - 5'd1;

  always @(*) begin
    lag_en   = read_issue;
    lag_addr = read_addr;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= ST_IDLE;
      cand            <= 7'd0;
      phase           <= 5'd0;
      lag             <= 5'd0;
      residue         <= 5'd0;
      index_now       <= 5'd0;
      index_old       <= 5'd0;
      index_start_old <= 5'd0;
      read_addr       <= 11'd0;
      lag_row         <= 11'd0;
      drain_count     <= 3'd0;
      overlay_len     <= 5'd0;
      dft_start       <= 1'b0;
      cand_stat       <= 64'd0;
      cand_next       <= 64'd0;
      cand_k          <= 5'd0;
      cand_phase      <= 5'd0;
      cand_scored     <= 1'b0;
      cand_has_next   <= 1'b0;
    end else begin
      dft_start <= 1'b0;
      if (flush) begin
        state <= ST_IDLE;
      end else begin
        case (state)
          ST_IDLE: begin
            if (start) begin
              cand        <= 7'd0;
              overlay_len <= cfg_len20 ? 5'd20 : 5'd10;
              state       <= ST_NEXT;
            end
          end
          ST_NEXT: begin
            cand_scored   <= 1'b0;
            cand_has_next <= 1'b0;
            cand_stat     <= 64'd0;
            cand_next     <= 64'd0;
            cand_k        <= 5'd0;
            cand_phase    <= 5'd0;
            phase         <= 5'd0;
            if (cand == cfg_cand_n) begin
              state <= ST_IDLE;
            end else if (!cand_data[cand[5:0]]) begin
              state <= ST_STORE;
            end else begin
              lag             <= 5'd1;
              residue         <= 5'd0;
              // lag 1 of phase 0: indices 0 and L - 1
              index_now       <= 5'd0;
              index_old       <= overlay_len - 5'd1;
              index_start_old <= overlay_len - 5'd1;
              lag_row         <= nh_row(cand[1:0]);
              read_addr       <= cfg_nh ? nh_row(cand[1:0]) : {1'b0, cand[5:0], 4'd0};
              state           <= ST_READ;
            end
          end
          ST_READ: begin
            if (read_last) begin
              drain_count <= DRAIN_CYCLES;
              state       <= ST_DRAIN;
            end else if (cfg_nh && !residue_last) begin
              residue   <= residue + 5'd1;
              read_addr <= read_addr + 11'd19;
              index_now <= wrap_now;
              index_old <= wrap_old;
            end else begin
              // next lag
              lag             <= lag + 5'd1;
              residue         <= 5'd0;
              index_now       <= phase;
              index_old       <= old_next;
              index_start_old <= old_next;
              read_addr       <= cfg_nh ? lag_row + {6'd0, lag} : read_addr + 11'd1;
            end
          end
          ST_DRAIN: begin
            drain_count <= drain_count - 3'd1;
            if (drain_count == 3'd0) begin
              dft_start <= 1'b1;
              state     <= ST_DFT;
            end
          end
          ST_DFT: begin
            state <= ST_WAIT;
          end
          ST_WAIT: begin
            if (dft_done) begin
              if (!cand_scored || dft_power > cand_stat) begin
                cand_stat     <= dft_power;
                cand_k        <= dft_bin;
                cand_phase    <= phase;
                cand_next     <= cand_stat;
                cand_has_next <= cand_scored;
              end else if (!cand_has_next || dft_power > cand_next) begin
                cand_next     <= dft_power;
                cand_has_next <= 1'b1;
              end
              cand_scored <= 1'b1;
              if (cfg_nh && phase != overlay_len - 5'd1) begin
                // next phase: lag 1 pairs indices phase + 1 and phase
                phase           <= phase + 5'd1;
                lag             <= 5'd1;
                residue         <= 5'd0;
                index_now       <= phase + 5'd1;
                index_old       <= phase;
                index_start_old <= phase;
                read_addr       <= lag_row;
                state           <= ST_READ;
              end else begin
                state <= ST_STORE;
              end
            end
          end
          ST_STORE: begin
            cand  <= cand + 7'd1;
            state <= ST_NEXT;
          end
          default: state <= ST_IDLE;
        endcase
      end
    end
  end

  function [10:0] nh_row(input [1:0] index);
    reg [10:0] wide;
    begin
      // index x 20 x 19
      wide   = {9'd0, index};
      nh_row = (wide << 8) + (wide << 6) + (wide << 5) + (wide << 4) + (wide << 3) + (wide << 2);
    end
  endfunction

  // read data path: two cycles to data
  reg [1:0] pipe_valid;
  reg [4:0] pipe_lag      [0:1];
  reg [1:0] pipe_first;
  reg [1:0] pipe_last;
  reg [1:0] pipe_negative;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= 2'd0;
    end else if (flush) begin
      pipe_valid <= 2'd0;
    end else begin
      pipe_valid <= {pipe_valid[0], read_issue};
    end
  end

  always @(posedge clk) begin
    pipe_lag[0]   <= lag - 5'd1;
    pipe_lag[1]   <= pipe_lag[0];
    pipe_first    <= {pipe_first[0], !cfg_nh || residue == 5'd0};
    pipe_last     <= {pipe_last[0], !cfg_nh || residue_last};
    pipe_negative <= {pipe_negative[0], cfg_nh && weight_negative};
  end

  // weighted sum over the residues
  wire signed [31:0] data_re = lag_rdata[31:0];
  wire signed [31:0] data_im = lag_rdata[63:32];
  wire signed [36:0] term_re = pipe_negative[1] ? -{{5{data_re[31]}}, data_re} : {{5{data_re[31]}}, data_re};
  wire signed [36:0] term_im = pipe_negative[1] ? -{{5{data_im[31]}}, data_im} : {{5{data_im[31]}}, data_im};
  reg signed [36:0] weighted_re;
  reg signed [36:0] weighted_im;
  wire signed [36:0] total_re = (pipe_first[1] ? 37'sd0 : weighted_re) + term_re;
  wire signed [36:0] total_im = (pipe_first[1] ? 37'sd0 : weighted_im) + term_im;

  reg sum_valid;
  reg [4:0] sum_lag;
  reg signed [36:0] sum_re;
  reg signed [36:0] sum_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= pipe_valid[1] && pipe_last[1] && !flush;
    end
  end

  always @(posedge clk) begin
    if (pipe_valid[1]) begin
      weighted_re <= total_re;
      weighted_im <= total_im;
    end
    sum_lag <= pipe_lag[1];
    sum_re  <= total_re;
    sum_im  <= total_im;
  end

  // buffer entry: GPCDD takes the lag sum, MCDD rounds by 2^-4 and clips
  localparam signed [36:0] NH_HALF = 37'sd1 <<< (GPC_NH_SHIFT - 1);

  wire signed [36:0] nh_re = (sum_re + NH_HALF) >>> GPC_NH_SHIFT;
  wire signed [36:0] nh_im = (sum_im + NH_HALF) >>> GPC_NH_SHIFT;
  wire nh_re_fits = nh_re[36:31] == {6{nh_re[31]}};
  wire nh_im_fits = nh_im[36:31] == {6{nh_im[31]}};
  wire [31:0] clip_re = nh_re_fits ? nh_re[31:0] : (nh_re[36] ? 32'h8000_0000 : 32'h7FFF_FFFF);
  wire [31:0] clip_im = nh_im_fits ? nh_im[31:0] : (nh_im[36] ? 32'h8000_0000 : 32'h7FFF_FFFF);

  integer b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < GPC_DFT_IN_MAX; b = b + 1) begin
        buffer[b] <= 64'd0;
      end
    end else if (sum_valid) begin
      buffer[sum_lag] <= cfg_nh ? {clip_im, clip_re} : {sum_im[31:0], sum_re[31:0]};
    end
  end

  // results and the job's best candidate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_en     <= 1'b0;
      res_addr   <= 6'd0;
      res_wdata  <= {GPC_RES_W{1'b0}};
      done       <= 1'b0;
      best_valid <= 1'b0;
      best_cand  <= 6'd0;
      best_stat  <= 64'd0;
      best_next  <= 64'd0;
      best_k     <= 5'd0;
      best_phase <= 5'd0;
      dft_sat    <= 1'b0;
    end else begin
      res_en <= 1'b0;
      done   <= 1'b0;
      if (start) begin
        best_valid <= 1'b0;
        best_cand  <= 6'd0;
        best_stat  <= 64'd0;
        best_next  <= 64'd0;
        best_k     <= 5'd0;
        best_phase <= 5'd0;
        dft_sat    <= 1'b0;
      end else if (!flush) begin
        if (state == ST_WAIT && dft_done && dft_clipped) begin
          dft_sat <= 1'b1;
        end
        if (sum_valid && cfg_nh && !(nh_re_fits && nh_im_fits)) begin
          dft_sat <= 1'b1;
        end
        if (state == ST_STORE) begin
          res_en    <= 1'b1;
          res_addr  <= cand[5:0];
          res_wdata <= {6'd0, cand_phase, cand_k, cand_next, cand_stat};
          if (cand_scored && (!best_valid || cand_stat > best_stat)) begin
            best_valid <= 1'b1;
            best_cand  <= cand[5:0];
            best_stat  <= cand_stat;
            best_next  <= cand_next;
            best_k     <= cand_k;
            best_phase <= cand_phase;
          end
        end
        if (state == ST_NEXT && cand == cfg_cand_n) begin
          done <= 1'b1;
        end
      end
    end
  end

endmodule
