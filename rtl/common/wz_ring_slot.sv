// One slot of a descriptor ring queue, with its lifecycle and the table writes from fetch to completion.
module wz_ring_slot
  import wz_pkg::*;
  import wz_ring_pkg::*;
#(
    parameter type desc_t = logic,  // descriptor fields of the queue
    parameter type info_t = logic,  // validation result kept with the job
    parameter type res_t = logic,  // result of the job from the path
    parameter bit ISSUE = 1'b1,  // jobs are handed on in ring order and report done
    parameter bit KEEP_FLAGS = 1'b0  // abort and closing stay set until the next fetch
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                   fetch_i,      // the slot takes the job at fetch_idx_i
    input logic  [RING_IDX_W-1:0] fetch_idx_i,
    input logic                   beat_i,       // descriptor beat for the slot
    input desc_t                  beat_desc_i,  // descriptor with the fields of the beat replaced

    input logic info_i,  // validation result for the slot
    input info_t info_data_i,
    input logic val_write_i,  // validation of the slot ends
    input logic [$bits(status_e)-1:0] val_status_i,
    input logic issue_i,  // job handed to the path
    input logic res_i,  // result of the path, the done report with ISSUE
    input res_t res_data_i,
    input logic abort_i,
    input logic close_i,  // completion write started
    input logic free_i,  // completion written with OKAY

    output wz_ring_state_t state_o,
    output desc_t          desc_o,
    output info_t          info_o,
    output res_t           res_o
);

  wz_ring_state_t state_q;
  desc_t desc_q;
  info_t info_q;
  res_t res_q;

  // SLOT WRITES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      desc_q  <= '0;
      info_q  <= '0;
      res_q   <= '0;
    end else begin
      // fetch
      if (fetch_i) begin
        state_q <= '0;
        state_q.busy <= 1'b1;
        state_q.idx <= fetch_idx_i;
        state_q.status <= ST_OK;
        desc_q <= '0;
        info_q <= '0;
        res_q <= '0;
      end

      // descriptor and validation
      if (beat_i) begin
        desc_q <= beat_desc_i;
      end
      if (info_i) begin
        info_q <= info_data_i;
      end
      if (val_write_i) begin
        state_q.ready <= 1'b1;
        state_q.accepted <= (val_status_i == ST_OK);
        state_q.status <= val_status_i;
      end

      // path, abort and completion
      if (ISSUE && issue_i) begin
        state_q.issued <= 1'b1;
      end
      if (res_i) begin
        res_q <= res_data_i;
        if (ISSUE) begin
          state_q.done <= 1'b1;
        end
      end
      if (abort_i) begin
        state_q.aborted <= 1'b1;
      end
      if (close_i) begin
        state_q.closing <= 1'b1;
      end
      if (free_i) begin
        state_q.busy <= 1'b0;
        state_q.ready <= 1'b0;
        state_q.accepted <= 1'b0;
        state_q.issued <= 1'b0;
        state_q.done <= 1'b0;
        if (!KEEP_FLAGS) begin
          state_q.aborted <= 1'b0;
          state_q.closing <= 1'b0;
        end
      end
    end
  end

  assign state_o = state_q;
  assign desc_o  = desc_q;
  assign info_o  = info_q;
  assign res_o   = res_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q.ready |-> state_q.busy)
  else $error("wz_ring_slot: slot validated without a job");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q.accepted |-> state_q.ready && state_q.status == ST_OK)
  else $error("wz_ring_slot: slot accepted without an OK validation");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!state_q.done || state_q.issued) && (!state_q.issued || state_q.accepted))
  else $error("wz_ring_slot: job issued or done out of its lifecycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !state_q.busy |->
                   !state_q.ready && !state_q.accepted && !state_q.issued && !state_q.done)
  else $error("wz_ring_slot: free slot still validated, issued or done");
  if (!KEEP_FLAGS) begin : g_free_flags
    assert property (@(posedge clk_i) disable iff (!rst_ni) !state_q.busy |->
                     !state_q.aborted && !state_q.closing)
    else $error("wz_ring_slot: free slot still aborted or closing");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_i |-> !state_q.busy)
  else $error("wz_ring_slot: job fetched into a busy slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (beat_i || info_i || val_write_i || issue_i || res_i || abort_i || close_i || free_i) |->
                   state_q.busy || fetch_i)
  else $error("wz_ring_slot: write to a free slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) val_write_i |-> !state_q.ready)
  else $error("wz_ring_slot: slot validated twice");
`endif

endmodule
