`ifdef FORMAL
  // G SUM RESET CHECK
  // g_whole_q reaches an output only through status, which is sampled into
  // status_q in V_STATUS. The assertion shows that every V_STATUS follows a
  // V_SUM write of g_whole_q since reset or since the last status, so its reset
  // value is never read. The cover keeps the proof from being vacuous.
  logic formal_summed_q;  // g_whole_q written since reset or the last status

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      formal_summed_q <= 1'b0;
    end else if (val_state_q == V_SUM) begin
      formal_summed_q <= 1'b1;
    end else if (val_state_q == V_STATUS) begin
      formal_summed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert ((val_state_q != V_STATUS) || formal_summed_q);
      cover (val_state_q == V_STATUS);
    end
  end
`endif
