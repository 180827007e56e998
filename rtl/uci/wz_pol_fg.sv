// Min-sum f or saturating g on the lanes of one path.
module wz_pol_fg
  import wz_uci_pkg::*;
  import wz_pol_dec_pkg::*;
#(
    parameter int unsigned LANES = POL_CHUNK
) (
    input  logic             g_i,
    input  llr_t [LANES-1:0] a_i,   // first half of the stage read
    input  llr_t [LANES-1:0] b_i,   // second half
    input  logic [LANES-1:0] u_i,   // partial sums of the left child, for g
    output llr_t [LANES-1:0] llr_o
);

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      llr_o[lane] = g_i ? pol_g(a_i[lane], b_i[lane], u_i[lane]) : pol_f(a_i[lane], b_i[lane]);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The unit has no clock, so the range check is a deferred immediate one.
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      assert final (llr_o[lane] != llr_t'(-(POL_LLR_MAX + 1)) ||
                    a_i[lane] == llr_t'(-(POL_LLR_MAX + 1)) || b_i[lane] == llr_t'(-(POL_LLR_MAX + 1)))
      else $error("wz_pol_fg: lane %0d leaves the range -127 to 127", lane);
    end
  end
`endif

endmodule
