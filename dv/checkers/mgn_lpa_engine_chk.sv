// Engine updates, the concurrent twins of the lpa_engine proof

module mgn_lpa_engine_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         head_valid,
    input logic [409:0] head_data,
    input logic         head_pop,
    input logic [ 95:0] trk_gen,
    input logic         cfg_hold,
    input logic [ 23:0] cfg_override,
    input logic         engine_idle,
    input logic         lpa_nco_valid,
    input logic [  4:0] lpa_nco_ch,
    input logic [  3:0] lpa_nco_gen
);

  localparam int ChLsb = 0;
  localparam int GenLsb = 5;

  logic [ 4:0] head_ch;
  logic [ 3:0] head_gen;
  logic        head_stale;
  logic [ 4:0] taken_ch_q;
  logic [ 3:0] taken_gen_q;
  logic        taken_stale_q;
  int          updates_q;
  logic [23:0] override_q;

  assign head_ch    = head_data[ChLsb+:5];
  assign head_gen   = head_data[GenLsb+:4];
  assign head_stale = trk_gen[head_ch*4+:4] != head_gen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) override_q <= '0;
    else override_q <= cfg_override;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_ch_q    <= '0;
      taken_gen_q   <= '0;
      taken_stale_q <= 1'b1;
      updates_q     <= 0;
    end else if (head_pop) begin
      taken_ch_q    <= head_ch;
      taken_gen_q   <= head_gen;
      taken_stale_q <= head_stale;
      updates_q     <= 0;
    end else if (lpa_nco_valid) begin
      updates_q <= updates_q + 1;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); pop_when_idle :
  assert property (head_pop |-> head_valid && !cfg_hold && engine_idle)
  else $error("mgn_lpa_engine: pop while busy, held or empty");

  one_update_per_dump :
  assert property (updates_q <= 1)
  else $error("mgn_lpa_engine: %0d NCO updates for one dump", updates_q);

  update_of_taken_dump :
  assert property (lpa_nco_valid |-> lpa_nco_ch == taken_ch_q && lpa_nco_gen == taken_gen_q &&
                   !taken_stale_q)
  else
    $error(
        "mgn_lpa_engine: NCO update of channel %0d gen %0d is not the taken dump's",
        lpa_nco_ch,
        lpa_nco_gen
    );

  no_update_under_override :
  assert property (lpa_nco_valid |-> !override_q[lpa_nco_ch])
  else $error("mgn_lpa_engine: NCO update of channel %0d under OVERRIDE", lpa_nco_ch);

endmodule

bind mgn_lpa_engine mgn_lpa_engine_chk u_mgn_lpa_engine_chk (
    .clk(clk),
    .rst_n(rst_n),
    .head_valid(head_valid),
    .head_data(head_data),
    .head_pop(head_pop),
    .trk_gen(trk_gen),
    .cfg_hold(cfg_hold),
    .cfg_override(cfg_override),
    .engine_idle(eng_state_q == 5'd0),
    .lpa_nco_valid(lpa_nco_valid),
    .lpa_nco_ch(lpa_nco_ch),
    .lpa_nco_gen(lpa_nco_gen)
);
