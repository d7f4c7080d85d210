// Code generator invariants: register bus answers, seek, step and bookmark rules

module mgn_cgen_chk #(
    parameter int AbortBound = 0
) (
    input logic        clk_core,
    input logic        core_rst_n,
    input logic        ctl_rb_req,
    input logic [11:0] ctl_rb_addr,
    input logic        cgen_rb_ack,
    input logic [31:0] cgen_rb_rdata,
    input logic        cgen_rb_err,
    input logic        ctl_job_start,
    input logic        ctl_job_abort,
    input logic        wipe_gen_load,
    input logic        wipe_gen_step,
    input logic        wipe_gen_mark,
    input logic        wipe_gen_restore,
    input logic        cgen_acq_ready,
    input logic        cgen_idle,
    input logic [19:0] acq_index,
    input logic        acq_slot,
    input logic        cgen_acq_slot,
    input logic [19:0] cgen_code_last_q,
    input logic [ 1:0] cgen_mode_q,
    input logic [ 1:0] cgen_l2c_sel_q
);

  default clocking @(posedge clk_core);
  endclocking
  default disable iff (!core_rst_n);

  // register bus
  // MEM_DATA waits for the code memory and is answered within 13 cycles
  localparam logic [11:0] MemData = 12'h024;
  logic data_wait;

  ack_follows_req :
  assert property (ctl_rb_req && ctl_rb_addr != MemData |=> cgen_rb_ack)
  else $error("mgn_cgen: register request not answered in the next cycle");

  ack_only_after_req :
  assert property (cgen_rb_ack |-> $past(ctl_rb_req) || $past(data_wait))
  else $error("mgn_cgen: ack without a request");

  mgn_cycle_bound_chk #(
      .Bound  (12),
      .Waiting("mgn_cgen: MEM_DATA not answered"),
      .Since  ("its request")
  ) data_answer_bounded (
      .clk_core  (clk_core),
      .core_rst_n(core_rst_n),
      .start     (ctl_rb_req && ctl_rb_addr == MemData),
      .stop      (cgen_rb_ack),
      .check     (1'b1),
      .counting  (data_wait)
  );

  quiet_without_ack :
  assert property (!cgen_rb_ack |-> cgen_rb_rdata == 32'd0 && !cgen_rb_err)
  else $error("mgn_cgen: read data or error outside an ack");

  // generator state
  ready_excludes_seek :
  assert property (!(cgen_acq_ready && !cgen_idle))
  else $error("mgn_cgen: ready while a seek runs");

  index_in_code :
  assert property (cgen_acq_ready |-> acq_index <= cgen_code_last_q)
  else $error("mgn_cgen: chip index %0d past the code length", acq_index);

  step_ignored_when_not_ready :
  assert property (!cgen_acq_ready && cgen_idle && !wipe_gen_load && !ctl_job_start |=> $stable(
      acq_index
  ) && $stable(
      acq_slot
  ))
  else $error("mgn_cgen: generator moved while neither ready nor seeking");

  step_moves :
  assert property (cgen_acq_ready && wipe_gen_step && !wipe_gen_load && !ctl_job_start
                   && !ctl_job_abort |=> !$stable(
      {acq_index, acq_slot}
  ) || cgen_code_last_q == 0)
  else $error("mgn_cgen: a step did not move the generator");

  // slots and bookmark
  logic        marked_q;
  logic [20:0] mark_position_q;

  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      marked_q        <= 1'b0;
      mark_position_q <= '0;
    end else if (ctl_job_start) begin
      marked_q <= 1'b0;
    end else if (wipe_gen_mark && cgen_acq_ready) begin
      marked_q        <= 1'b1;
      mark_position_q <= {acq_index, acq_slot};
    end
  end

  slot_only_with_both_codes :
  assert property (cgen_acq_slot |-> cgen_mode_q == 2'd2 && cgen_l2c_sel_q == 2'd0)
  else $error("mgn_cgen: CL slot outside mode 2 with both codes");

  mark_when_ready :
  assert property (wipe_gen_mark |-> cgen_acq_ready && !wipe_gen_load && !wipe_gen_step &&
                   !wipe_gen_restore)
  else $error("mgn_cgen: bookmark mark while not ready or with a load, step or restore");

  restore_when_ready :
  assert property (wipe_gen_restore |-> cgen_acq_ready && !wipe_gen_load && !wipe_gen_step)
  else $error("mgn_cgen: bookmark restore while not ready or with a load or step");

  restore_after_mark :
  assert property (wipe_gen_restore |-> marked_q)
  else $error("mgn_cgen: bookmark restore before any mark of the job");

  restore_returns :
  // a memory code refills its words after a restore, so only the shift-register modes take two cycles
  assert property (wipe_gen_restore && !ctl_job_start && !ctl_job_abort && cgen_mode_q != 2'd3 |=>
                   !cgen_acq_ready ##1 cgen_acq_ready && {acq_index, acq_slot} == mark_position_q)
  else $error("mgn_cgen: restore did not return to the bookmark in two cycles");

  load_drops_ready :
  assert property (wipe_gen_load && !ctl_job_start && !ctl_job_abort |=> !cgen_acq_ready)
  else $error("mgn_cgen: ready high in the cycle after a load");

  halt_clears_ready :
  assert property (ctl_job_start || ctl_job_abort |=> !cgen_acq_ready && cgen_idle)
  else $error("mgn_cgen: ready or seek survived a job start or abort");

  // Abort bound, the concurrent twin of cgen_prog:abort. After ctl_job_abort the
  // unit must show idle within AbortBound + 1 cycles, unless a new job starts.
  mgn_cycle_bound_chk #(
      .Bound  (AbortBound),
      .Waiting("mgn_cgen: still busy"),
      .Since  ("an abort")
  ) abort_bounded (
      .clk_core  (clk_core),
      .core_rst_n(core_rst_n),
      .start     (ctl_job_abort),
      .stop      (ctl_job_start || cgen_idle),
      .check     (1'b1),
      .counting  ()
  );

endmodule

bind mgn_cgen mgn_cgen_chk u_mgn_cgen_chk (
    .clk_core        (clk_core),
    .core_rst_n      (core_rst_n),
    .ctl_rb_req      (ctl_rb_req),
    .ctl_rb_addr     (ctl_rb_addr),
    .cgen_rb_ack     (cgen_rb_ack),
    .cgen_rb_rdata   (cgen_rb_rdata),
    .cgen_rb_err     (cgen_rb_err),
    .ctl_job_start   (ctl_job_start),
    .ctl_job_abort   (ctl_job_abort),
    .wipe_gen_load   (wipe_gen_load),
    .wipe_gen_step   (wipe_gen_step),
    .cgen_acq_ready  (cgen_acq_ready),
    .cgen_idle       (cgen_idle),
    .acq_index       (acq_index),
    .acq_slot        (acq_slot),
    .cgen_acq_slot   (cgen_acq_slot),
    .cgen_code_last_q(cgen_code_last_q),
    .cgen_mode_q     (cgen_mode_q),
    .cgen_l2c_sel_q  (cgen_l2c_sel_q),
    .wipe_gen_mark   (wipe_gen_mark),
    .wipe_gen_restore(wipe_gen_restore)
);

// Code memory arbiter: one grant a cycle, only to a requester, within REQS - 1 cycles of a held request
module mgn_cgen_arb_chk #(
    parameter int REQS = 10
) (
    input logic            clk,
    input logic            rst_n,
    input logic [REQS-1:0] req,
    input logic [REQS-1:0] gnt
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  int wait_q[REQS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int requester = 0; requester < REQS; requester++) wait_q[requester] <= 0;
    end else begin
      for (int requester = 0; requester < REQS; requester++) begin
        wait_q[requester] <= (req[requester] && !gnt[requester]) ? wait_q[requester] + 1 : 0;
      end
    end
  end

  one_grant :
  assert property ($onehot0(gnt))
  else $error("mgn_cgen_arb: two grants in one cycle");

  grant_requested :
  assert property ((gnt & ~req) == '0)
  else $error("mgn_cgen_arb: grant without a request");

  for (genvar requester = 0; requester < REQS; requester++) begin : g_requester
    request_held :
    assert property (req[requester] && !gnt[requester] |=> req[requester])
    else $error("mgn_cgen_arb: request %0d dropped before its grant", requester);

    wait_bounded :
    assert property (wait_q[requester] <= REQS - 1)
    else $error("mgn_cgen_arb: request %0d waited %0d cycles", requester, wait_q[requester]);
  end

endmodule

bind mgn_cgen_arb mgn_cgen_arb_chk #(
    .REQS(REQS)
) u_mgn_cgen_arb_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .gnt  (gnt)
);

// Code memory waits per requester class, from the cycle a read is raised to its data
module mgn_cgen_mem_chk (
    input logic        clk_core,
    input logic        core_rst_n,
    input logic [ 9:0] mem_gnt,
    input logic [ 7:0] acq_mem_age,
    input logic [ 7:0] apb_age_q,
    input logic [ 7:0] trk_mem_seek,
    input logic [63:0] trk_mem_age
);

  localparam int BoundAcq = 24;
  localparam int BoundLane = 72;
  localparam int BoundSeek = 72;
  localparam int BoundApb = 11;

  default clocking @(posedge clk_core);
  endclocking
  default disable iff (!core_rst_n);

  acq_bounded :
  assert property (mem_gnt[0] |-> acq_mem_age + 2 <= BoundAcq)
  else $error("mgn_cgen: acquisition read waits %0d cycles", acq_mem_age + 2);

  apb_bounded :
  assert property (mem_gnt[9] |-> apb_age_q + 2 <= BoundApb)
  else $error("mgn_cgen: APB access waits %0d cycles", apb_age_q + 2);

  for (genvar lane = 0; lane < 8; lane++) begin : g_lane
    lane_bounded :
    assert property (mem_gnt[1+lane] |-> trk_mem_age[lane*8+:8] + 2 <=
                     (trk_mem_seek[lane] ? BoundSeek : BoundLane))
    else $error("mgn_cgen: lane %0d read waits %0d cycles", lane, trk_mem_age[lane*8+:8] + 2);
  end

endmodule

bind mgn_cgen mgn_cgen_mem_chk u_mgn_cgen_mem_chk (
    .clk_core    (clk_core),
    .core_rst_n  (core_rst_n),
    .mem_gnt     (mem_gnt),
    .acq_mem_age (acq_mem_age),
    .apb_age_q   (apb_age_q),
    .trk_mem_seek(trk_mem_seek),
    .trk_mem_age (trk_mem_age)
);
