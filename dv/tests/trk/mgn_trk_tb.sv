// Tracking bench top: the unit, the stream player and the event log

module mgn_trk_tb (
    input logic clk_core,
    input logic core_rst_n,

    input  logic        ctl_rb_req,
    input  logic        ctl_rb_write,
    input  logic [11:0] ctl_rb_addr,
    input  logic [31:0] ctl_rb_wdata,
    output logic        trk_rb_ack,
    output logic [31:0] trk_rb_rdata,
    output logic        trk_rb_err,

    output logic        trk_dump_valid,
    output logic [ 4:0] trk_dump_ch,
    output logic [ 3:0] trk_dump_gen,
    output logic [47:0] trk_dump_tick,
    output logic [ 4:0] trk_dump_ms,
    output logic [ 4:0] trk_dump_flags,
    output logic        trk_dump_boc,
    output logic [ 4:0] trk_dump_epoch,
    output logic [31:0] trk_dump_e_i,
    output logic [31:0] trk_dump_e_q,
    output logic [31:0] trk_dump_p_i,
    output logic [31:0] trk_dump_p_q,
    output logic [31:0] trk_dump_l_i,
    output logic [31:0] trk_dump_l_q,
    output logic [31:0] trk_dump_ve_i,
    output logic [31:0] trk_dump_ve_q,
    output logic [31:0] trk_dump_vl_i,
    output logic [31:0] trk_dump_vl_q,
    output logic [31:0] trk_dump_carr_freq,
    output logic [31:0] trk_dump_code_freq,

    input  logic        lpa_nco_valid,
    input  logic [ 4:0] lpa_nco_ch,
    input  logic [ 3:0] lpa_nco_gen,
    input  logic [31:0] lpa_nco_carr_freq,
    input  logic [31:0] lpa_nco_code_freq,
    output logic [95:0] trk_gen,
    input  logic        lpa_gen_bump,
    input  logic [ 4:0] lpa_gen_bump_ch,
    input  logic        lpa_bitsync_valid,
    input  logic [ 4:0] lpa_bitsync_ch,
    input  logic [ 4:0] lpa_bitsync_ms,

    input  logic        lpa_ho_valid,
    input  logic [ 4:0] lpa_ho_ch,
    input  logic [47:0] lpa_ho_tick,
    input  logic [19:0] lpa_ho_chip,
    input  logic [31:0] lpa_ho_code_phase,
    input  logic [31:0] lpa_ho_code_freq,
    input  logic [31:0] lpa_ho_carr_freq,
    input  logic [31:0] lpa_ho_carr_phase,
    output logic        trk_ho_ack,
    output logic [ 2:0] trk_ho_err,

    input  logic        lpa_jump_valid,
    input  logic [ 4:0] lpa_jump_ch,
    input  logic [ 3:0] lpa_jump_gen,
    input  logic        lpa_jump_dir,

    input  logic [47:0] lpa_epoch_tick,
    input  logic        lpa_epoch_arm,
    output logic        trk_epoch_done,
    output logic        trk_irq
);

  logic        fe_a_out_valid;
  logic [ 7:0] fe_a_out_i;
  logic [ 7:0] fe_a_out_q;
  logic [47:0] fe_a_out_tick;
  logic        fe_a_out_gap;
  logic        fe_b_out_valid;
  logic [ 7:0] fe_b_out_i;
  logic [ 7:0] fe_b_out_q;
  logic [47:0] fe_b_out_tick;
  logic        fe_b_out_gap;
  logic [47:0] fe_tick;

  mgn_trk_player player (
      .clk_core      (clk_core),
      .fe_a_out_valid(fe_a_out_valid),
      .fe_a_out_i    (fe_a_out_i),
      .fe_a_out_q    (fe_a_out_q),
      .fe_a_out_tick (fe_a_out_tick),
      .fe_a_out_gap  (fe_a_out_gap),
      .fe_b_out_valid(fe_b_out_valid),
      .fe_b_out_i    (fe_b_out_i),
      .fe_b_out_q    (fe_b_out_q),
      .fe_b_out_tick (fe_b_out_tick),
      .fe_b_out_gap  (fe_b_out_gap),
      .fe_tick       (fe_tick)
  );

  logic [  7:0] trk_mem_req;
  logic [103:0] trk_mem_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  7:0] trk_mem_seek;
  logic [ 63:0] trk_mem_age;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  7:0] cgen_mem_gnt;
  logic [  7:0] cgen_mem_rvalid;
  logic [ 31:0] cgen_mem_rdata;

  mgn_trk dut (
      .clk_core          (clk_core),
      .core_rst_n        (core_rst_n),
      .ctl_rb_req        (ctl_rb_req),
      .ctl_rb_write      (ctl_rb_write),
      .ctl_rb_addr       (ctl_rb_addr),
      .ctl_rb_wdata      (ctl_rb_wdata),
      .trk_rb_ack        (trk_rb_ack),
      .trk_rb_rdata      (trk_rb_rdata),
      .trk_rb_err        (trk_rb_err),
      .fe_a_out_valid    (fe_a_out_valid),
      .fe_a_out_i        (fe_a_out_i),
      .fe_a_out_q        (fe_a_out_q),
      .fe_a_out_tick     (fe_a_out_tick),
      .fe_a_out_gap      (fe_a_out_gap),
      .fe_b_out_valid    (fe_b_out_valid),
      .fe_b_out_i        (fe_b_out_i),
      .fe_b_out_q        (fe_b_out_q),
      .fe_b_out_tick     (fe_b_out_tick),
      .fe_b_out_gap      (fe_b_out_gap),
      .fe_tick           (fe_tick),
      .trk_dump_valid    (trk_dump_valid),
      .trk_dump_ch       (trk_dump_ch),
      .trk_dump_gen      (trk_dump_gen),
      .trk_dump_tick     (trk_dump_tick),
      .trk_dump_ms       (trk_dump_ms),
      .trk_dump_flags    (trk_dump_flags),
      .trk_dump_boc      (trk_dump_boc),
      .trk_dump_epoch    (trk_dump_epoch),
      .trk_dump_e_i      (trk_dump_e_i),
      .trk_dump_e_q      (trk_dump_e_q),
      .trk_dump_p_i      (trk_dump_p_i),
      .trk_dump_p_q      (trk_dump_p_q),
      .trk_dump_l_i      (trk_dump_l_i),
      .trk_dump_l_q      (trk_dump_l_q),
      .trk_dump_ve_i     (trk_dump_ve_i),
      .trk_dump_ve_q     (trk_dump_ve_q),
      .trk_dump_vl_i     (trk_dump_vl_i),
      .trk_dump_vl_q     (trk_dump_vl_q),
      .trk_dump_carr_freq(trk_dump_carr_freq),
      .trk_dump_code_freq(trk_dump_code_freq),
      .lpa_nco_valid     (lpa_nco_valid),
      .lpa_nco_ch        (lpa_nco_ch),
      .lpa_nco_gen       (lpa_nco_gen),
      .lpa_nco_carr_freq (lpa_nco_carr_freq),
      .lpa_nco_code_freq (lpa_nco_code_freq),
      .trk_gen           (trk_gen),
      .lpa_gen_bump      (lpa_gen_bump),
      .lpa_gen_bump_ch   (lpa_gen_bump_ch),
      .lpa_bitsync_valid (lpa_bitsync_valid),
      .lpa_bitsync_ch    (lpa_bitsync_ch),
      .lpa_bitsync_ms    (lpa_bitsync_ms),
      .lpa_ho_valid      (lpa_ho_valid),
      .lpa_ho_ch         (lpa_ho_ch),
      .lpa_ho_tick       (lpa_ho_tick),
      .lpa_ho_chip       (lpa_ho_chip),
      .lpa_ho_code_phase (lpa_ho_code_phase),
      .lpa_ho_code_freq  (lpa_ho_code_freq),
      .lpa_ho_carr_freq  (lpa_ho_carr_freq),
      .lpa_ho_carr_phase (lpa_ho_carr_phase),
      .trk_ho_ack        (trk_ho_ack),
      .trk_ho_err        (trk_ho_err),
      .lpa_jump_valid    (lpa_jump_valid),
      .lpa_jump_ch       (lpa_jump_ch),
      .lpa_jump_gen      (lpa_jump_gen),
      .lpa_jump_dir      (lpa_jump_dir),
      .lpa_epoch_tick    (lpa_epoch_tick),
      .lpa_epoch_arm     (lpa_epoch_arm),
      .trk_epoch_done    (trk_epoch_done),
      .trk_irq           (trk_irq),
      .trk_mem_req       (trk_mem_req),
      .trk_mem_addr      (trk_mem_addr),
      .trk_mem_seek      (trk_mem_seek),
      .trk_mem_age       (trk_mem_age),
      .cgen_mem_gnt      (cgen_mem_gnt),
      .cgen_mem_rvalid   (cgen_mem_rvalid),
      .cgen_mem_rdata    (cgen_mem_rdata)
  );

  mgn_trk_mem memory (
      .clk_core       (clk_core),
      .core_rst_n     (core_rst_n),
      .trk_mem_req    (trk_mem_req),
      .trk_mem_addr   (trk_mem_addr),
      .cgen_mem_gnt   (cgen_mem_gnt),
      .cgen_mem_rvalid(cgen_mem_rvalid),
      .cgen_mem_rdata (cgen_mem_rdata)
  );

  mgn_trk_log logger (
      .clk_core          (clk_core),
      .core_rst_n        (core_rst_n),
      .trk_dump_valid    (trk_dump_valid),
      .trk_dump_ch       (trk_dump_ch),
      .trk_dump_gen      (trk_dump_gen),
      .trk_dump_tick     (trk_dump_tick),
      .trk_dump_ms       (trk_dump_ms),
      .trk_dump_flags    (trk_dump_flags),
      .trk_dump_boc      (trk_dump_boc),
      .trk_dump_epoch    (trk_dump_epoch),
      .trk_dump_e_i      (trk_dump_e_i),
      .trk_dump_e_q      (trk_dump_e_q),
      .trk_dump_p_i      (trk_dump_p_i),
      .trk_dump_p_q      (trk_dump_p_q),
      .trk_dump_l_i      (trk_dump_l_i),
      .trk_dump_l_q      (trk_dump_l_q),
      .trk_dump_ve_i     (trk_dump_ve_i),
      .trk_dump_ve_q     (trk_dump_ve_q),
      .trk_dump_vl_i     (trk_dump_vl_i),
      .trk_dump_vl_q     (trk_dump_vl_q),
      .trk_dump_carr_freq(trk_dump_carr_freq),
      .trk_dump_code_freq(trk_dump_code_freq),
      .trk_ho_ack        (trk_ho_ack),
      .trk_ho_err        (trk_ho_err),
      .trk_epoch_done    (trk_epoch_done)
  );

endmodule
