// Discards what is left of each cancelled stream up to and including its TLAST.
module wz_ingress_cancel
  import wz_pkg::*;
#(
    parameter int unsigned DEPTH = 2
) (
    input  logic                  clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                  open_i,
    input  logic [     TAG_W-1:0] open_tag_i,
    input  logic [    SLOT_W-1:0] open_slot_i,
    input  logic [RING_IDX_W-1:0] open_idx_i,
    input  logic                  open_begun_i,  // a beat of the stream was already taken
    input  logic                  tvalid_i,
    input  logic [     TAG_W-1:0] tuser_i,
    input  logic                  tlast_i,
    input  logic                  blocked_i,     // the overrun discard owns the head beat
    input  logic                  flush_i,       // a later stream took a beat
    output logic                  hit_o,         // head beat taken here
    output logic [    SLOT_W-1:0] hit_slot_o,
    output logic [RING_IDX_W-1:0] hit_idx_o,
    output logic                  hit_first_o    // first beat of its stream
);

  localparam int unsigned DEPTH_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic                  valid;
    logic [TAG_W-1:0]      tag;
    logic [SLOT_W-1:0]     slot;
    logic [RING_IDX_W-1:0] idx;
    logic                  begun;
  } entry_t;

  if (DEPTH < 2) begin : g_depth_check
    $error("wz_ingress_cancel: two streams can be cancelled at once, DEPTH must be 2 or more");
  end

  // Entry 0 is the oldest. Streams arrive in request order, so the oldest
  // entry with the head beat's tag owns it.
  entry_t [DEPTH-1:0] entry_q;
  entry_t [DEPTH-1:0] entry_d;
  logic   [DEPTH-1:0] match;
  logic   [DEPTH-1:0] owner;
  logic               ends;

  always_comb begin
    logic found;
    found = 1'b0;
    owner = '0;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      match[e] = entry_q[e].valid && (entry_q[e].tag == tuser_i);
      if (match[e] && !found) begin
        owner[e] = 1'b1;
        found    = 1'b1;
      end
    end
  end

  assign hit_o = tvalid_i && !blocked_i && (match != '0);
  assign ends  = hit_o && tlast_i;

  always_comb begin
    hit_slot_o  = '0;
    hit_idx_o   = '0;
    hit_first_o = 1'b0;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      if (owner[e]) begin
        hit_slot_o  = entry_q[e].slot;
        hit_idx_o   = entry_q[e].idx;
        hit_first_o = !entry_q[e].begun;
      end
    end
  end

  // ENTRY LIST
  // Ended entries drop out and the rest move up. A stream opened while the
  // list is full pushes out the oldest, whose late beats then fall to the
  // tag history, because only a source that ignores the TLAST rule fills it.
  always_comb begin
    logic [DEPTH_W-1:0] kept;
    entry_d = '0;
    kept    = '0;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      if (entry_q[e].valid && !flush_i && !(owner[e] && ends)) begin
        entry_d[kept] = entry_q[e];
        if (owner[e] && hit_o) begin
          entry_d[kept].begun = 1'b1;
        end
        kept = kept + 1'b1;
      end
    end
    if (open_i) begin
      if (kept == DEPTH_W'(DEPTH)) begin
        for (int unsigned e = 0; e + 1 < DEPTH; e++) begin
          entry_d[e] = entry_d[e+1];
        end
        kept = kept - 1'b1;
      end
      entry_d[kept] = '{
          valid: 1'b1,
          tag: open_tag_i,
          slot: open_slot_i,
          idx: open_idx_i,
          begun: open_begun_i
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  for (genvar e = 1; e < DEPTH; e++) begin : g_packed
    assert property (@(posedge clk_i) disable iff (!rst_ni) entry_q[e].valid |-> entry_q[e-1].valid)
    else $error("wz_ingress_cancel: gap in the entry list");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_o |-> $onehot(owner))
  else $error("wz_ingress_cancel: beat taken without a single owner");
  logic                  ended_q;
  logic [RING_IDX_W-1:0] ended_idx_q;
  logic                  ended_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q     <= 1'b0;
      ended_idx_q <= '0;
    end else begin
      ended_q     <= ends;
      ended_idx_q <= hit_idx_o;
    end
  end

  always_comb begin
    ended_held = 1'b0;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      if (entry_q[e].valid && (entry_q[e].idx == ended_idx_q)) begin
        ended_held = 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) ended_q |-> !ended_held)
  else $error("wz_ingress_cancel: stream still discarded after its TLAST");
`endif

endmodule
