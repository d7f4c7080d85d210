// Sequential restoring divider, one quotient bit per cycle. The dividend is
// shifted in from its top bit, so a division takes NUM_W cycles from start
// to done. A zero divisor gives an all-ones quotient; callers test for it.
module mgn_lpa_div #(
    parameter integer NUM_W = 48,
    parameter integer DEN_W = 24
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             start,
    input  wire [NUM_W-1:0] numerator,
    input  wire [DEN_W-1:0] denominator,
    output reg              done,
    output wire [NUM_W-1:0] quotient,
    output wire [DEN_W-1:0] remainder
);

  localparam integer COUNT_W = 7;

  reg                div_run_q;
  reg  [COUNT_W-1:0] div_count_q;
  reg  [  NUM_W-1:0] div_quot_q;
  reg  [  DEN_W-1:0] div_rem_q;
  reg  [  DEN_W-1:0] div_den_q;

  wire [    DEN_W:0] div_trial;
  wire               div_fits;

  assign div_trial = {div_rem_q, div_quot_q[NUM_W-1]};
  assign div_fits  = (div_trial >= {1'b0, div_den_q});
  assign quotient  = div_quot_q;
  assign remainder = div_rem_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_run_q   <= 1'b0;
      div_count_q <= {COUNT_W{1'b0}};
      div_quot_q  <= {NUM_W{1'b0}};
      div_rem_q   <= {DEN_W{1'b0}};
      div_den_q   <= {DEN_W{1'b0}};
      done        <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        div_run_q   <= 1'b1;
        div_count_q <= NUM_W[COUNT_W-1:0];
        div_quot_q  <= numerator;
        div_rem_q   <= {DEN_W{1'b0}};
        div_den_q   <= denominator;
      end else if (div_run_q) begin
        if (div_fits) begin
          div_rem_q <= div_trial[DEN_W-1:0] - div_den_q;
        end else begin
          div_rem_q <= div_trial[DEN_W-1:0];
        end
        div_quot_q  <= {div_quot_q[NUM_W-2:0], div_fits};
        div_count_q <= div_count_q - 1'b1;
        if (div_count_q == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
          div_run_q <= 1'b0;
          done      <= 1'b1;
        end
      end
    end
  end

endmodule
