// Per-slot masks of the older jobs in flight on the same HARQ page.
module wz_jobq_hmask
  import wz_pkg::*;
#(
    parameter int unsigned SLOTS = NUM_SLOTS,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS)
) (
    input  logic                                 clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input  logic                                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [     SLOTS-1:0]                busy_i,
    input  logic [     SLOTS-1:0]                ready_i,
    input  logic [     SLOTS-1:0]                accepted_i,
    input  logic [     SLOTS-1:0]                lap_i,
    input  logic                                 set_valid_i,    // validation accepts set_slot_i
    input  logic [SLOT_IDX_W-1:0]                set_slot_i,
    input  logic [     SLOTS-1:0]                same_page_i,
    input  logic                                 fetch_valid_i,
    input  logic [SLOT_IDX_W-1:0]                fetch_slot_i,
    input  logic                                 done_valid_i,   // completion with OKAY
    input  logic [SLOT_IDX_W-1:0]                done_slot_i,
    output logic [ NUM_SLOTS-1:0][NUM_SLOTS-1:0] mask_o,
    output logic [ NUM_SLOTS-1:0]                wait_o
);

  typedef logic [SLOTS-1:0] slot_vec_t;

  logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] mask_q;  // rows and columns past SLOTS stay zero
  slot_vec_t set_row;
  slot_vec_t done_col;
  slot_vec_t fetch_col;

  always_comb begin
    done_col  = '0;
    fetch_col = '0;
    if (done_valid_i) done_col[done_slot_i] = 1'b1;
    if (fetch_valid_i) fetch_col[fetch_slot_i] = 1'b1;
  end

  // A job completing in the validation cycle is left out, because its column
  // clear in the same cycle would not see the new bit.
  always_comb begin
    set_row = busy_i & accepted_i & same_page_i & ~done_col;
    set_row[set_slot_i] = 1'b0;
  end

  // MASK UPDATE
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_row
    if (s < SLOTS) begin : g_slot
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          mask_q[s][SLOTS-1:0] <= '0;
        end else if (set_valid_i && set_slot_i == SLOT_IDX_W'(s)) begin
          mask_q[s][SLOTS-1:0] <= set_row & ~fetch_col;
        end else if (done_col[s] || fetch_col[s]) begin
          mask_q[s][SLOTS-1:0] <= '0;
        end else begin
          mask_q[s][SLOTS-1:0] <= mask_q[s][SLOTS-1:0] & ~done_col & ~fetch_col;
        end
      end

      if (SLOTS < NUM_SLOTS) begin : g_unused_cols
        assign mask_q[s][NUM_SLOTS-1:SLOTS] = '0;
      end
    end else begin : g_unused_row
      assign mask_q[s] = '0;
    end
  end

  // WAIT VECTOR
  always_comb begin
    wait_o = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      wait_o[s] = |(mask_q[s][SLOTS-1:0] & busy_i);
    end
  end

  assign mask_o = mask_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  typedef logic [SLOT_IDX_W:0] seq_t;

  // Jobs in flight span at most SLOTS ring indices, so the signed difference
  // of {lap, slot} orders any two of them.
  function automatic logic older(logic [SLOT_IDX_W-1:0] job, logic [SLOT_IDX_W-1:0] owner);
    seq_t distance;
    distance = {lap_i[owner], owner} - {lap_i[job], job};
    return !distance[SLOT_IDX_W] && distance != '0;
  endfunction

  for (genvar s = 0; s < SLOTS; s++) begin : g_check
    for (genvar j = 0; j < SLOTS; j++) begin : g_bit
      assert property (@(posedge clk_i) disable iff (!rst_ni) mask_q[s][j] |-> busy_i[j] &&
                       accepted_i[j] && older(
          SLOT_IDX_W'(j), SLOT_IDX_W'(s)
      ))
      else $error("wz_jobq_hmask: slot %0d waits on slot %0d, not a busy older accepted job", s, j);
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni) mask_q[s] != '0 |-> accepted_i[s])
    else $error("wz_jobq_hmask: slot %0d has a wait mask without being accepted", s);
    assert property (@(posedge clk_i) disable iff (!rst_ni) !mask_q[s][s])
    else $error("wz_jobq_hmask: slot %0d waits on itself", s);
    assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_i[s] |-> mask_q[s] == '0)
    else $error("wz_jobq_hmask: free slot %0d has a wait mask", s);
  end

  // A staged job is loaded and takes its mask in the cycle of its fetch.
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_valid_i |-> (busy_i[set_slot_i] &&
                   !ready_i[set_slot_i]) || (fetch_valid_i && fetch_slot_i == set_slot_i))
  else $error("wz_jobq_hmask: mask set for a slot that is free or already validated");
`endif

endmodule
