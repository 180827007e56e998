// Funnel packer from variable-size bit chunks into fixed-width words.
module wz_bitpack #(
    parameter  int unsigned IN_W    = 384,
    parameter  int unsigned OUT_W   = 128,
    localparam int unsigned IN_CNT_W  = $clog2(IN_W + 1),
    localparam int unsigned OUT_CNT_W = $clog2(OUT_W + 1)
) (
    input  logic                 clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  logic [     IN_W-1:0] in_data_i,
    input  logic [ IN_CNT_W-1:0] in_count_i,
    input  logic                 in_last_i,
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output logic [    OUT_W-1:0] out_data_o,
    output logic [OUT_CNT_W-1:0] out_count_o,
    output logic                 out_last_o
);

  // An input chunk is taken while at most 2*OUT_W-1 bits wait, so a chunk can
  // land in the same cycle that the last full word of the previous one leaves.
  localparam int unsigned BUF_W = 2 * OUT_W + IN_W - 1;
  localparam int unsigned FILL_W = $clog2(BUF_W + 1);
  localparam int unsigned READY_LIMIT = 2 * OUT_W - 1;

  logic [ BUF_W-1:0] buf_q;
  logic [FILL_W-1:0] fill_q;
  logic              flush_q;  // last chunk taken, draining
  logic              run_q;  // keeps in_ready_o low in reset

  // INPUT MASK
  logic [  IN_W-1:0] in_mask;
  logic [  IN_W-1:0] in_bits;

  always_comb begin
    for (int unsigned i = 0; i < IN_W; i++) begin
      in_mask[i] = (i < in_count_i);
    end
  end

  assign in_bits = in_data_i & in_mask;

  // OUTPUT WORD
  logic full_word;

  assign full_word   = (fill_q >= FILL_W'(OUT_W));
  assign out_valid_o = full_word || (flush_q && fill_q != '0);
  assign out_data_o  = buf_q[OUT_W-1:0];
  assign out_count_o = full_word ? OUT_CNT_W'(OUT_W) : OUT_CNT_W'(fill_q);
  assign out_last_o  = flush_q && (fill_q <= FILL_W'(OUT_W));
  assign in_ready_o  = run_q && !flush_q && (fill_q <= FILL_W'(READY_LIMIT));

  // BUFFER UPDATE
  logic              push;
  logic              pop;
  logic [FILL_W-1:0] fill_after_pop;
  logic [ BUF_W-1:0] buf_after_pop;
  logic [FILL_W-1:0] fill_next;
  logic [ BUF_W-1:0] buf_next;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // A partial word only leaves while draining and then empties the buffer, so
  // every pop can shift by a whole word.
  always_comb begin
    if (pop) begin
      fill_after_pop = full_word ? fill_q - FILL_W'(OUT_W) : '0;
      buf_after_pop  = buf_q >> OUT_W;
    end else begin
      fill_after_pop = fill_q;
      buf_after_pop  = buf_q;
    end

    buf_next  = buf_after_pop;
    fill_next = fill_after_pop;
    if (push) begin
      buf_next  = buf_after_pop | (BUF_W'(in_bits) << fill_after_pop);
      fill_next = fill_after_pop + FILL_W'(in_count_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_q   <= '0;
      fill_q  <= '0;
      flush_q <= 1'b0;
      run_q   <= 1'b0;
    end else begin
      run_q  <= 1'b1;
      buf_q  <= buf_next;
      fill_q <= fill_next;
      if (push && in_last_i) begin
        flush_q <= 1'b1;
      end else if (pop && out_last_o) begin
        flush_q <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_count_i != '0 &&
                   in_count_i <= IN_CNT_W'(IN_W))
  else $error("wz_bitpack: chunk size out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q <= FILL_W'(BUF_W))
  else $error("wz_bitpack: buffer overfilled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !in_ready_o |=> in_valid_i)
  else $error("wz_bitpack: input valid dropped while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o && !out_ready_i |=>
                   out_valid_o && $stable(
      {out_data_o, out_count_o, out_last_o}
  ))
  else $error("wz_bitpack: output changed while stalled");
  assert property (@(posedge clk_i) !rst_ni |-> !out_valid_o && !in_ready_o)
  else $error("wz_bitpack: handshake active in reset");
`endif

endmodule
