// Code memory arbiter at three requesters: every held request is granted within two cycles
module mgn_cgen_arb_formal (
    input wire       clk_core,
    input wire       core_rst_n,
    input wire [2:0] req
);

  localparam integer REQS = 3;
  localparam integer BOUND = REQS - 1;

  wire [REQS-1:0] gnt;
  wire            gnt_any;

  mgn_cgen_arb #(
      .REQS (REQS),
      .PTR_W(2)
  ) u_arb (
      .clk    (clk_core),
      .rst_n  (core_rst_n),
      .req    (req),
      .gnt    (gnt),
      .gnt_any(gnt_any)
  );

  // reset in the first cycle only
  reg formal_init_q = 1'b1;

  always @(posedge clk_core) formal_init_q <= 1'b0;

  always @(*) begin
    assume (core_rst_n == !formal_init_q);
  end

  // a requester holds its request until the grant
  reg [REQS-1:0] req_q;
  reg [REQS-1:0] gnt_q;

  always @(posedge clk_core) begin
    req_q <= req;
    gnt_q <= gnt;
  end

  always @(*) begin
    if (!formal_init_q) begin
      assume ((req_q & ~gnt_q & ~req) == {REQS{1'b0}});
    end
  end

  // cycles each request has waited
  reg [2:0] wait_q[0:REQS-1];
  integer requester;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (requester = 0; requester < REQS; requester = requester + 1) begin
        wait_q[requester] <= 3'd0;
      end
    end else begin
      for (requester = 0; requester < REQS; requester = requester + 1) begin
        wait_q[requester] <= (req[requester] && !gnt[requester]) ? wait_q[requester] + 3'd1 : 3'd0;
      end
    end
  end

  always @(*) begin
    if (core_rst_n) begin
      one_grant : assert ((gnt & (gnt - 1'b1)) == {REQS{1'b0}});
      grant_requested : assert ((gnt & ~req) == {REQS{1'b0}});
      grant_when_asked : assert (gnt_any == (req != {REQS{1'b0}}));
      wait0_bounded : assert (wait_q[0] <= BOUND);
      wait1_bounded : assert (wait_q[1] <= BOUND);
      wait2_bounded : assert (wait_q[2] <= BOUND);
    end
  end

endmodule
