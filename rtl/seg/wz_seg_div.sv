// Sequential restoring divider producing one quotient bit per cycle.
module wz_seg_div #(
    parameter int unsigned DIVIDEND_W = 24,
    parameter int unsigned DIVISOR_W = 16,
    localparam int unsigned QBITS_W = $clog2(DIVIDEND_W + 1)
) (
    input  logic                  clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                  start_i,
    input  logic [DIVIDEND_W-1:0] dividend_i,
    input  logic [ DIVISOR_W-1:0] divisor_i,
    input  logic [   QBITS_W-1:0] qbits_i,     // quotient bits to produce, 1 to DIVIDEND_W
    output logic                  busy_o,
    output logic                  done_o,
    output logic [DIVIDEND_W-1:0] quotient_o,
    output logic [ DIVISOR_W-1:0] remainder_o
);

  logic [DIVISOR_W-1:0] divisor_q;
  logic [DIVISOR_W-1:0] rem_q;
  logic [DIVIDEND_W-1:0] shift_q;  // dividend bits still to enter, then the quotient
  logic [QBITS_W-1:0] count_q;
  logic busy_q;
  logic done_q;

  logic [DIVISOR_W:0] partial;
  logic [DIVISOR_W-1:0] trial;
  logic take;
  logic [DIVISOR_W-1:0] dividend_high;

  // SHIFT AND SUBTRACT
  assign partial = {rem_q, shift_q[DIVIDEND_W-1]};
  assign trial = partial[DIVISOR_W-1:0] - divisor_q;
  assign take = (partial >= {1'b0, divisor_q});

  // The caller guarantees dividend >> qbits < divisor, so the high part fits the remainder.
  assign dividend_high = DIVISOR_W'(dividend_i >> qbits_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      divisor_q <= '0;
      rem_q <= '0;
      shift_q <= '0;
      count_q <= '0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i && !busy_q) begin
        divisor_q <= divisor_i;
        rem_q <= dividend_high;
        shift_q <= dividend_i << (QBITS_W'(DIVIDEND_W) - qbits_i);
        count_q <= qbits_i;
        busy_q <= (qbits_i != '0);
        done_q <= (qbits_i == '0);
      end else if (busy_q) begin
        rem_q   <= take ? trial : partial[DIVISOR_W-1:0];
        shift_q <= {shift_q[DIVIDEND_W-2:0], take};
        count_q <= count_q - 1'b1;
        if (count_q == QBITS_W'('d1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign quotient_o = shift_q;
  assign remainder_o = rem_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q)
  else $error("wz_seg_div: start while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> qbits_i <= QBITS_W'(DIVIDEND_W))
  else $error("wz_seg_div: more quotient bits than dividend bits");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(busy_q && done_q))
  else $error("wz_seg_div: done while busy");
`endif

endmodule
