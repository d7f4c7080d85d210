// Front-end sample player for the top-level testbench

module mgn_tb_player (
    input  logic       clk_fe,
    output logic [3:0] fe_a_i,
    output logic [3:0] fe_a_q,
    output logic [1:0] fe_a_mode,
    output logic       fe_a_valid,
    output logic [3:0] fe_b_i,
    output logic [3:0] fe_b_q,
    output logic [1:0] fe_b_mode,
    output logic       fe_b_valid
);

  localparam int PathChars = 512;
  localparam int FieldW = 12;

  // set from cocotb: file path, load toggle, fields driven while idle
  logic [8*PathChars-1:0] path;
  logic                   load;
  logic [     FieldW-1:0] idle_a;
  logic [     FieldW-1:0] idle_b;

  // seen by cocotb
  logic                   active;
  logic [           31:0] played;
  logic [           31:0] loads;

  logic                   load_seen;
  int                     fd;
  int                     matched;
  logic [     FieldW-1:0] word_a;
  logic [     FieldW-1:0] word_b;

  // A field is {valid, 1'b0, mode[1:0], q[3:0], i[3:0]}; a line holds stream A then B.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic drive(input logic [FieldW-1:0] field_a, input logic [FieldW-1:0] field_b);
    fe_a_i     <= field_a[3:0];
    fe_a_q     <= field_a[7:4];
    fe_a_mode  <= field_a[9:8];
    fe_a_valid <= field_a[11];
    fe_b_i     <= field_b[3:0];
    fe_b_q     <= field_b[7:4];
    fe_b_mode  <= field_b[9:8];
    fe_b_valid <= field_b[11];
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic string path_string();
    string text;
    text = "";
    for (int index = PathChars - 1; index >= 0; index--) begin
      if (path[8*index+:8] != 8'd0) text = {text, string'(path[8*index+:8])};
    end
    return text;
  endfunction

  initial begin
    path      = '0;
    load      = 1'b0;
    load_seen = 1'b0;
    idle_a    = '0;
    idle_b    = '0;
    active    = 1'b0;
    played    = '0;
    loads     = '0;
    fd        = 0;
    drive(idle_a, idle_b);

    forever begin
      @(posedge clk_fe);

      // open a new file
      if (load != load_seen) begin
        load_seen = load;
        if (fd != 0) $fclose(fd);
        fd = $fopen(path_string(), "r");
        if (fd == 0) $error("sample player cannot open %s", path_string());
        active = (fd != 0);
        played = '0;
        loads  = loads + 1;
      end

      // one line per clk_fe cycle
      if (active) begin
        matched = $fscanf(fd, "%h %h\n", word_a, word_b);
        if (matched == 2) begin
          drive(word_a, word_b);
          played = played + 1;
        end else begin
          $fclose(fd);
          fd     = 0;
          active = 1'b0;
          drive(idle_a, idle_b);
        end
      end else begin
        drive(idle_a, idle_b);
      end
    end
  end

endmodule
