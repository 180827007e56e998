// Two-entry input slice of the LLR stream that drives TREADY from a register.
module wz_ingress_skid #(
    parameter type llr_req_t = wz_pkg::llr_req_t
) (
    input  logic     clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  llr_req_t in_i,
    output logic     in_ready_o,
    output llr_req_t out_o,
    input  logic     out_ready_i
);

  llr_req_t head_q;
  llr_req_t spare_q;
  logic     head_valid_q;
  logic     spare_valid_q;
  logic     ready_q;
  logic     take;
  logic     pop;
  logic     advance;

  assign take    = in_i.tvalid && ready_q;
  assign pop     = head_valid_q && out_ready_i;
  assign advance = !head_valid_q || pop;

  // SLICE REGISTERS
  // TREADY is its own flop rather than the inverse of spare_valid_q, so it is
  // low during reset and rises one cycle after the release.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      spare_q       <= '0;
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      ready_q       <= 1'b0;
    end else begin
      if (advance) begin
        head_valid_q  <= spare_valid_q || take;
        spare_valid_q <= 1'b0;
        ready_q       <= 1'b1;
        if (spare_valid_q) begin
          head_q <= spare_q;
        end else if (take) begin
          head_q <= in_i;
        end
      end else if (take) begin
        spare_q       <= in_i;
        spare_valid_q <= 1'b1;
        ready_q       <= 1'b0;
      end else begin
        ready_q <= !spare_valid_q;
      end
    end
  end

  always_comb begin
    out_o        = head_q;
    out_o.tvalid = head_valid_q;
  end

  assign in_ready_o = ready_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> head_valid_q)
  else $error("wz_ingress_skid: spare entry without a head entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q |-> !spare_valid_q)
  else $error("wz_ingress_skid: TREADY high with both entries full");
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_o.tvalid && !out_ready_i |=>
                   out_o.tvalid && $stable(
      out_o
  ))
  else $error("wz_ingress_skid: head beat changed while stalled");
`endif

endmodule
