// Copy of one block's bit kinds, served one leaf at a time with the next word prefetched.
module wz_pol_mask
  import wz_uci_pkg::*;
(
    input  logic                                   clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                   wr_valid_i,
    input  logic              [POL_MASK_IDX_W-1:0] wr_word_i,
    input  wz_pol_mask_word_t                      wr_data_i,
    input  logic                                   leaf_valid_i,
    input  logic              [     POL_IDX_W-1:0] leaf_idx_i,
    output pol_bit_e                               kind_o
);

  localparam int unsigned WORD_W = $bits(wz_pol_mask_word_t);
  localparam int unsigned KIND_IDX_W = $clog2(POL_MASK_WORD);

  // The load writes words 0 and 1 straight into the current and next word as
  // well, so the first leaf needs no read. Each later word is read when the
  // leaf before it is decided, 32 leaves ahead of its first use.
  wz_pol_mask_word_t                      cur_q;
  wz_pol_mask_word_t                      next_q;
  logic                                   fetch_q;
  logic                                   fetch;
  logic              [POL_MASK_IDX_W-1:0] fetch_word;
  logic              [        WORD_W-1:0] rd_data;

  assign fetch = leaf_valid_i && leaf_idx_i[KIND_IDX_W-1:0] == '1;
  assign fetch_word = POL_MASK_IDX_W'(leaf_idx_i >> KIND_IDX_W) + POL_MASK_IDX_W'(2);

  wz_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(POL_MASK_WORDS)
  ) u_words (
      .clk_i    (clk_i),
      .rd_en_i  (fetch),
      .rd_addr_i(fetch_word),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_valid_i),
      .wr_addr_i(wr_word_i),
      .wr_data_i(wr_data_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q <= 1'b0;
    end else begin
      fetch_q <= fetch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i && wr_word_i == POL_MASK_IDX_W'(0)) begin
      cur_q <= wr_data_i;
    end else if (fetch) begin
      cur_q <= next_q;
    end
    if (wr_valid_i && wr_word_i == POL_MASK_IDX_W'(1)) begin
      next_q <= wr_data_i;
    end else if (fetch_q) begin
      next_q <= rd_data;
    end
  end

  assign kind_o = cur_q[leaf_idx_i[KIND_IDX_W-1:0]];

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) leaf_valid_i |-> kind_o != pol_bit_e'(2'd3))
  else $error("wz_pol_mask: undefined bit kind at leaf %0d", leaf_idx_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr_valid_i && (fetch || fetch_q)))
  else $error("wz_pol_mask: load while leaves are decided");
`endif

endmodule
