// Code memory stand-in for the tracking bench: one grant a cycle in
// round-robin over the lanes, data two cycles after the grant. Words that
// cocotb never wrote read as unknown.

module mgn_trk_mem (
    input  logic         clk_core,
    input  logic         core_rst_n,
    input  logic [  7:0] trk_mem_req,
    input  logic [103:0] trk_mem_addr,
    output logic [  7:0] cgen_mem_gnt,
    output logic [  7:0] cgen_mem_rvalid,
    output logic [ 31:0] cgen_mem_rdata
);

  localparam int Words = 8192;

  // written by cocotb, one word per pulse of write
  logic        write;
  logic [12:0] write_addr;
  logic [31:0] write_data;

  logic [31:0] words   [Words];
  logic [ 2:0] last;
  logic [ 7:0] granted;
  logic [ 7:0] granted_s1;
  logic [31:0] data_s1;
  logic        write_seen;

  initial begin
    write = 1'b0;
    write_addr = '0;
    write_data = '0;
  end

  always_comb begin
    granted = '0;
    for (int step = 1; step <= 8; step++) begin
      if (granted == '0 && trk_mem_req[(int'(last) + step) % 8]) begin
        granted[(int'(last) + step) % 8] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_core) begin
    write_seen <= write;
    if (write && !write_seen) words[write_addr] <= write_data;
  end

  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      last            <= 3'd7;
      granted_s1      <= '0;
      data_s1         <= '0;
      cgen_mem_rvalid <= '0;
      cgen_mem_rdata  <= '0;
    end else begin
      granted_s1      <= granted;
      cgen_mem_rvalid <= granted_s1;
      cgen_mem_rdata  <= data_s1;
      data_s1         <= '0;
      for (int lane = 0; lane < 8; lane++) begin
        if (granted[lane]) begin
          last    <= 3'(lane);
          data_s1 <= words[trk_mem_addr[lane*13+:13]];
        end
      end
    end
  end

  assign cgen_mem_gnt = granted;

endmodule
