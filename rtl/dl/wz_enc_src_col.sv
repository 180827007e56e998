// Cuts the block words of the downlink source into systematic columns of Zc bits.
module wz_enc_src_col
  import wz_pkg::*;
  import wz_enc_pkg::*;
#(
    parameter int unsigned LANES = MAX_LANES
) (
    input  logic         clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  wz_enc_word_t word_i,
    input  logic         word_valid_i,
    output logic         word_ready_o,
    output wz_dl_sys_t   sys_o,
    output logic         sys_valid_o,
    input  logic         sys_ready_i
);

  localparam int unsigned WORD_W = SYS_DATA_W;
  // A column starts below bit 128 of the window and is at most LANES long.
  localparam int unsigned SLOTS = (LANES + 2 * WORD_W - 2) / WORD_W;
  localparam int unsigned SLOT_CNT_W = $clog2(SLOTS + 1);
  localparam int unsigned NEED_W = 10;

  typedef logic [SLOTS-1:0][WORD_W-1:0] window_t;

  window_t                           win_q;
  logic           [  SLOT_CNT_W-1:0] count_q;  // words held
  logic           [             6:0] off_q;  // first bit of the next column
  logic           [             4:0] col_q;
  logic                              active_q;  // a block is being cut
  logic                              got_last_q;  // every word of the block has arrived
  logic                              err_q;
  wz_dl_blk_tag_t                    tag_q;
  logic           [        ZC_W-1:0] zc_q;
  logic           [             4:0] sys_cols_q;
  logic           [       LANES-1:0] zc_mask_q;
  wz_dl_sys_t                        sys_q;
  logic                              sys_valid_q;

  // COLUMN
  logic           [      NEED_W-1:0] need;
  logic           [      NEED_W-1:0] have;
  logic                              out_free;
  logic                              emit;
  logic                              block_end;
  logic           [  SLOT_CNT_W-1:0] retire;
  // verilator lint_off UNUSEDSIGNAL
  // Bits past the longest column are never selected.
  logic           [SLOTS*WORD_W-1:0] win_aligned;
  // verilator lint_on UNUSEDSIGNAL
  logic           [       LANES-1:0] col_bits;

  assign need = NEED_W'(off_q) + NEED_W'(zc_q);
  assign have = NEED_W'(count_q) << 7;
  assign out_free = !sys_valid_q || sys_ready_i;
  assign emit = active_q && out_free && (got_last_q || have >= need);
  assign block_end = emit && (col_q == sys_cols_q - 5'd1);
  assign retire = SLOT_CNT_W'(need >> 7);
  assign win_aligned = win_q >> off_q;
  assign col_bits = win_aligned[LANES-1:0] & zc_mask_q;

  // WORD INTAKE
  logic take_marker;
  logic take_first;
  logic take_next;

  assign take_marker = word_valid_i && word_i.marker && !active_q && out_free;
  assign take_first = word_valid_i && !word_i.marker && word_i.first && !active_q;
  assign take_next = word_valid_i && !word_i.marker && !word_i.first && active_q && !got_last_q &&
      (count_q < SLOT_CNT_W'(SLOTS));
  assign word_ready_o = take_marker || take_first || take_next;

  // WINDOW
  window_t                  win_shifted;
  logic    [SLOT_CNT_W-1:0] count_shifted;

  always_comb begin
    win_shifted   = win_q;
    count_shifted = count_q;
    if (emit) begin
      win_shifted   = win_q >> (32'(retire) * WORD_W);
      count_shifted = (retire >= count_q) ? '0 : count_q - retire;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q      <= '0;
      count_q    <= '0;
      off_q      <= '0;
      col_q      <= '0;
      active_q   <= 1'b0;
      got_last_q <= 1'b0;
      err_q      <= 1'b0;
      tag_q      <= '0;
      zc_q       <= '0;
      sys_cols_q <= '0;
      zc_mask_q  <= '0;
    end else if (take_first) begin
      win_q      <= window_t'(word_i.data);
      count_q    <= SLOT_CNT_W'(1);
      off_q      <= word_i.pad;
      col_q      <= '0;
      active_q   <= 1'b1;
      got_last_q <= word_i.last;
      err_q      <= word_i.err;
      tag_q      <= word_i.tag;
      zc_q       <= word_i.zc;
      sys_cols_q <= word_i.sys_cols;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        zc_mask_q[lane] <= (lane < 32'(word_i.zc));
      end
    end else if (block_end) begin
      win_q    <= '0;
      count_q  <= '0;
      active_q <= 1'b0;
    end else begin
      win_q   <= win_shifted;
      count_q <= count_shifted;
      if (emit) begin
        off_q <= need[6:0];
        col_q <= col_q + 5'd1;
      end
      if (take_next) begin
        win_q[count_shifted] <= word_i.data;
        count_q              <= count_shifted + 1'b1;
        got_last_q           <= word_i.last;
        err_q                <= err_q || word_i.err;
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sys_q       <= '0;
      sys_valid_q <= 1'b0;
    end else if (out_free) begin
      sys_valid_q <= emit || take_marker;
      if (emit) begin
        sys_q.tag        <= tag_q;
        sys_q.end_marker <= 1'b0;
        sys_q.cause      <= DL_END_NONE;
        sys_q.col        <= col_q;
        sys_q.last_col   <= (col_q == sys_cols_q - 5'd1);
        sys_q.ok         <= !err_q;
        sys_q.bits       <= MAX_LANES'(col_bits);
      end else if (take_marker) begin
        sys_q.tag        <= word_i.tag;
        sys_q.end_marker <= 1'b1;
        sys_q.cause      <= word_i.cause;
        sys_q.col        <= '0;
        sys_q.last_col   <= 1'b0;
        sys_q.ok         <= 1'b0;
        sys_q.bits       <= '0;
      end
    end
  end

  assign sys_o       = sys_q;
  assign sys_valid_o = sys_valid_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_end |-> got_last_q)
  else $error("wz_enc_src_col: last column before the last word of its block");
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q |-> zc_q != '0 && 32'(zc_q) <= LANES)
  else $error("wz_enc_src_col: lifting size out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= SLOT_CNT_W'(SLOTS))
  else $error("wz_enc_src_col: window overfilled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_valid_o && !sys_ready_i |=>
                   sys_valid_o && $stable(
      sys_o
  ))
  else $error("wz_enc_src_col: column changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_valid_i && !word_ready_o |=>
                   word_valid_i && $stable(
      word_i
  ))
  else $error("wz_enc_src_col: block word changed while stalled");
`endif

endmodule
