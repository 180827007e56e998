// Row streams of rate recovery and the round-robin pick of the next bank word.
module wz_rr_rows
  import wz_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 64,
    localparam int unsigned QCNT_W      = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned RUN_W       = $clog2(BANK_LANES + 1),
    localparam int unsigned PUSH_W      = $clog2(BEAT_LLRS + 1)
) (
    input logic clk_i,
    // Assertions also use the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                              load_i,
    input logic [ROW_STREAMS-1:0][NCB_W-1:0] start_pos_i,
    input logic [ROW_STREAMS-1:0][COL_W-1:0] start_col_i,
    input logic [ROW_STREAMS-1:0][ ZC_W-1:0] start_lane_i,
    input logic [       ZC_W-1:0]            zc_i,
    input logic [      NCB_W-1:0]            ncb_i,
    input logic [      NCB_W-1:0]            fill_start_i,
    input logic [      NCB_W-1:0]            fill_end_i,
    input logic [      COL_W-1:0]            fill_end_col_i,

    input logic                                             push_i,
    input logic [ROW_STREAMS-1:0][BEAT_LLRS-1:0][LLR_W-1:0] push_data_i,
    input logic [ROW_STREAMS-1:0][   PUSH_W-1:0]            push_count_i,

    input logic                              active_i,  // streaming or draining
    input logic                              flush_i,   // last beat spread
    input logic [ROW_STREAMS-1:0][RUN_W-1:0] allow_i,

    output logic [ROW_STREAMS-1:0][QCNT_W-1:0] count_o,
    output logic [ROW_STREAMS-1:0]             pop_o,
    output logic [      RUN_W-1:0]             pop_count_o,

    output wz_sb_addr_t                             word_addr_o,
    output logic        [BANK_LANES-1:0][LLR_W-1:0] word_llr_o,
    output logic        [BANK_LANES-1:0]            word_mask_o
);

  localparam int unsigned QPTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned ROW_IDX_W = $clog2(ROW_STREAMS);
  localparam int unsigned LANE_IN_BANK_W = $clog2(BANK_LANES);

  // ROW STREAMS
  logic [ROW_STREAMS-1:0][QUEUE_DEPTH-1:0][LLR_W-1:0] row_queue;
  logic [ROW_STREAMS-1:0][QPTR_W-1:0] row_head;
  logic [ROW_STREAMS-1:0][QCNT_W-1:0] row_count;
  logic [ROW_STREAMS-1:0][RUN_W-1:0] row_run;
  logic [ROW_STREAMS-1:0] row_run_valid;
  logic [ROW_STREAMS-1:0][COL_W-1:0] row_col;
  logic [ROW_STREAMS-1:0][ZC_W-1:0] row_lane;
  logic [ROW_STREAMS-1:0] row_pop;
  logic [RUN_W-1:0] pop_count;

  for (genvar row = 0; row < ROW_STREAMS; row++) begin : g_row
    wz_rr_row #(
        .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_row (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .load_i        (load_i),
        .start_pos_i   (start_pos_i[row]),
        .start_col_i   (start_col_i[row]),
        .start_lane_i  (start_lane_i[row]),
        .zc_i          (zc_i),
        .ncb_i         (ncb_i),
        .fill_start_i  (fill_start_i),
        .fill_end_i    (fill_end_i),
        .fill_end_col_i(fill_end_col_i),
        .push_i        (push_i),
        .push_data_i   (push_data_i[row]),
        .push_count_i  (push_count_i[row]),
        .pop_i         (row_pop[row]),
        .pop_count_i   (pop_count),
        .queue_o       (row_queue[row]),
        .head_o        (row_head[row]),
        .count_o       (row_count[row]),
        .run_o         (row_run[row]),
        .run_valid_o   (row_run_valid[row]),
        .col_o         (row_col[row]),
        .lane_o        (row_lane[row])
    );
  end

  assign count_o = row_count;
  assign pop_o = row_pop;
  assign pop_count_o = pop_count;

  // WORD SELECTION
  // Rows are served round robin, each once its queue holds a whole run (or
  // at the end of the block), limited by its allowance.
  logic [ROW_STREAMS-1:0] eligible;
  logic [ROW_STREAMS-1:0][RUN_W-1:0] take;
  logic [ROW_IDX_W-1:0] rr_ptr_q;
  logic [ROW_IDX_W-1:0] pick;
  logic pick_valid;

  always_comb begin
    for (int unsigned row = 0; row < ROW_STREAMS; row++) begin
      logic [RUN_W-1:0] want;
      want = (allow_i[row] < row_run[row]) ? allow_i[row] : row_run[row];
      take[row] = (row_count[row] < QCNT_W'(want)) ? RUN_W'(row_count[row]) : want;
      eligible[row] = row_run_valid[row] && allow_i[row] != '0 &&
                      (row_count[row] >= QCNT_W'(row_run[row]) ||
                       row_count[row] >= QCNT_W'(allow_i[row]) ||
                       (flush_i && row_count[row] != '0));
    end
    pick = rr_ptr_q;
    pick_valid = 1'b0;
    for (int unsigned step = 0; step < ROW_STREAMS; step++) begin
      logic [ROW_IDX_W-1:0] candidate;
      candidate = rr_ptr_q + ROW_IDX_W'(step);
      if (!pick_valid && eligible[candidate]) begin
        pick = candidate;
        pick_valid = 1'b1;
      end
    end
  end

  always_comb begin
    pop_count = take[pick];
    row_pop = '0;
    row_pop[pick] = pick_valid && active_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_ptr_q <= '0;
    end else if (load_i) begin
      rr_ptr_q <= '0;
    end else if (row_pop != '0) begin
      rr_ptr_q <= pick + 1'b1;
    end
  end

  // WORD GATHER
  // Word lane L of the picked row takes queue entry head + L - offset, for the
  // lanes its run covers.
  logic [LANE_IN_BANK_W-1:0] word_offset;

  assign word_offset = row_lane[pick][LANE_IN_BANK_W-1:0];
  assign word_addr_o.col = row_col[pick];
  assign word_addr_o.bank = BANK_IDX_W'(row_lane[pick] >> LANE_IN_BANK_W);

  always_comb begin
    for (int unsigned lane = 0; lane < BANK_LANES; lane++) begin
      logic [QPTR_W-1:0] entry;
      logic [LANE_IN_BANK_W:0] rel;
      entry = row_head[pick] + QPTR_W'(lane) - QPTR_W'(word_offset);
      rel = (LANE_IN_BANK_W + 1)'(lane) - (LANE_IN_BANK_W + 1)'(word_offset);
      word_llr_o[lane] = row_queue[pick][entry];
      word_mask_o[lane] = (QPTR_W'(lane) >= QPTR_W'(word_offset)) && (rel < (LANE_IN_BANK_W + 1)'(pop_count));
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   row_pop != '0 |-> QCNT_W'(pop_count) <= QCNT_W'(allow_i[pick]))
  else $error("wz_rr_rows: row popped beyond its allowance");
`endif

endmodule
