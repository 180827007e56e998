// One-cycle divider standing in for wz_seg_div in the rank wrap proof.
module wz_seg_div #(
    parameter int unsigned DIVIDEND_W = 24,
    parameter int unsigned DIVISOR_W = 16,
    localparam int unsigned QBITS_W = $clog2(DIVIDEND_W + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic [DIVIDEND_W-1:0] dividend_i,
    input  logic [ DIVISOR_W-1:0] divisor_i,
    input  logic [   QBITS_W-1:0] qbits_i,
    output logic                  busy_o,
    output logic                  done_o,
    output logic [DIVIDEND_W-1:0] quotient_o,
    output logic [ DIVISOR_W-1:0] remainder_o
);

  logic                  done_q;
  logic [DIVIDEND_W-1:0] quotient_q;
  logic [ DIVISOR_W-1:0] remainder_q;
  logic [DIVIDEND_W-1:0] divisor_wide;

  assign divisor_wide = DIVIDEND_W'(divisor_i);

  // A zero divisor only reaches this model for jobs outside the proof, so its
  // result is left at zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q      <= 1'b0;
      quotient_q  <= '0;
      remainder_q <= '0;
    end else begin
      done_q <= start_i;
      if (start_i) begin
        quotient_q  <= (divisor_i == '0) ? '0 : dividend_i / divisor_wide;
        remainder_q <= (divisor_i == '0) ? '0 : DIVISOR_W'(dividend_i % divisor_wide);
      end
    end
  end

  assign busy_o      = 1'b0;
  assign done_o      = done_q;
  assign quotient_o  = quotient_q;
  assign remainder_o = remainder_q;

endmodule
