// One interleaver row of rate recovery: its LLR queue and its circular-buffer pointer.
module wz_rr_row
  import wz_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 64,
    localparam int unsigned QPTR_W      = $clog2(QUEUE_DEPTH),
    localparam int unsigned QCNT_W      = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned RUN_W       = $clog2(BANK_LANES + 1)
) (
    input logic clk_i,
    // Assertions also use the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic             load_i,
    input logic [NCB_W-1:0] start_pos_i,
    input logic [COL_W-1:0] start_col_i,    // circular-buffer column
    input logic [ ZC_W-1:0] start_lane_i,
    input logic [ ZC_W-1:0] zc_i,
    input logic [NCB_W-1:0] ncb_i,
    input logic [NCB_W-1:0] fill_start_i,
    input logic [NCB_W-1:0] fill_end_i,
    input logic [COL_W-1:0] fill_end_col_i,

    input logic                                      push_i,
    input logic [          BEAT_LLRS-1:0][LLR_W-1:0] push_data_i,
    input logic [$clog2(BEAT_LLRS+1)-1:0]            push_count_i,

    input logic             pop_i,
    input logic [RUN_W-1:0] pop_count_i,

    output logic [QUEUE_DEPTH-1:0][LLR_W-1:0] queue_o,
    output logic [     QPTR_W-1:0]            head_o,
    output logic [     QCNT_W-1:0]            count_o,
    output logic [      RUN_W-1:0]            run_o,
    output logic                              run_valid_o,
    output logic [      COL_W-1:0]            col_o,
    output logic [       ZC_W-1:0]            lane_o
);

  localparam int unsigned PUSH_IDX_W = $clog2(BEAT_LLRS);
  localparam int unsigned LANE_IN_BANK_W = $clog2(BANK_LANES);

  // QUEUE
  logic [QUEUE_DEPTH-1:0][LLR_W-1:0] queue_q;
  logic [QPTR_W-1:0] head_q;
  logic [QPTR_W-1:0] tail_q;
  logic [QCNT_W-1:0] count_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < QUEUE_DEPTH; slot++) begin
      logic [QPTR_W-1:0] offset;
      offset = QPTR_W'(slot) - tail_q;
      if (push_i && (QCNT_W'(offset) < QCNT_W'(push_count_i))) begin
        queue_q[slot] <= push_data_i[offset[PUSH_IDX_W-1:0]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (load_i) begin
        head_q <= '0;
        tail_q <= '0;
      end else begin
        if (push_i) begin
          tail_q <= tail_q + QPTR_W'(push_count_i);
        end
        if (pop_i) begin
          head_q <= head_q + QPTR_W'(pop_count_i);
        end
      end
      count_q <= count_q + (push_i ? QCNT_W'(push_count_i) : '0)
                 - (pop_i ? QCNT_W'(pop_count_i) : '0);
    end
  end

  // POINTER ADVANCE
  logic [NCB_W-1:0] pos_q;
  logic [COL_W-1:0] col_q;
  logic [ ZC_W-1:0] lane_q;
  logic [NCB_W-1:0] pos_step;
  logic [COL_W-1:0] col_step;
  logic [ ZC_W-1:0] lane_step;

  always_comb begin
    pos_step  = pos_q + NCB_W'(pop_count_i);
    lane_step = lane_q + ZC_W'(pop_count_i);
    col_step  = col_q;
    if (lane_step == zc_i) begin
      col_step  = col_q + 1'b1;
      lane_step = '0;
    end
    if (pos_step == fill_start_i) begin
      pos_step  = fill_end_i;
      col_step  = fill_end_col_i;
      lane_step = '0;
    end
    if (pos_step == ncb_i) begin
      pos_step  = '0;
      col_step  = '0;
      lane_step = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q  <= '0;
      col_q  <= '0;
      lane_q <= '0;
    end else if (load_i) begin
      pos_q  <= start_pos_i;
      col_q  <= start_col_i;
      lane_q <= start_lane_i;
    end else if (pop_i) begin
      pos_q  <= pos_step;
      col_q  <= col_step;
      lane_q <= lane_step;
    end
  end

  // RUN LENGTH
  // The run is the number of LLRs that fit in the current bank word before a
  // bank, column, filler or Ncb boundary. It is computed in the cycle after the
  // pointer moves, so a row is not offered in that cycle.
  logic [RUN_W-1:0] run_q;
  logic run_valid_q;
  logic [NCB_W-1:0] run_limit;

  always_comb begin
    logic [NCB_W-1:0] to_col;
    logic [NCB_W-1:0] to_fill;
    logic [NCB_W-1:0] to_ncb;
    run_limit = NCB_W'(BANK_LANES) - NCB_W'(lane_q[LANE_IN_BANK_W-1:0]);
    to_col    = NCB_W'(zc_i - lane_q);
    to_fill   = fill_start_i - pos_q;
    to_ncb    = ncb_i - pos_q;
    if (to_col < run_limit) begin
      run_limit = to_col;
    end
    if (pos_q < fill_start_i && to_fill < run_limit) begin
      run_limit = to_fill;
    end
    if (to_ncb < run_limit) begin
      run_limit = to_ncb;
    end
  end

  logic loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q    <= 1'b0;
      run_q       <= '0;
      run_valid_q <= 1'b0;
    end else if (load_i || pop_i) begin
      loaded_q    <= 1'b1;
      run_valid_q <= 1'b0;
    end else begin
      run_q       <= RUN_W'(run_limit);
      run_valid_q <= loaded_q;
    end
  end

  assign queue_o     = queue_q;
  assign head_o      = head_q;
  assign count_o     = count_q;
  assign run_o       = run_q;
  assign run_valid_o = run_valid_q;
  assign col_o       = col_q;
  assign lane_o      = lane_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push_i |-> count_q + QCNT_W'(push_count_i) <= QCNT_W'(QUEUE_DEPTH))
  else $error("wz_rr_row: queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop_i |-> pop_count_i != '0 && QCNT_W'(pop_count_i) <= count_q)
  else $error("wz_rr_row: pop beyond queue contents");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop_i |-> run_valid_q && pop_count_i <= run_q)
  else $error("wz_rr_row: pop crosses a word boundary");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load_i |-> count_q == '0 && !push_i && !pop_i)
  else $error("wz_rr_row: pointer loaded with LLRs queued");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> run_q != '0 && pos_q < ncb_i)
  else $error("wz_rr_row: pointer outside the circular buffer");
`endif

endmodule
