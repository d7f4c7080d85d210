// BOC subcarrier sign, included inside every module that puts the subcarrier
// on a replica, after mgn_defs.vh; holds functions only.

// 1 when the subcarrier is -1 at sub-chip phase phase (1/256 chip): bit 8 of
// phase x BOC_K, with half a half-period added for cosine phasing. Only bit 8
// is wanted, so the product is summed from shifted copies of the phase in
// nine bits, and BOC_K 0 always gives 0.
function mgn_boc_negative;
  input [MGN_BOC_PHASE_W-1:0] phase;
  input [MGN_GEN_BOC_K_W-1:0] boc_k;
  input boc_cos;
  reg [MGN_BOC_PHASE_W:0] turns;
  begin
    turns = ({9{boc_k[0]}} & {1'b0, phase}) + ({9{boc_k[1]}} & {phase, 1'b0}) +
        ({9{boc_k[2]}} & {phase[6:0], 2'b0}) + ({9{boc_k[3]}} & {phase[5:0], 3'b0}) +
        (boc_cos ? 9'd128 : 9'd0);
    mgn_boc_negative = turns[MGN_BOC_PHASE_W];
  end
endfunction
