// Registered view of the job table as seen from the current job of the stream.
module wz_ingress_snap
  import wz_pkg::*;
(
    input  logic                            clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                            rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Only the fields that decide which job owns a beat are read here.
    input  wz_slot_state_t                  slots_i,
    // verilator lint_on UNUSEDSIGNAL
    input  wz_slot_tags_t                   tags_i,
    input  logic           [RING_IDX_W-1:0] seq_i,
    input  logic                            advance_i,      // the current job closes or is skipped
    output logic                            stale_o,
    output logic                            ready_o,        // job seq is in the table and validated
    output logic           [ NUM_SLOTS-1:0] later_o,        // job seq + k may claim a beat
    output wz_slot_tags_t                   tag_o,          // tag of job seq + k
    output logic                            unvalidated_o,
    output logic                            vanished_o,     // job seq was fetched
    output logic                            present_o,      // the slot of seq holds job seq
    output logic                            cur_present_o,  // the same, unregistered
    output wz_slot_tags_t                   held_tag_o,
    output logic           [ NUM_SLOTS-1:0] held_tagged_o
);

  typedef logic [RING_IDX_W-1:0] seq_t;

  // A slot holds job seq + k when its lap bit equals bit SLOT_W of seq + k.
  logic          [NUM_SLOTS-1:0] ready_d;  // job seq + k is in the table and validated
  logic          [NUM_SLOTS-1:0] later_d;
  wz_slot_tags_t                 tag_d;
  logic                          unvalidated_d;
  logic                          vanished_d;
  logic          [NUM_SLOTS-1:0] held_d;  // slot holds job seq + k
  logic          [NUM_SLOTS-1:0] streams;  // the job of the slot takes beats

  // In deadline mode a job takes beats only once its stream was requested.
  assign streams = slots_i.takes_beats & (slots_i.requested | {NUM_SLOTS{!slots_i.deadline_mode}});

  always_comb begin
    logic [SLOT_W-1:0] slot;
    seq_t              target;
    seq_t              ahead;
    logic              chain;
    chain         = 1'b1;
    unvalidated_d = 1'b0;
    vanished_d    = 1'b0;
    ahead         = slots_i.head - seq_i;
    for (int unsigned k = 0; k < NUM_SLOTS; k++) begin
      target = seq_i + seq_t'(k);
      slot = target[SLOT_W-1:0];
      ready_d[k] = slots_i.busy[slot] && slots_i.ready[slot] &&
          (slots_i.lap[slot] == target[SLOT_W]);
      tag_d[k] = tags_i[slot];
      if (k != 0) begin
        chain = chain && ready_d[k];
      end
      later_d[k] = (k != 0) && chain && streams[slot];
    end
    // A rejected job can complete before its stream closes. Job seq has left
    // the table when it was fetched (the fetch index is past it) and its slot
    // no longer holds it, and it is then skipped. A run of departed jobs can
    // be longer than the eight slots, so the full index is compared.
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      logic [SLOT_W-1:0] offset;
      if (slots_i.busy[s] && !slots_i.ready[s]) begin
        unvalidated_d = 1'b1;
      end
      // Slot s holds job seq + offset as its newest job while the fetch index lies past that
      // job by at most eight.
      offset = SLOT_W'(s) - seq_i[SLOT_W-1:0];
      held_d[s] = slots_i.busy[s] && (ahead > seq_t'(offset)) &&
          (ahead <= seq_t'(offset) + seq_t'(NUM_SLOTS));
    end
    vanished_d = (ahead != '0) && !ahead[RING_IDX_W-1];
  end

  assign cur_present_o = slots_i.busy[seq_i[SLOT_W-1:0]] &&
      (slots_i.lap[seq_i[SLOT_W-1:0]] == seq_i[SLOT_W]);

  // SNAPSHOT REGISTERS
  // Every field is one cycle stale after seq moves, so stale_o holds off the
  // job state machine for that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_o       <= 1'b1;
      ready_o       <= 1'b0;
      later_o       <= '0;
      tag_o         <= '0;
      unvalidated_o <= 1'b0;
      vanished_o    <= 1'b0;
      present_o     <= 1'b0;
      held_tag_o    <= '0;
      held_tagged_o <= '0;
    end else begin
      stale_o       <= advance_i;
      ready_o       <= ready_d[0];
      later_o       <= later_d;
      tag_o         <= tag_d;
      unvalidated_o <= unvalidated_d;
      vanished_o    <= vanished_d;
      present_o     <= cur_present_o;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (held_d[s]) begin
          held_tag_o[s]    <= tags_i[s];
          held_tagged_o[s] <= streams[s];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o |-> vanished_o)
  else $error("wz_ingress_snap: job in the table ahead of the fetch index");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !slots_i.deadline_mode |-> streams == slots_i.takes_beats)
  else $error("wz_ingress_snap: in-order mode changed the beat-taking slots");
`endif

endmodule
