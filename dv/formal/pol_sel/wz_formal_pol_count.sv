// Counting facts on two candidate sets, used as assumptions by the selection proof.
module wz_formal_pol_count #(
    parameter  int unsigned CANDS  = 16,
    parameter  bit          CHECK  = 1'b0,  // assert the facts on the ports
    localparam int unsigned CAND_W = $clog2(CANDS)
) (
    input  logic [ CANDS-1:0] inner_i,
    input  logic [ CANDS-1:0] outer_i,
    input  logic [CAND_W-1:0] index_i,
    output logic              fits_o,   // a set without index_i counts below CANDS
    output logic              less_o,   // a strict subset counts less
    output logic              step_o    // a set less index_i counts one less
);

  logic [CAND_W:0] inner_count;
  logic [CAND_W:0] outer_count;
  logic            subset;

  // Same expression as the selector's rank, so the two counts merge.
  assign inner_count = (CAND_W + 1)'($countones(inner_i));
  assign outer_count = (CAND_W + 1)'($countones(outer_i));
  assign subset      = (inner_i & ~outer_i) == '0;

  assign fits_o = inner_i[index_i] || inner_count < (CAND_W + 1)'(CANDS);
  assign less_o = !subset || inner_i == outer_i || inner_count < outer_count;
  assign step_o = !outer_i[index_i] || inner_i != (outer_i & ~(CANDS'(1) << index_i)) ||
      inner_count + 1'b1 == outer_count;

  if (CHECK) begin : g_check
    always_comb begin
      assert (fits_o);
      assert (less_o);
      assert (step_o);
    end
  end

endmodule
