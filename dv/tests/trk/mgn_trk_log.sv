// Dump and hand-off log of the tracking bench, one line per event

module mgn_trk_log (
    input logic        clk_core,
    input logic        core_rst_n,
    input logic        trk_dump_valid,
    input logic [ 4:0] trk_dump_ch,
    input logic [ 3:0] trk_dump_gen,
    input logic [47:0] trk_dump_tick,
    input logic [ 4:0] trk_dump_ms,
    input logic [ 4:0] trk_dump_flags,
    input logic        trk_dump_boc,
    input logic [ 4:0] trk_dump_epoch,
    input logic [31:0] trk_dump_e_i,
    input logic [31:0] trk_dump_e_q,
    input logic [31:0] trk_dump_p_i,
    input logic [31:0] trk_dump_p_q,
    input logic [31:0] trk_dump_l_i,
    input logic [31:0] trk_dump_l_q,
    input logic [31:0] trk_dump_ve_i,
    input logic [31:0] trk_dump_ve_q,
    input logic [31:0] trk_dump_vl_i,
    input logic [31:0] trk_dump_vl_q,
    input logic [31:0] trk_dump_carr_freq,
    input logic [31:0] trk_dump_code_freq,
    input logic        trk_ho_ack,
    input logic [ 2:0] trk_ho_err,
    input logic        trk_epoch_done
);

  localparam int PathChars = 512;

  // set from cocotb before the first event
  logic [8*PathChars-1:0] path;

  // seen by cocotb
  logic [           31:0] dumps;
  logic [           31:0] handoffs;
  logic [           31:0] epochs;
  logic [           63:0] cycle;

  logic [8*PathChars-1:0] opened;
  int                     fd;

  function automatic string path_string();
    string text;
    text = "";
    for (int index = PathChars - 1; index >= 0; index--) begin
      if (path[8*index+:8] != 8'd0) text = {text, string'(path[8*index+:8])};
    end
    return text;
  endfunction

  initial begin
    path     = '0;
    dumps    = '0;
    handoffs = '0;
    epochs   = '0;
    cycle    = '0;
    opened   = '0;
    fd       = 0;
  end

  always @(posedge clk_core) begin
    cycle <= cycle + 1;
    if (core_rst_n && (trk_dump_valid || trk_ho_ack || trk_epoch_done)) begin
      // every test names its own log
      if (fd == 0 || path != opened) begin
        if (fd != 0) $fclose(fd);
        fd     = $fopen(path_string(), "w");
        opened = path;
      end
      if (trk_dump_valid) begin
        $fwrite(fd, "dump %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
                cycle, trk_dump_ch, trk_dump_gen, trk_dump_tick, trk_dump_ms, trk_dump_flags,
                $signed(trk_dump_e_i), $signed(trk_dump_e_q), $signed(trk_dump_p_i),
                $signed(trk_dump_p_q), $signed(trk_dump_l_i), $signed(trk_dump_l_q),
                trk_dump_carr_freq, trk_dump_code_freq, trk_dump_epoch, trk_dump_boc,
                $signed(trk_dump_ve_i), $signed(trk_dump_ve_q), $signed(trk_dump_vl_i),
                $signed(trk_dump_vl_q));
        dumps <= dumps + 1;
      end
      if (trk_ho_ack) begin
        $fwrite(fd, "handoff %0d %0d\n", cycle, trk_ho_err);
        handoffs <= handoffs + 1;
      end
      if (trk_epoch_done) begin
        $fwrite(fd, "epoch %0d\n", cycle);
        epochs <= epochs + 1;
      end
      $fflush(fd);
    end
  end

endmodule
