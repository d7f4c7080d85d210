// Peak search invariants: register bus, list order, zone request and done

module mgn_pk_chk #(
    parameter int AbortBound = 0,
    parameter int DoneBound  = 255
) (
    input logic            clk_core,
    input logic            core_rst_n,
    input logic            ctl_rb_req,
    input logic            pk_rb_ack,
    input logic            ctl_job_start,
    input logic            ctl_job_abort,
    input logic            pk_idle,
    input logic            det_acc_done,
    input logic            det_done,
    input logic            pk_done,
    input logic            pk_zone_req,
    input logic [8*60-1:0] entries
);

  default clocking @(posedge clk_core);
  endclocking
  default disable iff (!core_rst_n); ack_follows_req :
  assert property (ctl_rb_req |=> pk_rb_ack)
  else $error("mgn_pk: register request not answered in the next cycle");

  // list: valid entries first, values never rising
  logic sorted;
  always_comb begin
    sorted = 1'b1;
    for (int index = 0; index < 7; index++) begin
      if (entries[60*(index+1)+59]) begin
        if (!entries[60*index+59]) sorted = 1'b0;
        if (entries[60*index+:32] < entries[60*(index+1)+:32]) sorted = 1'b0;
      end
    end
  end

  list_sorted :
  assert property (sorted)
  else $error("mgn_pk: peak list out of order");

  // one zone request per job, done only after the grid is done
  logic zone_asked;
  logic det_done_seen;
  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      zone_asked    <= 1'b0;
      det_done_seen <= 1'b0;
    end else if (ctl_job_start) begin
      zone_asked    <= 1'b0;
      det_done_seen <= 1'b0;
    end else begin
      if (pk_zone_req) zone_asked <= 1'b1;
      if (det_done) det_done_seen <= 1'b1;
    end
  end

  one_zone_request :
  assert property (pk_zone_req |-> !zone_asked)
  else $error("mgn_pk: second zone request in one job");

  done_after_grid :
  assert property (pk_done |-> det_done_seen)
  else $error("mgn_pk: pk_done before det_done");

  done_is_pulse :
  assert property (pk_done |=> !pk_done)
  else $error("mgn_pk: pk_done longer than one cycle");

  abort_to_idle :
  assert property (ctl_job_abort |=> pk_idle)
  else $error("mgn_pk: not idle the cycle after an abort");

  cover_full_list :
  cover property (entries[60*7+59]);

  // Abort bound, the concurrent twin of pk_prog:abort. After ctl_job_abort the
  // unit must show idle within AbortBound + 1 cycles, unless a new job starts.
  mgn_cycle_bound_chk #(
      .Bound  (AbortBound),
      .Waiting("mgn_pk: still busy"),
      .Since  ("an abort")
  ) abort_bounded (
      .clk_core  (clk_core),
      .core_rst_n(core_rst_n),
      .start     (ctl_job_abort),
      .stop      (ctl_job_start || pk_idle),
      .check     (1'b1),
      .counting  ()
  );

  // Done bound, the concurrent twin of pk_prog:done. Once det_done has come
  // after det_acc_done in a job, pk_done follows within DoneBound + 1 cycles.
  wire  done_ends = ctl_job_start || ctl_job_abort || pk_done;
  logic done_job_live_q;
  logic done_acc_seen_q;
  logic done_counting;

  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      done_job_live_q <= 1'b0;
      done_acc_seen_q <= 1'b0;
    end else if (done_ends) begin
      done_job_live_q <= ctl_job_start;
      done_acc_seen_q <= 1'b0;
    end else if (det_acc_done && done_job_live_q) begin
      done_acc_seen_q <= 1'b1;
    end
  end

  mgn_cycle_bound_chk #(
      .Bound  (DoneBound),
      .Waiting("mgn_pk: no pk_done"),
      .Since  ("det_done")
  ) done_bounded (
      .clk_core  (clk_core),
      .core_rst_n(core_rst_n),
      .start     (det_done && done_acc_seen_q && !done_counting && !done_ends),
      .stop      (done_ends),
      .check     (1'b1),
      .counting  (done_counting)
  );

endmodule

bind mgn_pk mgn_pk_chk u_mgn_pk_chk (
    .clk_core     (clk_core),
    .core_rst_n   (core_rst_n),
    .ctl_rb_req   (ctl_rb_req),
    .pk_rb_ack    (pk_rb_ack),
    .ctl_job_start(ctl_job_start),
    .ctl_job_abort(ctl_job_abort),
    .pk_idle      (pk_idle),
    .det_acc_done (det_acc_done),
    .det_done     (det_done),
    .pk_done      (pk_done),
    .pk_zone_req  (pk_zone_req),
    .entries      (peak_entries)
);
