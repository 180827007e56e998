// One interleaver row of rate matching with its column pointer, bit budget and bit queue.
module wz_rm_row
  import wz_pkg::*;
  import wz_rm_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Job geometry, stable while the job runs
    input logic [ ZC_W-1:0] zc_i,
    input logic [COL_W-1:0] fill_col_i,  // last column before the filler
    input logic [   ZC_W:0] fill_end_i,  // lanes used in that column
    input logic [COL_W-1:0] ncb_col_i,   // last column of the circular buffer
    input logic [   ZC_W:0] ncb_end_i,
    input logic [COL_W-1:0] k_col_i,     // first column after the filler
    input logic             clear_i,

    // Next block, taken once the current one is fetched
    input  logic             load_i,
    input  logic [COL_W-1:0] start_col_i,
    input  logic [ ZC_W-1:0] start_lane_i,
    input  logic [  E_W-1:0] budget_i,      // bits of the row in the block, E / Qm
    input  logic             buf_i,
    output logic             pending_o,

    // Column reads
    output logic [  COL_W-1:0] rd_col_o,
    output logic [   ZC_W-1:0] rd_lane_o,
    output logic [CHUNK_W-1:0] rd_count_o,
    output logic               rd_buf_o,
    output logic               want_o,      // bits left to fetch and room for a chunk
    output logic               finish_o,    // the granted chunk ends the row's block
    input  logic               grant_i,

    // Bit queue
    input  logic                  push_i,
    input  logic [CHUNK_BITS-1:0] push_data_i,
    input  logic [   CHUNK_W-1:0] push_count_i,
    input  logic                  pop_i,
    input  logic [ OUT_CNT_W-1:0] pop_count_i,
    output logic [QUEUE_BITS-1:0] queue_o,       // bit 0 oldest
    output logic [    QCNT_W-1:0] count_o,
    output logic                  idle_o         // nothing to fetch, nothing queued
);

  // COLUMN WALK
  function automatic logic [ZC_W:0] col_end(input logic [COL_W-1:0] col);
    if (col == fill_col_i) return fill_end_i;
    if (col == ncb_col_i) return ncb_end_i;
    return {1'b0, zc_i};
  endfunction

  function automatic logic [COL_W-1:0] next_col(input logic [COL_W-1:0] col);
    if (col == fill_col_i) return k_col_i;
    if (col == ncb_col_i) return COL_W'(2);
    return col + 1'b1;
  endfunction

  // PENDING BLOCK
  logic             pend_valid_q;
  logic [COL_W-1:0] pend_col_q;
  logic [ ZC_W-1:0] pend_lane_q;
  logic [  E_W-1:0] pend_budget_q;
  logic             pend_buf_q;
  logic             activate;

  // POINTER
  logic [COL_W-1:0] col_q;
  logic [ ZC_W-1:0] lane_q;
  logic [   ZC_W:0] left_q;  // lanes left in the column
  logic [COL_W-1:0] next_col_q;
  logic [   ZC_W:0] next_end_q;
  logic [  E_W-1:0] budget_q;  // bits still to fetch for the current block
  logic             buf_q;
  logic [COL_W-1:0] after_next;
  logic [   ZC_W:0] count;

  assign activate   = pend_valid_q && (budget_q == '0);
  assign after_next = next_col(next_col_q);

  always_comb begin
    count = (left_q < (ZC_W + 1)'(CHUNK_BITS)) ? left_q : (ZC_W + 1)'(CHUNK_BITS);
    if (budget_q < E_W'(count)) count = (ZC_W + 1)'(budget_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q  <= 1'b0;
      pend_col_q    <= '0;
      pend_lane_q   <= '0;
      pend_budget_q <= '0;
      pend_buf_q    <= 1'b0;
    end else if (clear_i) begin
      pend_valid_q <= 1'b0;
    end else if (load_i) begin
      pend_valid_q  <= 1'b1;
      pend_col_q    <= start_col_i;
      pend_lane_q   <= start_lane_i;
      pend_budget_q <= budget_i;
      pend_buf_q    <= buf_i;
    end else if (activate) begin
      pend_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_q      <= '0;
      lane_q     <= '0;
      left_q     <= '0;
      next_col_q <= '0;
      next_end_q <= '0;
      budget_q   <= '0;
      buf_q      <= 1'b0;
    end else if (clear_i) begin
      left_q   <= '0;
      budget_q <= '0;
    end else if (activate) begin
      col_q      <= pend_col_q;
      lane_q     <= pend_lane_q;
      left_q     <= col_end(pend_col_q) - {1'b0, pend_lane_q};
      next_col_q <= next_col(pend_col_q);
      next_end_q <= col_end(next_col(pend_col_q));
      budget_q   <= pend_budget_q;
      buf_q      <= pend_buf_q;
    end else if (grant_i) begin
      budget_q <= budget_q - E_W'(count);
      if (left_q == count) begin
        col_q      <= next_col_q;
        lane_q     <= '0;
        left_q     <= next_end_q;
        next_col_q <= after_next;
        next_end_q <= col_end(after_next);
      end else begin
        lane_q <= lane_q + ZC_W'(count);
        left_q <= left_q - count;
      end
    end
  end

  assign pending_o  = pend_valid_q;
  assign rd_col_o   = col_q;
  assign rd_lane_o  = lane_q;
  assign rd_count_o = CHUNK_W'(count);
  assign rd_buf_o   = buf_q;
  assign finish_o   = (budget_q == E_W'(count));

  // BIT QUEUE
  // Bits at and above the count are kept zero, so a chunk is merged with an OR.
  logic [QUEUE_BITS-1:0] queue_q;
  logic [    QCNT_W-1:0] count_q;
  logic [    QCNT_W-1:0] reserved_q;  // queued plus in flight
  logic [QUEUE_BITS-1:0] after_pop;
  logic [    QCNT_W-1:0] count_after_pop;
  logic [CHUNK_BITS-1:0] push_bits;

  always_comb begin
    for (int unsigned i = 0; i < CHUNK_BITS; i++) begin
      push_bits[i] = push_data_i[i] && (i < push_count_i);
    end
  end

  assign after_pop       = pop_i ? queue_q >> pop_count_i : queue_q;
  assign count_after_pop = pop_i ? count_q - QCNT_W'(pop_count_i) : count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q    <= '0;
      count_q    <= '0;
      reserved_q <= '0;
    end else if (clear_i) begin
      queue_q    <= '0;
      count_q    <= '0;
      reserved_q <= '0;
    end else begin
      if (push_i) begin
        queue_q <= after_pop | QUEUE_BITS'({{QUEUE_BITS{1'b0}}, push_bits} << count_after_pop);
        count_q <= count_after_pop + QCNT_W'(push_count_i);
      end else begin
        queue_q <= after_pop;
        count_q <= count_after_pop;
      end
      reserved_q <= reserved_q + (grant_i ? QCNT_W'(count) : '0) -
                    (pop_i ? QCNT_W'(pop_count_i) : '0);
    end
  end

  assign want_o  = (budget_q != '0) && (reserved_q <= QCNT_W'(QUEUE_BITS - CHUNK_BITS));
  assign queue_o = queue_q;
  assign count_o = count_q;
  assign idle_o  = !pend_valid_q && (budget_q == '0) && (reserved_q == '0);

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> want_o && count != '0 &&
                   !activate)
  else $error("wz_rm_row: read granted without room or bits");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> QCNT_W'(pop_count_i) <= count_q)
  else $error("wz_rm_row: pop beyond the queued bits");
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= reserved_q &&
                   reserved_q <= QCNT_W'(QUEUE_BITS))
  else $error("wz_rm_row: queue accounting out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> push_count_i != '0 &&
                   push_count_i <= CHUNK_W'(CHUNK_BITS))
  else $error("wz_rm_row: chunk size out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> !pend_valid_q)
  else $error("wz_rm_row: next block loaded over a pending one");
  assert property (@(posedge clk_i) disable iff (!rst_ni) left_q <= {1'b0, zc_i})
  else $error("wz_rm_row: pointer past the end of its column");
  assert property (@(posedge clk_i) disable iff (!rst_ni) budget_q != '0 |-> left_q != '0)
  else $error("wz_rm_row: pointer in an empty column");
`endif

endmodule
