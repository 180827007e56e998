// Deadline scheduler: job sequence, choice of the staged head for the next slot, late scan and LLR requests.
module wz_jobq_sched
  import wz_pkg::*;
  import wz_jobq_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    parameter type llr_cmd_req_t = wz_pkg::llr_cmd_req_t,
    parameter type llr_cmd_rsp_t = wz_pkg::llr_cmd_rsp_t,
    parameter int unsigned SLOTS = NUM_SLOTS,
    localparam int unsigned CELLS = CFG.cells,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic deadline_i,
    input logic [TIME_W-1:0] time_i,

    // job sequence, advanced by the in-order fetch or by a move
    input  logic                  inorder_fetch_i,
    input  logic [RING_IDX_W-1:0] inorder_ring_idx_i,
    output logic [RING_IDX_W-1:0] seq_o,

    // staged heads and the move into the table
    input  wz_stage_t [ CELLS-1:0] head_i,
    input  logic                   move_abort_i,  // a software abort finds the moving head
    output logic                   move_o,
    output logic      [CELL_W-1:0] move_cell_o,
    output logic                   load_abort_o,  // the job enters the table aborted

    // table
    input  logic          [NUM_SLOTS-1:0] busy_i,
    input  logic          [NUM_SLOTS-1:0] abort_i,
    input  logic          [NUM_SLOTS-1:0] closing_i,
    input  logic          [NUM_SLOTS-1:0] sw_abort_i,    // software abort of the slot in this cycle
    input  wz_slot_tags_t                 tags_i,
    input  logic                          done_valid_i,  // completion written with OKAY
    input  logic          [   SLOT_W-1:0] done_slot_i,
    output logic          [NUM_SLOTS-1:0] late_abort_o,

    // per-slot state of deadline mode
    output logic [NUM_SLOTS-1:0]                 requested_o,
    output logic [NUM_SLOTS-1:0]                 cancelled_o,
    output logic [NUM_SLOTS-1:0]                 dl_abort_o,
    output logic [NUM_SLOTS-1:0][    CELL_W-1:0] cell_id_o,
    output logic [NUM_SLOTS-1:0][RING_IDX_W-1:0] ring_idx_o,

    input wz_ing_stream_t stream_i,
    input logic           stream_valid_i,

    output llr_cmd_req_t llr_req_o,
    input  llr_cmd_rsp_t llr_rsp_i
);

  typedef logic [SLOTS-1:0] slot_vec_t;

  logic [RING_IDX_W-1:0] seq_q;
  logic [SLOT_IDX_W-1:0] next_slot;

  assign next_slot = seq_q[SLOT_IDX_W-1:0];
  assign seq_o = seq_q;

  // PER-SLOT STATE
  slot_vec_t requested_q;
  slot_vec_t sent_q;  // the request has left on m_llr_req
  slot_vec_t cancelled_q;
  slot_vec_t ended_q;  // TLAST of the stream accepted
  slot_vec_t dl_abort_q;
  slot_vec_t dl_valid_q;
  logic [SLOTS-1:0][TIME_W-1:0] deadline_q;
  logic [SLOTS-1:0][CELL_W-1:0] cell_q;
  logic [SLOTS-1:0][RING_IDX_W-1:0] ring_idx_q;

  // WAITING REQUEST
  // A request counts as waiting from the move of its job until its stream begins, its job
  // is aborted or it leaves the table.
  logic waiting_q;
  logic [SLOT_IDX_W-1:0] waiting_slot_q;
  logic request_pending_q;  // a request not yet on m_llr_req
  logic blocked;

  assign blocked = waiting_q || request_pending_q;

  // HEAD CHOICE
  // Heads that need no stream come first. The others compare their keys by signed
  // differences, and equal keys go round robin from the cell after the last compare winner.
  // The pointer resets to the last cell, so cell 0 is first after reset.
  logic [CELLS-1:0] no_stream;
  logic [CELLS-1:0] candidate;
  logic [CELLS-1:0][CELL_W-1:0] rank;
  logic [CELLS-1:0][CELLS-1:0] first;  // first[i][j]: head i goes before head j
  logic [CELLS-1:0] winner;
  logic [CELL_W-1:0] last_move_q;
  logic [CELL_W-1:0] pick_q;
  logic pick_valid_q;

  always_comb begin
    for (int unsigned i = 0; i < CELLS; i++) begin
      int unsigned distance;
      no_stream[i] = (head_i[i].status != ST_OK) || head_i[i].late || head_i[i].aborted;
      candidate[i] = head_i[i].ready && (no_stream[i] || !blocked);
      distance = (i + CELLS - 1 - 32'(last_move_q));
      if (distance >= CELLS) distance = distance - CELLS;
      rank[i] = CELL_W'(distance);
    end
    for (int unsigned i = 0; i < CELLS; i++) begin
      for (int unsigned j = 0; j < CELLS; j++) begin
        logic [TIME_W-1:0] difference;
        difference = head_i[i].key - head_i[j].key;
        if (no_stream[i] != no_stream[j]) first[i][j] = no_stream[i];
        else if (no_stream[i] || difference == '0) first[i][j] = rank[i] < rank[j];
        else first[i][j] = difference[TIME_W-1];
      end
    end
    for (int unsigned i = 0; i < CELLS; i++) begin
      winner[i] = candidate[i];
      for (int unsigned j = 0; j < CELLS; j++) begin
        if (j != i && candidate[j] && !first[i][j]) winner[i] = 1'b0;
      end
    end
  end

  // MOVE
  // The choice is registered and dropped in the cycle after a move, because the moved cell
  // then has a new head. A move also waits for the same choice in two cycles, because the
  // table compares the HARQ page of the chosen job one cycle ahead of its load.
  // verilator lint_off UNUSEDSIGNAL
  // The table takes the chosen job itself, the scheduler reads its state.
  wz_stage_t chosen;
  // verilator lint_on UNUSEDSIGNAL
  logic chosen_ok;
  logic chosen_no_stream;

  assign chosen = head_i[pick_q];
  assign chosen_no_stream = no_stream[pick_q];
  assign chosen_ok = chosen.ready && (chosen_no_stream || !blocked);
  logic [CELL_W-1:0] prev_pick_q;
  logic prev_valid_q;

  assign move_o = deadline_i && pick_valid_q && prev_valid_q && (prev_pick_q == pick_q) &&
      chosen_ok && !busy_i[next_slot];
  assign move_cell_o = pick_q;
  assign load_abort_o = chosen.late || chosen.aborted || move_abort_i;

  logic request_now;
  logic late_entry;

  assign late_entry  = chosen.late && !chosen.aborted && !move_abort_i;
  assign request_now = move_o && !chosen_no_stream && !move_abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
      pick_valid_q <= 1'b0;
      prev_pick_q <= '0;
      prev_valid_q <= 1'b0;
      last_move_q <= CELL_W'(CELLS - 1);
      seq_q <= '0;
    end else begin
      prev_pick_q  <= pick_q;
      prev_valid_q <= pick_valid_q && !move_o;
      pick_valid_q <= 1'b0;
      for (int unsigned i = 0; i < CELLS; i++) begin
        if (winner[i]) begin
          pick_q <= CELL_W'(i);
          pick_valid_q <= !move_o;
        end
      end
      if (move_o && !chosen_no_stream) begin
        last_move_q <= pick_q;
      end
      if (move_o || inorder_fetch_i) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  // LATE SCAN
  // One slot per cycle is compared with TIME. A software abort of the slot in the same
  // cycle wins and keeps the aborted status.
  logic [SLOT_IDX_W-1:0] scan_q;
  logic [TIME_W-1:0] overdue;
  logic scan_late;

  assign overdue = time_i - deadline_q[scan_q];
  assign scan_late = deadline_i && busy_i[scan_q] && dl_valid_q[scan_q] && !abort_i[scan_q] &&
      !closing_i[scan_q] && !overdue[TIME_W-1];

  always_comb begin
    late_abort_o = '0;
    late_abort_o[scan_q] = scan_late;
  end

  // CANCELS
  slot_vec_t cancel_need;
  logic cancel_any;
  logic [SLOT_IDX_W-1:0] cancel_slot;

  always_comb begin
    cancel_any  = 1'b0;
    cancel_slot = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      cancel_need[s] = busy_i[s] && sent_q[s] && !cancelled_q[s] && !ended_q[s] && abort_i[s];
    end
    for (int unsigned s = SLOTS; s > 0; s--) begin
      if (cancel_need[s-1]) begin
        cancel_any  = 1'b1;
        cancel_slot = SLOT_IDX_W'(s - 1);
      end
    end
  end

  // LLR REQUEST PORT
  // One word is held until TREADY. A cancel goes ahead of a pending request, which is
  // always for a newer job than any cancel.
  llr_cmd_req_t out_q;
  logic [SLOT_IDX_W-1:0] request_slot_q;
  logic out_free;
  logic send_cancel;
  logic send_request;

  assign out_free = !out_q.tvalid || llr_rsp_i.tready;
  assign send_cancel = out_free && cancel_any;
  assign send_request = out_free && !cancel_any && request_pending_q;
  assign llr_req_o = out_q;

  // STATE UPDATE
  logic stream_first;
  logic stream_last;

  assign stream_first = stream_valid_i && stream_i.first;
  assign stream_last  = stream_valid_i && stream_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q <= '0;
      sent_q <= '0;
      cancelled_q <= '0;
      ended_q <= '0;
      dl_abort_q <= '0;
      dl_valid_q <= '0;
      deadline_q <= '0;
      cell_q <= '0;
      ring_idx_q <= '0;
      waiting_q <= 1'b0;
      waiting_slot_q <= '0;
      request_pending_q <= 1'b0;
      request_slot_q <= '0;
      out_q <= '0;
      scan_q <= '0;
    end else begin
      scan_q <= scan_q + 1'b1;

      // slot taken
      if (inorder_fetch_i) begin
        requested_q[next_slot] <= 1'b0;
        sent_q[next_slot] <= 1'b0;
        cancelled_q[next_slot] <= 1'b0;
        dl_abort_q[next_slot] <= 1'b0;
        dl_valid_q[next_slot] <= 1'b0;
        cell_q[next_slot] <= '0;
        ring_idx_q[next_slot] <= inorder_ring_idx_i;
      end
      if (move_o) begin
        requested_q[next_slot] <= request_now;
        sent_q[next_slot] <= 1'b0;
        cancelled_q[next_slot] <= 1'b0;
        ended_q[next_slot] <= 1'b0;
        dl_abort_q[next_slot] <= late_entry;
        dl_valid_q[next_slot] <= chosen.desc.deadline_valid && chosen.status == ST_OK;
        deadline_q[next_slot] <= chosen.desc.deadline;
        cell_q[next_slot] <= chosen.cell_id;
        ring_idx_q[next_slot] <= chosen.ring_idx;
      end

      // stream progress and aborts
      if (stream_last) begin
        ended_q[stream_i.slot[SLOT_IDX_W-1:0]] <= 1'b1;
      end
      if (scan_late && !sw_abort_i[scan_q]) begin
        dl_abort_q[scan_q] <= 1'b1;
      end
      if (done_valid_i) begin
        requested_q[done_slot_i[SLOT_IDX_W-1:0]] <= 1'b0;
        dl_abort_q[done_slot_i[SLOT_IDX_W-1:0]]  <= 1'b0;
        dl_valid_q[done_slot_i[SLOT_IDX_W-1:0]]  <= 1'b0;
      end

      // waiting request
      if (request_now) begin
        waiting_q <= 1'b1;
        waiting_slot_q <= next_slot;
        request_pending_q <= 1'b1;
        request_slot_q <= next_slot;
      end else if (waiting_q && ((stream_first && stream_i.slot[SLOT_IDX_W-1:0] == waiting_slot_q) ||
                                 abort_i[waiting_slot_q] || !busy_i[waiting_slot_q])) begin
        waiting_q <= 1'b0;
      end

      // m_llr_req
      if (out_free) begin
        out_q.tvalid <= 1'b0;
      end
      if (send_cancel) begin
        out_q.tvalid <= 1'b1;
        out_q.tuser <= 1'b1;
        out_q.tdata <= tags_i[cancel_slot];
        out_q.tdest <= cell_q[cancel_slot];
        cancelled_q[cancel_slot] <= 1'b1;
      end else if (send_request) begin
        out_q.tvalid <= 1'b1;
        out_q.tuser <= 1'b0;
        out_q.tdata <= tags_i[request_slot_q];
        out_q.tdest <= cell_q[request_slot_q];
        sent_q[request_slot_q] <= 1'b1;
        request_pending_q <= 1'b0;
      end
    end
  end

  // OUTPUTS
  always_comb begin
    requested_o = '0;
    cancelled_o = '0;
    dl_abort_o  = '0;
    cell_id_o   = '0;
    ring_idx_o  = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      requested_o[s] = requested_q[s];
      cancelled_o[s] = cancelled_q[s];
      dl_abort_o[s]  = dl_abort_q[s];
      cell_id_o[s]   = cell_q[s];
      ring_idx_o[s]  = ring_idx_q[s];
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) llr_req_o.tvalid && !llr_rsp_i.tready |=>
                   llr_req_o.tvalid && $stable(
      llr_req_o
  ))
  else $error("wz_jobq_sched: m_llr_req word dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !deadline_i |-> !move_o && !llr_req_o.tvalid)
  else $error("wz_jobq_sched: move or LLR request in in-order mode");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(move_o && inorder_fetch_i))
  else $error("wz_jobq_sched: a slot taken by a move and a fetch at once");
  assert property (@(posedge clk_i) disable iff (!rst_ni) move_o |-> !busy_i[next_slot])
  else $error("wz_jobq_sched: move into a busy slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_now |-> !waiting_q && !request_pending_q)
  else $error("wz_jobq_sched: a second requested job waiting for its stream");
  assert property (@(posedge clk_i) disable iff (!rst_ni) move_o |=> !move_o)
  else $error("wz_jobq_sched: moves in consecutive cycles");

  // A head moves within 4 cycles while one is eligible and the next slot is free.
  localparam int unsigned SUCCESSION = 4;

  int unsigned stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stall_q <= 0;
    else if (deadline_i && |candidate && !busy_i[next_slot] && !move_o) stall_q <= stall_q + 1;
    else stall_q <= 0;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) stall_q < SUCCESSION)
  else
    $error("wz_jobq_sched: no move for %0d cycles with an eligible head and a free slot", stall_q);

  // Every move takes the head of its cell, which is the oldest staged job of that cell, so
  // the jobs of one cell take slots in ring order.
  logic [CELLS-1:0][RING_IDX_W-1:0] moved_idx_q;
  logic [CELLS-1:0] moved_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_idx_q <= '0;
      moved_any_q <= '0;
    end else if (!deadline_i) begin
      moved_any_q <= '0;
    end else if (move_o) begin
      moved_idx_q[pick_q] <= chosen.ring_idx;
      moved_any_q[pick_q] <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) move_o && moved_any_q[pick_q] |->
                   chosen.ring_idx == moved_idx_q[pick_q] + 1'b1)
  else
    $error(
        "wz_jobq_sched: cell %0d moves ring index %0d after %0d",
        pick_q,
        chosen.ring_idx,
        moved_idx_q[pick_q]
    );
  assert property (@(posedge clk_i) disable iff (!rst_ni) move_o |-> chosen.cell_id == pick_q)
  else $error("wz_jobq_sched: head of cell %0d moved for cell %0d", chosen.cell_id, pick_q);
`endif

endmodule
