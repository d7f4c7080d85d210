// Flags every flop and latch of the netlist whose output is still unknown
// shortly after the first release of the core reset

module mgn_gls_flop_probe (
    input logic q
);

  // 16 core cycles after the release, so every reset synchronizer has let go
  localparam realtime SettleNs = 16 * 16.292;

  initial begin
    wait (mgn_tb.rst_core_n === 1'b0);
    @(posedge mgn_tb.rst_core_n);
    #(SettleNs);
    if ($isunknown(q)) $display("MGN_GLS_UNKNOWN_FLOP %m");
  end

endmodule

bind sg13g2_dfrbp_1 mgn_gls_flop_probe u_x_probe (.q(Q));

bind sg13g2_dfrbp_2 mgn_gls_flop_probe u_x_probe (.q(Q));

bind sg13g2_dfrbpq_1 mgn_gls_flop_probe u_x_probe (.q(Q));

bind sg13g2_dfrbpq_2 mgn_gls_flop_probe u_x_probe (.q(Q));

bind sg13g2_dlhq_1 mgn_gls_flop_probe u_x_probe (.q(Q));

bind sg13g2_dlhr_1 mgn_gls_flop_probe u_x_probe (.q(Q));

bind sg13g2_dlhrq_1 mgn_gls_flop_probe u_x_probe (.q(Q));

bind sg13g2_dllr_1 mgn_gls_flop_probe u_x_probe (.q(Q));

bind sg13g2_dllrq_1 mgn_gls_flop_probe u_x_probe (.q(Q));

bind sg13g2_sdfbbp_1 mgn_gls_flop_probe u_x_probe (.q(Q));

bind sg13g2_sdfrbp_1 mgn_gls_flop_probe u_x_probe (.q(Q));

bind sg13g2_sdfrbp_2 mgn_gls_flop_probe u_x_probe (.q(Q));

bind sg13g2_sdfrbpq_1 mgn_gls_flop_probe u_x_probe (.q(Q));

bind sg13g2_sdfrbpq_2 mgn_gls_flop_probe u_x_probe (.q(Q));
