// Result and latency harness around wz_seg_div.
module wz_formal_seg_div #(
    parameter  int unsigned DIVIDEND_W = 6,
    parameter  int unsigned DIVISOR_W  = 4,
    localparam int unsigned QBITS_W    = $clog2(DIVIDEND_W + 1)
) (
    input logic                  clk_i,
    // verilator lint_off SYNCASYNCNET
    // The properties sample the reset in their disable condition.
    input logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic                  start_i,
    input logic [DIVIDEND_W-1:0] dividend_i,
    input logic [ DIVISOR_W-1:0] divisor_i,
    input logic [   QBITS_W-1:0] qbits_i
);

  localparam int unsigned PRODUCT_W = DIVIDEND_W + DIVISOR_W;

  // RESET
  logic rst_n;

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) init_q <= 1'b1;

  assign rst_n = rst_ni && init_q;
`else
  assign rst_n = rst_ni;
`endif

  // LEGAL START
  // The caller starts only when idle and only with a quotient that fits qbits.
  logic busy;
  logic start;
  logic legal;

  assign legal = qbits_i <= QBITS_W'(DIVIDEND_W) &&
                 (dividend_i >> qbits_i) < DIVIDEND_W'(divisor_i);
  assign start = start_i && !busy && legal;

  // DUT
  logic                  done;
  logic [DIVIDEND_W-1:0] quotient;
  logic [ DIVISOR_W-1:0] remainder;

  wz_seg_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W)
  ) u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .start_i    (start),
      .dividend_i (dividend_i),
      .divisor_i  (divisor_i),
      .qbits_i    (qbits_i),
      .busy_o     (busy),
      .done_o     (done),
      .quotient_o (quotient),
      .remainder_o(remainder)
  );

  // REFERENCE
  logic                  pending_q;
  logic [DIVIDEND_W-1:0] dividend_q;
  logic [ DIVISOR_W-1:0] divisor_q;
  logic [   QBITS_W-1:0] qbits_q;
  logic [   QBITS_W-1:0] cycles_q;  // cycles since the start
  logic                  correct;

  assign correct = PRODUCT_W'(quotient) * PRODUCT_W'(divisor_q) + PRODUCT_W'(remainder) ==
                   PRODUCT_W'(dividend_q) && remainder < divisor_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pending_q  <= 1'b0;
      dividend_q <= '0;
      divisor_q  <= '0;
      qbits_q    <= '0;
      cycles_q   <= '0;
    end else begin
      if (start) begin
        pending_q  <= 1'b1;
        dividend_q <= dividend_i;
        divisor_q  <= divisor_i;
        qbits_q    <= qbits_i;
        cycles_q   <= '0;
      end else if (done) begin
        pending_q <= 1'b0;
      end else if (pending_q) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

  // PROPERTIES
  assert property (@(posedge clk_i) disable iff (!rst_n) !done || (pending_q && correct));
  assert property (@(posedge clk_i) disable iff (!rst_n) !done || cycles_q == qbits_q);
  assert property (@(posedge clk_i) disable iff (!rst_n) !pending_q || cycles_q <= qbits_q);
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   !pending_q || (busy == (cycles_q < qbits_q) && done == (cycles_q == qbits_q)));
  assert property (@(posedge clk_i) disable iff (!rst_n) pending_q || (!busy && !done));

`ifndef FORMAL
  assert property (@(posedge clk_i) disable iff (!rst_n) done |-> pending_q && correct)
  else $error("wz_formal_seg_div: wrong quotient or remainder");
  assert property (@(posedge clk_i) disable iff (!rst_n) done |-> cycles_q == qbits_q)
  else $error("wz_formal_seg_div: done at the wrong cycle");
  assert property (@(posedge clk_i) disable iff (!rst_n) pending_q && cycles_q == qbits_q |-> done)
  else $error("wz_formal_seg_div: done late");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   pending_q && cycles_q < qbits_q |-> busy && !done)
  else $error("wz_formal_seg_div: idle before the last quotient bit");
  assert property (@(posedge clk_i) disable iff (!rst_n) !pending_q |-> !busy && !done)
  else $error("wz_formal_seg_div: busy or done without a start");
`endif

endmodule
