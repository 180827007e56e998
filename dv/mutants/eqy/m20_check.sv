`ifdef FORMAL
  // RANK WRAP CHECK
  // The mutant of the wrap compare differs from the design only when rank0_q
  // equals cycle_q in S_ROW_RANK. The assertion shows that state unreachable
  // for every job that validation does not reject with BAD_ZC or BAD_NCB, and
  // the cover shows it reachable for a rejected one.
  logic formal_kept;
  logic formal_wrap_tie;

  assign formal_kept = rsp_q.seg_ok && (rsp_q.zc != '0) &&
      !(req_q.lbrm && (rsp_q.ncb < NCB_W'(rsp_q.k)));
  assign formal_wrap_tie = (state_q == S_ROW_RANK) && (rank0_q == cycle_q);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!(formal_wrap_tie && formal_kept));
      cover (formal_wrap_tie && !formal_kept && rsp_q.seg_ok);
    end
  end
`endif
