// Abort and done bounds of mgn_pk against a free environment
`ifndef PK_DONE_BOUND
`define PK_DONE_BOUND 255
`endif
`ifndef PK_ABORT_BOUND
`define PK_ABORT_BOUND 0
`endif

module mgn_pk_prog_formal (
    input wire          clk_core,
    input wire          core_rst_n,
    input wire          ctl_rb_req,
    input wire          ctl_rb_write,
    input wire [  11:0] ctl_rb_addr,
    input wire [  31:0] ctl_rb_wdata,
    input wire          ctl_job_start,
    input wire [1023:0] ctl_job_desc,
    input wire          ctl_job_abort,
    input wire          det_wb_valid,
    input wire [  31:0] det_wb_value,
    input wire [  12:0] det_wb_point,
    input wire [   6:0] det_wb_bin,
    input wire [   6:0] det_wb_plane,
    input wire          det_wb_final,
    input wire          det_wb_eof,
    input wire          det_acc_done,
    input wire [  15:0] det_passes_done,
    input wire          det_zone_valid,
    input wire [  31:0] det_zone_value,
    input wire          det_done,
    input wire [  31:0] det_sat_count,
    input wire [  31:0] fft_sat_count,
    input wire [   4:0] ctl_rpt_idx
);

  localparam integer ABORT_BOUND = `PK_ABORT_BOUND;

  wire         pk_rb_ack;
  wire [ 31:0] pk_rb_rdata;
  wire         pk_rb_err;
  wire         pk_idle;
  wire         pk_zone_req;
  wire         pk_zone_none;
  wire [  6:0] pk_zone_plane;
  wire [  6:0] pk_zone_bin;
  wire [ 12:0] pk_zone_point;
  wire         pk_done;
  wire [ 63:0] pk_rpt_word;
  wire [479:0] pk_peak_list;

  mgn_pk u_unit (
      .clk_core       (clk_core),
      .core_rst_n     (core_rst_n),
      .ctl_rb_req     (ctl_rb_req),
      .ctl_rb_write   (ctl_rb_write),
      .ctl_rb_addr    (ctl_rb_addr),
      .ctl_rb_wdata   (ctl_rb_wdata),
      .pk_rb_ack      (pk_rb_ack),
      .pk_rb_rdata    (pk_rb_rdata),
      .pk_rb_err      (pk_rb_err),
      .ctl_job_start  (ctl_job_start),
      .ctl_job_desc   (ctl_job_desc),
      .ctl_job_abort  (ctl_job_abort),
      .pk_idle        (pk_idle),
      .det_wb_valid   (det_wb_valid),
      .det_wb_value   (det_wb_value),
      .det_wb_point   (det_wb_point),
      .det_wb_bin     (det_wb_bin),
      .det_wb_plane   (det_wb_plane),
      .det_wb_final   (det_wb_final),
      .det_wb_eof     (det_wb_eof),
      .det_acc_done   (det_acc_done),
      .det_passes_done(det_passes_done),
      .det_zone_valid (det_zone_valid),
      .det_zone_value (det_zone_value),
      .det_done       (det_done),
      .det_sat_count  (det_sat_count),
      .fft_sat_count  (fft_sat_count),
      .pk_zone_req    (pk_zone_req),
      .pk_zone_none   (pk_zone_none),
      .pk_zone_plane  (pk_zone_plane),
      .pk_zone_bin    (pk_zone_bin),
      .pk_zone_point  (pk_zone_point),
      .pk_done        (pk_done),
      .ctl_rpt_idx    (ctl_rpt_idx),
      .pk_rpt_word    (pk_rpt_word),
      .pk_peak_list   (pk_peak_list)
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
    if (!pk_idle) assume (!ctl_job_start);
    assume (!(ctl_job_start && ctl_job_abort));
  end

  // cycles from an abort to the idle flag
  reg aborting_q;
  reg [7:0] abort_cycles_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      aborting_q     <= 1'b0;
      abort_cycles_q <= 8'd0;
    end else if (ctl_job_abort) begin
      aborting_q     <= 1'b1;
      abort_cycles_q <= 8'd0;
    end else if (ctl_job_start || pk_idle) begin
      aborting_q <= 1'b0;
    end else if (aborting_q) begin
      abort_cycles_q <= abort_cycles_q + 8'd1;
    end
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
`ifdef PK_ABORT
      abort_bounded : assert (!aborting_q || abort_cycles_q <= ABORT_BOUND);
`endif
    end
  end

`ifdef PK_DONE
  // The detector raises det_acc_done before det_done, each once per job.
  localparam integer DONE_BOUND = `PK_DONE_BOUND;

  reg job_live_q;
  reg acc_seen_q;
  reg det_seen_q;
  reg [8:0] done_cycles_q;

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      job_live_q    <= 1'b0;
      acc_seen_q    <= 1'b0;
      det_seen_q    <= 1'b0;
      done_cycles_q <= 9'd0;
    end else if (ctl_job_start) begin
      job_live_q    <= 1'b1;
      acc_seen_q    <= 1'b0;
      det_seen_q    <= 1'b0;
      done_cycles_q <= 9'd0;
    end else if (ctl_job_abort || pk_done) begin
      job_live_q <= 1'b0;
      det_seen_q <= 1'b0;
    end else begin
      if (det_acc_done) acc_seen_q <= 1'b1;
      if (det_done) begin
        det_seen_q    <= 1'b1;
        done_cycles_q <= 9'd0;
      end else if (det_seen_q) begin
        done_cycles_q <= done_cycles_q + 9'd1;
      end
    end
  end

  always @(*) begin
    if (!job_live_q || acc_seen_q) assume (!det_acc_done);
    if (!job_live_q || !acc_seen_q || det_seen_q) assume (!det_done);
  end

  always @(posedge clk_core) begin
    if (core_rst_n) begin
      done_bounded : assert (!det_seen_q || done_cycles_q <= DONE_BOUND);
    end
  end
`endif

endmodule
