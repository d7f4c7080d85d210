// Control and data movement unit: register access, job queue, job
// sequencing, the AXI writer and the interrupt.
module mgn_ctl (
    input  wire          clk_core,
    input  wire          core_rst_n,
    input  wire          psel,
    input  wire          penable,
    input  wire          pwrite,
    input  wire [  15:0] paddr,
    input  wire [  31:0] pwdata,
    input  wire [   3:0] pstrb,
    input  wire [   2:0] pprot,
    output wire [  31:0] prdata,
    output wire          pready,
    output wire          pslverr,
    output wire [   3:0] m_axi_awid,
    output wire [  31:0] m_axi_awaddr,
    output wire [   7:0] m_axi_awlen,
    output wire [   2:0] m_axi_awsize,
    output wire [   1:0] m_axi_awburst,
    output wire          m_axi_awlock,
    output wire [   3:0] m_axi_awcache,
    output wire [   2:0] m_axi_awprot,
    output wire [   3:0] m_axi_awqos,
    output wire          m_axi_awvalid,
    input  wire          m_axi_awready,
    output wire [  63:0] m_axi_wdata,
    output wire [   7:0] m_axi_wstrb,
    output wire          m_axi_wlast,
    output wire          m_axi_wvalid,
    input  wire          m_axi_wready,
    input  wire [   3:0] m_axi_bid,
    input  wire [   1:0] m_axi_bresp,
    input  wire          m_axi_bvalid,
    output wire          m_axi_bready,
    output wire          irq,
    output wire          ctl_rb_req_fe,
    output wire          ctl_rb_req_snap,
    output wire          ctl_rb_req_cgen,
    output wire          ctl_rb_req_wipe,
    output wire          ctl_rb_req_fft,
    output wire          ctl_rb_req_det,
    output wire          ctl_rb_req_pk,
    output wire          ctl_rb_write,
    output wire [  11:0] ctl_rb_addr,
    output wire [  31:0] ctl_rb_wdata,
    input  wire          fe_rb_ack,
    input  wire [  31:0] fe_rb_rdata,
    input  wire          fe_rb_err,
    input  wire          snap_rb_ack,
    input  wire [  31:0] snap_rb_rdata,
    input  wire          snap_rb_err,
    input  wire          cgen_rb_ack,
    input  wire [  31:0] cgen_rb_rdata,
    input  wire          cgen_rb_err,
    input  wire          wipe_rb_ack,
    input  wire [  31:0] wipe_rb_rdata,
    input  wire          wipe_rb_err,
    input  wire          fft_rb_ack,
    input  wire [  31:0] fft_rb_rdata,
    input  wire          fft_rb_err,
    input  wire          det_rb_ack,
    input  wire [  31:0] det_rb_rdata,
    input  wire          det_rb_err,
    input  wire          pk_rb_ack,
    input  wire [  31:0] pk_rb_rdata,
    input  wire          pk_rb_err,
    output wire          ctl_job_start,
    output wire [1023:0] ctl_job_desc,
    output wire [  31:0] ctl_job_seq,
    output wire          ctl_job_abort,
    input  wire          snap_idle,
    input  wire          cgen_idle,
    input  wire          wipe_idle,
    input  wire          fft_idle,
    input  wire          det_idle,
    input  wire          pk_idle,
    input  wire [   1:0] fe_a_rate,
    input  wire [   1:0] fe_a_band,
    input  wire [   1:0] fe_b_rate,
    input  wire [   1:0] fe_b_band,
    input  wire [   1:0] wipe_job_err,
    input  wire          det_dump_valid,
    input  wire [  63:0] det_dump_data,
    input  wire          det_dump_last,
    output wire          ctl_dump_ready,
    input  wire          det_done,
    input  wire          pk_done,
    output wire [   4:0] ctl_rpt_idx,
    input  wire [  63:0] pk_rpt_word,
    input  wire          fe_evt_gap_a,
    input  wire          fe_evt_gap_b,
    input  wire          fe_evt_ovf,
    input  wire          fe_evt_hist,
    input  wire          snap_evt
);

  wire          ctl_loc_req;
  wire          ctl_loc_write;
  wire [  11:0] ctl_loc_addr;
  wire [  31:0] ctl_loc_wdata;
  wire          ctl_loc_ack;
  wire [  31:0] ctl_loc_rdata;
  wire          ctl_loc_err;
  wire [1023:0] ctl_stage_desc;
  wire          ctl_push_start;
  wire          ctl_check_done;
  wire [   7:0] ctl_check_reason;
  wire          ctl_push_done;
  wire          ctl_push_accepted;
  wire [   7:0] ctl_push_reason;
  wire [  31:0] ctl_next_seq;
  wire          ctl_abort_req;
  wire          ctl_abort_flush;
  wire [  31:0] ctl_abort_seq;
  wire [   4:0] ctl_queue_count;
  wire          ctl_job_running;
  wire          ctl_seq_valid;
  wire          ctl_ring_room;
  wire [  31:0] ctl_ring_entry_addr;
  wire          ctl_held_free;
  wire          ctl_rpt_ok;
  wire          ctl_rpt_fail;
  wire          ctl_held_wr_en;
  wire [   4:0] ctl_held_wr_idx;
  wire [  63:0] ctl_held_wr_data;
  wire          ctl_evt_queue_empty;
  wire          ctl_wr_start;
  wire [  31:0] ctl_wr_start_addr;
  wire          ctl_wr_start_report;
  wire          ctl_wr_end;
  wire          ctl_wr_valid;
  wire          ctl_wr_ready;
  wire [  63:0] ctl_wr_data;
  wire          ctl_wr_last;
  wire          ctl_wr_drained;
  wire          ctl_wr_dump_err;
  wire          ctl_wr_report_err;
  wire          ctl_wr_slverr;
  wire          ctl_wr_decerr;

  mgn_ctl_apb u_apb (
      .clk_core       (clk_core),
      .core_rst_n     (core_rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .ctl_loc_req    (ctl_loc_req),
      .ctl_loc_write  (ctl_loc_write),
      .ctl_loc_addr   (ctl_loc_addr),
      .ctl_loc_wdata  (ctl_loc_wdata),
      .ctl_loc_ack    (ctl_loc_ack),
      .ctl_loc_rdata  (ctl_loc_rdata),
      .ctl_loc_err    (ctl_loc_err),
      .ctl_rb_req_fe  (ctl_rb_req_fe),
      .ctl_rb_req_snap(ctl_rb_req_snap),
      .ctl_rb_req_cgen(ctl_rb_req_cgen),
      .ctl_rb_req_wipe(ctl_rb_req_wipe),
      .ctl_rb_req_fft (ctl_rb_req_fft),
      .ctl_rb_req_det (ctl_rb_req_det),
      .ctl_rb_req_pk  (ctl_rb_req_pk),
      .ctl_rb_write   (ctl_rb_write),
      .ctl_rb_addr    (ctl_rb_addr),
      .ctl_rb_wdata   (ctl_rb_wdata),
      .fe_rb_ack      (fe_rb_ack),
      .fe_rb_rdata    (fe_rb_rdata),
      .fe_rb_err      (fe_rb_err),
      .snap_rb_ack    (snap_rb_ack),
      .snap_rb_rdata  (snap_rb_rdata),
      .snap_rb_err    (snap_rb_err),
      .cgen_rb_ack    (cgen_rb_ack),
      .cgen_rb_rdata  (cgen_rb_rdata),
      .cgen_rb_err    (cgen_rb_err),
      .wipe_rb_ack    (wipe_rb_ack),
      .wipe_rb_rdata  (wipe_rb_rdata),
      .wipe_rb_err    (wipe_rb_err),
      .fft_rb_ack     (fft_rb_ack),
      .fft_rb_rdata   (fft_rb_rdata),
      .fft_rb_err     (fft_rb_err),
      .det_rb_ack     (det_rb_ack),
      .det_rb_rdata   (det_rb_rdata),
      .det_rb_err     (det_rb_err),
      .pk_rb_ack      (pk_rb_ack),
      .pk_rb_rdata    (pk_rb_rdata),
      .pk_rb_err      (pk_rb_err)
  );

  mgn_ctl_regs u_regs (
      .clk_core           (clk_core),
      .core_rst_n         (core_rst_n),
      .ctl_loc_req        (ctl_loc_req),
      .ctl_loc_write      (ctl_loc_write),
      .ctl_loc_addr       (ctl_loc_addr),
      .ctl_loc_wdata      (ctl_loc_wdata),
      .ctl_loc_ack        (ctl_loc_ack),
      .ctl_loc_rdata      (ctl_loc_rdata),
      .ctl_loc_err        (ctl_loc_err),
      .ctl_stage_desc     (ctl_stage_desc),
      .ctl_push_start     (ctl_push_start),
      .ctl_push_done      (ctl_push_done),
      .ctl_push_accepted  (ctl_push_accepted),
      .ctl_push_reason    (ctl_push_reason),
      .ctl_next_seq       (ctl_next_seq),
      .ctl_abort_req      (ctl_abort_req),
      .ctl_abort_flush    (ctl_abort_flush),
      .ctl_abort_seq      (ctl_abort_seq),
      .ctl_queue_count    (ctl_queue_count),
      .ctl_job_running    (ctl_job_running),
      .ctl_seq_valid      (ctl_seq_valid),
      .ctl_running_seq    (ctl_job_seq),
      .ctl_ring_room      (ctl_ring_room),
      .ctl_ring_entry_addr(ctl_ring_entry_addr),
      .ctl_held_free      (ctl_held_free),
      .ctl_rpt_ok         (ctl_rpt_ok),
      .ctl_rpt_fail       (ctl_rpt_fail),
      .ctl_rpt_seq        (ctl_job_seq),
      .ctl_held_wr_en     (ctl_held_wr_en),
      .ctl_held_wr_idx    (ctl_held_wr_idx),
      .ctl_held_wr_data   (ctl_held_wr_data),
      .ctl_evt_queue_empty(ctl_evt_queue_empty),
      .ctl_axi_err_report (ctl_wr_report_err),
      .ctl_axi_err_dump   (ctl_wr_dump_err),
      .ctl_axi_err_slverr (ctl_wr_slverr),
      .ctl_axi_err_decerr (ctl_wr_decerr),
      .fe_evt_gap_a       (fe_evt_gap_a),
      .fe_evt_gap_b       (fe_evt_gap_b),
      .fe_evt_ovf         (fe_evt_ovf),
      .fe_evt_hist        (fe_evt_hist),
      .snap_evt           (snap_evt),
      .irq                (irq)
  );

  mgn_ctl_check u_check (
      .clk_core        (clk_core),
      .core_rst_n      (core_rst_n),
      .ctl_stage_desc  (ctl_stage_desc),
      .ctl_push_start  (ctl_push_start),
      .ctl_check_done  (ctl_check_done),
      .ctl_check_reason(ctl_check_reason)
  );

  mgn_ctl_queue u_queue (
      .clk_core           (clk_core),
      .core_rst_n         (core_rst_n),
      .ctl_stage_desc     (ctl_stage_desc),
      .ctl_check_done     (ctl_check_done),
      .ctl_check_reason   (ctl_check_reason),
      .ctl_push_done      (ctl_push_done),
      .ctl_push_accepted  (ctl_push_accepted),
      .ctl_push_reason    (ctl_push_reason),
      .ctl_next_seq       (ctl_next_seq),
      .ctl_queue_count    (ctl_queue_count),
      .ctl_job_running    (ctl_job_running),
      .ctl_seq_valid      (ctl_seq_valid),
      .ctl_abort_req      (ctl_abort_req),
      .ctl_abort_flush    (ctl_abort_flush),
      .ctl_abort_seq      (ctl_abort_seq),
      .snap_idle          (snap_idle),
      .cgen_idle          (cgen_idle),
      .wipe_idle          (wipe_idle),
      .fft_idle           (fft_idle),
      .det_idle           (det_idle),
      .pk_idle            (pk_idle),
      .fe_a_rate          (fe_a_rate),
      .fe_a_band          (fe_a_band),
      .fe_b_rate          (fe_b_rate),
      .fe_b_band          (fe_b_band),
      .wipe_job_err       (wipe_job_err),
      .det_done           (det_done),
      .pk_done            (pk_done),
      .ctl_job_start      (ctl_job_start),
      .ctl_job_abort      (ctl_job_abort),
      .ctl_job_desc       (ctl_job_desc),
      .ctl_job_seq        (ctl_job_seq),
      .det_dump_valid     (det_dump_valid),
      .det_dump_data      (det_dump_data),
      .det_dump_last      (det_dump_last),
      .ctl_dump_ready     (ctl_dump_ready),
      .ctl_rpt_idx        (ctl_rpt_idx),
      .pk_rpt_word        (pk_rpt_word),
      .ctl_ring_room      (ctl_ring_room),
      .ctl_ring_entry_addr(ctl_ring_entry_addr),
      .ctl_held_free      (ctl_held_free),
      .ctl_held_wr_en     (ctl_held_wr_en),
      .ctl_held_wr_idx    (ctl_held_wr_idx),
      .ctl_held_wr_data   (ctl_held_wr_data),
      .ctl_rpt_ok         (ctl_rpt_ok),
      .ctl_rpt_fail       (ctl_rpt_fail),
      .ctl_evt_queue_empty(ctl_evt_queue_empty),
      .ctl_wr_start       (ctl_wr_start),
      .ctl_wr_start_addr  (ctl_wr_start_addr),
      .ctl_wr_start_report(ctl_wr_start_report),
      .ctl_wr_end         (ctl_wr_end),
      .ctl_wr_valid       (ctl_wr_valid),
      .ctl_wr_ready       (ctl_wr_ready),
      .ctl_wr_data        (ctl_wr_data),
      .ctl_wr_last        (ctl_wr_last),
      .ctl_wr_drained     (ctl_wr_drained),
      .ctl_wr_dump_err    (ctl_wr_dump_err),
      .ctl_wr_report_err  (ctl_wr_report_err)
  );

  mgn_ctl_axi u_axi (
      .clk_core           (clk_core),
      .core_rst_n         (core_rst_n),
      .ctl_wr_start       (ctl_wr_start),
      .ctl_wr_start_addr  (ctl_wr_start_addr),
      .ctl_wr_start_report(ctl_wr_start_report),
      .ctl_wr_end         (ctl_wr_end),
      .ctl_wr_valid       (ctl_wr_valid),
      .ctl_wr_ready       (ctl_wr_ready),
      .ctl_wr_data        (ctl_wr_data),
      .ctl_wr_last        (ctl_wr_last),
      .ctl_wr_drained     (ctl_wr_drained),
      .ctl_wr_dump_err    (ctl_wr_dump_err),
      .ctl_wr_report_err  (ctl_wr_report_err),
      .ctl_wr_slverr      (ctl_wr_slverr),
      .ctl_wr_decerr      (ctl_wr_decerr),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awlock       (m_axi_awlock),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_awqos        (m_axi_awqos),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready)
  );

endmodule
