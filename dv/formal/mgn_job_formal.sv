// Control unit side of a chain unit harness, with the abort bound
module mgn_job_formal #(
    parameter integer ABORT_BOUND   = 0,
    parameter integer ABORT_CHECKED = 1
) (
    input  wire       clk_core,
    input  wire       core_rst_n,
    input  wire       ctl_job_start,
    input  wire       ctl_job_abort,
    input  wire       unit_idle,
    output wire       aborting,
    output wire [7:0] abort_cycles
);

  // reset in the first cycle only
  reg formal_init_q = 1'b1;

  always @(posedge clk_core) formal_init_q <= 1'b0;

  always @(*) begin
    assume (core_rst_n == !formal_init_q);
  end

  // The control unit starts a job only when every unit is idle, and never
  // starts and aborts in one cycle.
  always @(*) begin
    if (!unit_idle) assume (!ctl_job_start);
    assume (!(ctl_job_start && ctl_job_abort));
  end

  // cycles from an abort to the idle flag, ended early by a new job
  mgn_bound_formal #(
      .BOUND  (ABORT_BOUND),
      .COUNT_W(8),
      .CHECKED(ABORT_CHECKED)
  ) u_abort (
      .clk_core    (clk_core),
      .core_rst_n  (core_rst_n),
      .phase_clear (1'b0),
      .phase_end   (!ctl_job_abort && (ctl_job_start || unit_idle)),
      .phase_begin (ctl_job_abort),
      .phase_on    (aborting),
      .phase_cycles(abort_cycles)
  );

endmodule
