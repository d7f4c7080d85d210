// Peak search invariants: register bus, list order, zone request and done

module mgn_pk_chk (
    input logic            clk_core,
    input logic            core_rst_n,
    input logic            ctl_rb_req,
    input logic            pk_rb_ack,
    input logic            ctl_job_start,
    input logic            ctl_job_abort,
    input logic            pk_idle,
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

endmodule

bind mgn_pk mgn_pk_chk u_mgn_pk_chk (
    .clk_core     (clk_core),
    .core_rst_n   (core_rst_n),
    .ctl_rb_req   (ctl_rb_req),
    .pk_rb_ack    (pk_rb_ack),
    .ctl_job_start(ctl_job_start),
    .ctl_job_abort(ctl_job_abort),
    .pk_idle      (pk_idle),
    .det_done     (det_done),
    .pk_done      (pk_done),
    .pk_zone_req  (pk_zone_req),
    .entries      (peak_entries)
);

// Abort bound, the concurrent twin of pk_prog:abort. After ctl_job_abort the
// unit must show idle within AbortBound + 1 cycles, unless a new job starts.
module mgn_pk_abort_chk #(
    parameter int AbortBound = 0
) (
    input logic clk_core,
    input logic core_rst_n,
    input logic ctl_job_start,
    input logic ctl_job_abort,
    input logic unit_idle
);

  logic aborting_q;
  int   abort_cycles_q;

  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      aborting_q     <= 1'b0;
      abort_cycles_q <= 0;
    end else if (ctl_job_abort) begin
      aborting_q     <= 1'b1;
      abort_cycles_q <= 0;
    end else if (ctl_job_start || unit_idle) begin
      aborting_q <= 1'b0;
    end else if (aborting_q) begin
      abort_cycles_q <= abort_cycles_q + 1;
    end
  end

  abort_bounded :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      !aborting_q || abort_cycles_q <= AbortBound)
  else $error("mgn_pk: still busy %0d cycles after an abort", abort_cycles_q + 1);

endmodule

bind mgn_pk mgn_pk_abort_chk u_mgn_pk_abort_chk (
    .clk_core     (clk_core),
    .core_rst_n   (core_rst_n),
    .ctl_job_start(ctl_job_start),
    .ctl_job_abort(ctl_job_abort),
    .unit_idle    (pk_idle)
);

// Done bound, the concurrent twin of pk_prog:done. Once det_done has come
// after det_acc_done in a job, pk_done follows within DoneBound + 1 cycles.
module mgn_pk_done_chk #(
    parameter int DoneBound = 255
) (
    input logic clk_core,
    input logic core_rst_n,
    input logic ctl_job_start,
    input logic ctl_job_abort,
    input logic det_acc_done,
    input logic det_done,
    input logic pk_done
);

  logic job_live_q;
  logic acc_seen_q;
  logic det_seen_q;
  int   done_cycles_q;

  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      job_live_q    <= 1'b0;
      acc_seen_q    <= 1'b0;
      det_seen_q    <= 1'b0;
      done_cycles_q <= 0;
    end else if (ctl_job_start || ctl_job_abort || pk_done) begin
      job_live_q <= ctl_job_start;
      acc_seen_q <= 1'b0;
      det_seen_q <= 1'b0;
    end else begin
      if (det_acc_done && job_live_q) acc_seen_q <= 1'b1;
      if (det_done && acc_seen_q && !det_seen_q) begin
        det_seen_q    <= 1'b1;
        done_cycles_q <= 0;
      end else if (det_seen_q) begin
        done_cycles_q <= done_cycles_q + 1;
      end
    end
  end

  done_bounded :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      !det_seen_q || done_cycles_q <= DoneBound)
  else $error("mgn_pk: no pk_done %0d cycles after det_done", done_cycles_q + 1);

endmodule

bind mgn_pk mgn_pk_done_chk u_mgn_pk_done_chk (
    .clk_core     (clk_core),
    .core_rst_n   (core_rst_n),
    .ctl_job_start(ctl_job_start),
    .ctl_job_abort(ctl_job_abort),
    .det_acc_done (det_acc_done),
    .det_done     (det_done),
    .pk_done      (pk_done)
);
