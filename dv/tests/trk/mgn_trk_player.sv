// Front-end stream player for the tracking bench

module mgn_trk_player (
    input  logic        clk_core,
    output logic        fe_a_out_valid,
    output logic [ 7:0] fe_a_out_i,
    output logic [ 7:0] fe_a_out_q,
    output logic [47:0] fe_a_out_tick,
    output logic        fe_a_out_gap,
    output logic        fe_b_out_valid,
    output logic [ 7:0] fe_b_out_i,
    output logic [ 7:0] fe_b_out_q,
    output logic [47:0] fe_b_out_tick,
    output logic        fe_b_out_gap,
    output logic [47:0] fe_tick
);

  localparam int PathChars = 512;
  localparam int FieldW = 68;

  // set from cocotb
  logic [8*PathChars-1:0] path;
  logic                   load;

  // seen by cocotb
  logic                   active;
  logic [           31:0] played;
  logic [           31:0] loads;

  logic                   load_seen;
  int                     fd;
  int                     matched;
  int                     wait_cycles;
  logic [           31:0] delta;
  logic [     FieldW-1:0] word_a;
  logic [     FieldW-1:0] word_b;
  logic [           47:0] word_tick;

  // A field is {valid, gap, 2'b00, tick[47:0], i[7:0], q[7:0]}. A line gives the
  // idle cycles before it, both fields and the newest entry tick.
  task automatic drive(input logic [FieldW-1:0] field_a, input logic [FieldW-1:0] field_b,
                       input logic [47:0] tick);
    fe_a_out_valid <= field_a[67];
    fe_a_out_gap   <= field_a[66];
    fe_a_out_tick  <= field_a[63:16];
    fe_a_out_i     <= field_a[15:8];
    fe_a_out_q     <= field_a[7:0];
    fe_b_out_valid <= field_b[67];
    fe_b_out_gap   <= field_b[66];
    fe_b_out_tick  <= field_b[63:16];
    fe_b_out_i     <= field_b[15:8];
    fe_b_out_q     <= field_b[7:0];
    fe_tick        <= tick;
  endtask

  task automatic idle();
    fe_a_out_valid <= 1'b0;
    fe_a_out_gap   <= 1'b0;
    fe_b_out_valid <= 1'b0;
    fe_b_out_gap   <= 1'b0;
  endtask

  function automatic string path_string();
    string text;
    text = "";
    for (int index = PathChars - 1; index >= 0; index--) begin
      if (path[8*index+:8] != 8'd0) text = {text, string'(path[8*index+:8])};
    end
    return text;
  endfunction

  initial begin
    path           = '0;
    load           = 1'b0;
    load_seen      = 1'b0;
    active         = 1'b0;
    played         = '0;
    loads          = '0;
    fd             = 0;
    wait_cycles    = 0;
    fe_a_out_valid = 1'b0;
    fe_a_out_gap   = 1'b0;
    fe_a_out_tick  = '0;
    fe_a_out_i     = '0;
    fe_a_out_q     = '0;
    fe_b_out_valid = 1'b0;
    fe_b_out_gap   = 1'b0;
    fe_b_out_tick  = '0;
    fe_b_out_i     = '0;
    fe_b_out_q     = '0;
    fe_tick        = '0;

    forever begin
      @(posedge clk_core);

      // open a new file
      if (load != load_seen) begin
        load_seen = load;
        if (fd != 0) $fclose(fd);
        fd = $fopen(path_string(), "r");
        if (fd == 0) $error("stream player cannot open %s", path_string());
        active      = (fd != 0);
        played      = '0;
        loads       = loads + 1;
        wait_cycles = -1;
      end

      if (!active) begin
        idle();
      end else begin
        if (wait_cycles < 0) begin
          matched = $fscanf(fd, "%h %h %h %h\n", delta, word_a, word_b, word_tick);
          if (matched != 4) begin
            $fclose(fd);
            fd     = 0;
            active = 1'b0;
          end
          wait_cycles = int'(delta);
        end
        if (!active) begin
          idle();
        end else if (wait_cycles > 0) begin
          idle();
          wait_cycles = wait_cycles - 1;
        end else begin
          drive(word_a, word_b, word_tick);
          played      = played + 1;
          wait_cycles = -1;
        end
      end
    end
  end

endmodule
