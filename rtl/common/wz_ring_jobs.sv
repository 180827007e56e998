// Cross-slot rules of a descriptor ring queue: tag compares, issue order and the completion gate.
module wz_ring_jobs
  import wz_pkg::*;
  import wz_ring_pkg::*;
#(
    parameter int unsigned SLOTS = 4,
    parameter bit ISSUE = 1'b1,  // jobs are handed on in ring order and report done
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input wz_ring_state_t [SLOTS-1:0] state_i,
    input logic [SLOTS-1:0][TAG_W-1:0] tags_i,
    input logic [SLOTS-1:0] stored_i,  // descriptor fully received
    input logic [SLOTS-1:0] desc_err_i,  // a beat of the descriptor failed
    output logic [SLOTS-1:0] busy_o,
    output logic [SLOT_IDX_W:0] busy_count_o,

    input  logic [SLOT_IDX_W-1:0] val_slot_i,
    output logic                  dup_tag_o,   // an older validated job has the tag of val_slot_i

    input  logic                  abort_valid_i,
    input  logic [     TAG_W-1:0] abort_tag_i,
    output logic [     SLOTS-1:0] abort_o,
    output logic                  abort_found_o,
    input  logic                  close_valid_i,  // completion write started
    input  logic [SLOT_IDX_W-1:0] close_slot_i,
    output logic [     SLOTS-1:0] close_o,
    input  logic                  free_valid_i,   // completion written with OKAY
    input  logic [SLOT_IDX_W-1:0] free_slot_i,
    output logic [     SLOTS-1:0] free_o,

    // verilator lint_off UNUSEDSIGNAL
    // A queue without ISSUE leaves the issue, done and gate inputs unread.
    output logic                  issue_valid_o,
    input  logic                  issue_ready_i,
    output logic [SLOT_IDX_W-1:0] issue_slot_o,
    output logic [RING_IDX_W-1:0] issue_idx_o,
    output logic [     SLOTS-1:0] issue_o,
    input  logic                  done_valid_i,
    input  logic [SLOT_IDX_W-1:0] done_slot_i,
    output logic                  done_ready_o,
    output logic [     SLOTS-1:0] done_o,

    input  logic [RING_IDX_W-1:0] cmpl_idx_i,   // CMPL_HEAD
    input  logic                  halted_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                  cmpl_ready_o  // the job at cmpl_idx_i may complete
);

  // BUSY SLOTS
  always_comb begin
    busy_count_o = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      busy_o[s] = state_i[s].busy;
      busy_count_o = busy_count_o + (SLOT_IDX_W + 1)'(state_i[s].busy);
    end
  end

  // TAG COMPARES
  // Validation runs in ring order, so the busy, validated slots other than
  // val_slot_i hold exactly the older jobs.
  logic [SLOTS-1:0] tag_match;
  logic [SLOTS-1:0] closing_now;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      close_o[s] = close_valid_i && close_slot_i == SLOT_IDX_W'(s);
      free_o[s] = free_valid_i && free_slot_i == SLOT_IDX_W'(s);
      closing_now[s] = state_i[s].closing || close_o[s];
      tag_match[s] = state_i[s].busy && state_i[s].ready && !desc_err_i[s] &&
          (tags_i[s] == tags_i[val_slot_i]) && (SLOT_IDX_W'(s) != val_slot_i);
      abort_o[s] = abort_valid_i && state_i[s].busy && stored_i[s] && !desc_err_i[s] &&
          (tags_i[s] == abort_tag_i) && !closing_now[s];
    end
  end

  assign dup_tag_o = |tag_match;
  assign abort_found_o = |abort_o;

  if (ISSUE) begin : g_issue
    // ISSUE
    // A rejected job is stepped over, an accepted one waits for the path.
    logic [RING_IDX_W-1:0] issue_idx_q;
    logic [SLOT_IDX_W-1:0] issue_slot;
    logic issue_here;
    logic issue_skip;
    logic issue_fire;
    logic active_q;  // low in reset and its first cycle, holds done_ready_o low

    assign issue_slot = issue_idx_q[SLOT_IDX_W-1:0];
    assign issue_here = state_i[issue_slot].busy && state_i[issue_slot].ready &&
        (state_i[issue_slot].idx == issue_idx_q);
    assign issue_skip = issue_here && !state_i[issue_slot].accepted;
    assign issue_valid_o = issue_here && state_i[issue_slot].accepted;
    assign issue_fire = issue_valid_o && issue_ready_i;
    assign issue_slot_o = issue_slot;
    assign issue_idx_o = issue_idx_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issue_idx_q <= '0;
      end else if (issue_skip || issue_fire) begin
        issue_idx_q <= issue_idx_q + 1'b1;
      end
    end

    // DONE REPORTS
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q <= 1'b0;
      end else begin
        active_q <= 1'b1;
      end
    end

    assign done_ready_o = active_q;

    always_comb begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        issue_o[s] = issue_fire && issue_slot == SLOT_IDX_W'(s);
        done_o[s]  = done_valid_i && done_ready_o && done_slot_i == SLOT_IDX_W'(s);
      end
    end

    // COMPLETION GATE
    // verilator lint_off UNUSEDSIGNAL
    // The gate reads the flags and the index of the oldest slot.
    wz_ring_state_t head;
    // verilator lint_on UNUSEDSIGNAL

    assign head = state_i[cmpl_idx_i[SLOT_IDX_W-1:0]];
    assign cmpl_ready_o = head.busy && head.ready && (head.idx == cmpl_idx_i) && !head.closing &&
        (!head.accepted || head.done) && !halted_i;

`ifndef SYNTHESIS
    // ASSERTIONS
    logic [SLOTS-1:0] older_pending;
    logic [SLOTS-1:0][RING_IDX_W-1:0] idx_distance;  // ring index minus that of the done job

    always_comb begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        idx_distance[s] = state_i[s].idx - state_i[done_slot_i].idx;
        older_pending[s] = state_i[s].issued && !state_i[s].done &&
            idx_distance[s][RING_IDX_W-1];
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_o && !issue_ready_i |=>
                     issue_valid_o && $stable(
        issue_slot_o
    ) && $stable(
        issue_idx_o
    ))
    else $error("wz_ring_jobs: job dropped or changed while stalled");
    assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_o |->
                     state_i[issue_slot].accepted && !state_i[issue_slot].issued)
    else $error("wz_ring_jobs: job handed on twice or without acceptance");
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i |->
                     state_i[done_slot_i].busy && state_i[done_slot_i].accepted &&
                     state_i[done_slot_i].issued && !state_i[done_slot_i].done)
    else $error("wz_ring_jobs: done report for a job that is not in the path");
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i |-> older_pending == '0)
    else $error("wz_ring_jobs: done report out of ring order");
    assert property (@(posedge clk_i) disable iff (!rst_ni) close_valid_i |->
                     state_i[close_slot_i].idx == cmpl_idx_i && !state_i[close_slot_i].closing &&
                     !halted_i && (!state_i[close_slot_i].accepted || state_i[close_slot_i].done))
    else $error("wz_ring_jobs: completion out of ring order, repeated or before the done report");
    assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_i |-> state_i[free_slot_i].closing)
    else $error("wz_ring_jobs: completion for a job that is not closing");
    assert property (@(posedge clk_i) !rst_ni |-> !issue_valid_o && !done_ready_o)
    else $error("wz_ring_jobs: handshake output high in reset");
`endif
  end else begin : g_no_issue
    assign issue_valid_o = 1'b0;
    assign issue_slot_o = '0;
    assign issue_idx_o = '0;
    assign issue_o = '0;
    assign done_ready_o = 1'b0;
    assign done_o = '0;
    assign cmpl_ready_o = 1'b0;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) ISSUE || (!issue_valid_o && issue_o == '0 &&
                   !done_ready_o && done_o == '0 && !cmpl_ready_o))
  else $error("wz_ring_jobs: a queue without ISSUE issued a job or took a done report");
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_valid_i |-> state_i[close_slot_i].ready)
  else $error("wz_ring_jobs: completion start for a slot without a validated job");
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_i |->
                   state_i[free_slot_i].busy && state_i[free_slot_i].ready)
  else $error("wz_ring_jobs: completion for a slot without a validated job");
`endif

endmodule
