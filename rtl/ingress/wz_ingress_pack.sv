// Cuts the job-aligned chunk stream into block-aligned output beats.
module wz_ingress_pack
  import wz_pkg::*;
  import wz_ingress_pkg::*;
(
    input  logic                     clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic        [SLOT_W-1:0] ctx_slot_o,
    // verilator lint_off UNUSEDSIGNAL
    // G, c_init and the descrambling flag belong to the policing side.
    input  wz_ing_ctx_t              ctx_i,
    // verilator lint_on UNUSEDSIGNAL
    input  wz_chunk_t                chunk_i,
    input  logic                     chunk_valid_i,
    output logic                     chunk_ready_o,
    input  logic                     credit_i,
    output wz_beat_t                 beat_o,
    output logic                     beat_valid_o
);

  localparam int unsigned LANE_W = $clog2(BEAT_LLRS);
  localparam int unsigned COUNT_W = LANE_W + 1;

  typedef logic [LLR_W-1:0] llr_t;
  typedef llr_t [BEAT_LLRS-1:0] lanes_t;
  typedef llr_t [2*BEAT_LLRS-1:0] window_t;

  // JOB AND BLOCK STATE
  logic                       loaded_q;
  logic     [     SLOT_W-1:0] slot_q;
  logic     [ RING_IDX_W-1:0] idx_q;
  logic     [       CB_W-1:0] blk_q;
  logic     [       CB_W-1:0] last_blk_q;
  logic     [       CB_W-1:0] n_e0_q;
  logic     [        E_W-1:0] e0_q;
  logic     [        E_W-1:0] e1_q;
  logic                       e0_short_q;  // e0 fits one beat
  logic                       e1_short_q;
  logic     [        E_W-1:0] e_cur_q;
  logic     [        E_W-1:0] rem_q;  // LLRs still to emit in the block
  logic                       rem_short_q;  // rem_q <= 16
  logic                       open_q;  // a beat of the block was emitted
  logic                       trunc_q;  // the block holds zero fill

  // CARRY
  llr_t     [  BEAT_LLRS-1:0] carry_q;
  logic                       carry_valid_q;
  logic                       carry_fill_q;
  logic     [     LANE_W-1:0] rho_q;  // first pending lane of the carry

  wz_beat_t                   beat_q;
  logic                       beat_valid_q;

  // HEAD OF THE CHUNK QUEUE
  llr_t     [  BEAT_LLRS-1:0] head;
  llr_t     [2*BEAT_LLRS-1:0] window;
  logic                       head_abort;
  logic                       head_fill;
  logic     [    COUNT_W-1:0] pending;
  logic     [    COUNT_W-1:0] need;
  logic     [    COUNT_W-1:0] head_used;
  logic                       in_progress;
  logic                       marker;
  logic                       use_head;
  logic                       go;
  logic                       blk_end;
  logic                       job_end;
  logic                       beat_fill;
  logic                       load;
  logic                       pop;
  logic     [       CB_W-1:0] blk_next;
  logic                       next_uses_e0;
  llr_t     [  BEAT_LLRS-1:0] lanes;
  logic     [       CB_W+1:0] head_c;
  logic     [       CB_W-1:0] head_n_e0;
  logic     [        E_W-1:0] head_e0;
  logic     [        E_W-1:0] head_e1;
  logic     [ RING_IDX_W-1:0] head_idx;

  // CONTEXT READ
  // The context arrives one cycle after its slot is driven. Until a chunk
  // of another job waits at the head, the slot after the last job is read
  // ahead, so the next job usually loads without a gap. Any other slot costs
  // one cycle at the load.
  logic     [     SLOT_W-1:0] ctx_slot_q;
  logic                       ctx_match;

  assign ctx_slot_o = (loaded_q || !chunk_valid_i) ? slot_q + 1'b1 : chunk_i.slot;
  assign ctx_match  = ctx_slot_q == chunk_i.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_slot_q <= '0;
    end else begin
      ctx_slot_q <= ctx_slot_o;
    end
  end

  assign head          = lanes_t'((chunk_i.kind == CHUNK_DATA) ? chunk_i.data : '0);
  assign window        = window_t'({head, carry_q});
  assign head_abort    = chunk_valid_i && (chunk_i.kind == CHUNK_ABORT);
  assign head_fill     = chunk_i.kind != CHUNK_DATA;
  assign pending       = carry_valid_q ? COUNT_W'(BEAT_LLRS) - COUNT_W'(rho_q) : '0;
  assign need          = rem_short_q ? rem_q[COUNT_W-1:0] : COUNT_W'(BEAT_LLRS);
  assign head_used     = need - pending;
  assign in_progress   = open_q || carry_valid_q;
  assign marker        = head_abort && !in_progress;
  assign use_head      = need > pending;
  assign go            = loaded_q && credit_i && (marker || !use_head || chunk_valid_i);
  assign blk_end       = marker || rem_short_q;
  assign job_end       = blk_end && (blk_q == last_blk_q);
  assign beat_fill     = (carry_valid_q && carry_fill_q) || (use_head && head_fill);
  assign load          = !loaded_q && chunk_valid_i && ctx_match;
  assign pop           = go && ((use_head && !head_abort) || (head_abort && job_end));
  assign chunk_ready_o = pop;
  assign blk_next      = blk_q + 1'b1;
  assign next_uses_e0  = blk_next < n_e0_q;
  assign head_c        = ctx_i.c;
  assign head_n_e0     = ctx_i.n_e0;
  assign head_e0       = ctx_i.e0;
  assign head_e1       = ctx_i.e1;
  assign head_idx      = ctx_i.idx;

  // ROTATOR
  always_comb begin
    for (int unsigned i = 0; i < BEAT_LLRS; i++) begin
      lanes[i] = carry_valid_q ? window[COUNT_W'(rho_q)+COUNT_W'(i)] : head[i];
      if (marker || (COUNT_W'(i) >= need)) begin
        lanes[i] = '0;
      end
    end
  end

  // BLOCK BOOKKEEPING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q    <= 1'b0;
      slot_q      <= '1;  // the first job goes to slot 0, which is read ahead
      idx_q       <= '0;
      blk_q       <= '0;
      last_blk_q  <= '0;
      n_e0_q      <= '0;
      e0_q        <= '0;
      e1_q        <= '0;
      e0_short_q  <= 1'b0;
      e1_short_q  <= 1'b0;
      e_cur_q     <= '0;
      rem_q       <= '0;
      rem_short_q <= 1'b0;
      open_q      <= 1'b0;
      trunc_q     <= 1'b0;
    end else if (load) begin
      loaded_q <= 1'b1;
      slot_q <= chunk_i.slot;
      idx_q <= head_idx;
      blk_q <= '0;
      last_blk_q <= CB_W'(head_c - 1'b1);
      n_e0_q <= head_n_e0;
      e0_q <= head_e0;
      e1_q <= head_e1;
      e0_short_q <= head_e0 <= E_W'(BEAT_LLRS);
      e1_short_q <= head_e1 <= E_W'(BEAT_LLRS);
      e_cur_q <= (head_n_e0 != '0) ? head_e0 : head_e1;
      rem_q <= (head_n_e0 != '0) ? head_e0 : head_e1;
      rem_short_q <= (head_n_e0 != '0) ? (head_e0 <= E_W'(BEAT_LLRS)) :
          (head_e1 <= E_W'(BEAT_LLRS));
      open_q <= 1'b0;
      trunc_q <= 1'b0;
    end else if (go) begin
      if (job_end) begin
        loaded_q <= 1'b0;
      end
      if (blk_end) begin
        blk_q       <= blk_next;
        e_cur_q     <= next_uses_e0 ? e0_q : e1_q;
        rem_q       <= next_uses_e0 ? e0_q : e1_q;
        rem_short_q <= next_uses_e0 ? e0_short_q : e1_short_q;
        open_q      <= 1'b0;
        trunc_q     <= 1'b0;
      end else begin
        rem_q       <= rem_q - E_W'(BEAT_LLRS);
        rem_short_q <= rem_q <= E_W'(2 * BEAT_LLRS);
        open_q      <= 1'b1;
        trunc_q     <= trunc_q || beat_fill;
      end
    end
  end

  // CARRY UPDATE
  // The abort chunk stands for zeros up to the end of the block in progress
  // and is never moved into the carry, so later blocks become markers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_valid_q <= 1'b0;
      carry_fill_q  <= 1'b0;
      rho_q         <= '0;
    end else if (go && !marker) begin
      if (use_head) begin
        carry_valid_q <= !head_abort && !job_end && (head_used != COUNT_W'(BEAT_LLRS));
        carry_fill_q  <= head_fill;
        rho_q         <= head_used[LANE_W-1:0];
      end else begin
        carry_valid_q <= !job_end && (pending != need);
        rho_q         <= rho_q + need[LANE_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (go && use_head && !head_abort) begin
      carry_q <= lanes_t'(chunk_i.data);
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_q       <= '0;
    end else begin
      beat_valid_q <= go;
      if (go) begin
        beat_q.tag.slot                 <= slot_q;
        beat_q.tag.idx                  <= idx_q;
        beat_q.tag.blk                  <= blk_q;
        beat_q.tag.last                 <= blk_q == last_blk_q;
        beat_q.data                     <= BEAT_W'(lanes);
        beat_q.count                    <= marker ? '0 : need;
        beat_q.first                    <= !open_q;
        beat_q.last                     <= blk_end;
        beat_q.info.tag.slot            <= slot_q;
        beat_q.info.tag.idx             <= idx_q;
        beat_q.info.tag.blk             <= blk_q;
        beat_q.info.tag.last            <= blk_q == last_blk_q;
        beat_q.info.e                   <= e_cur_q;
        beat_q.info.flags               <= '0;
        beat_q.info.flags[BF_ABORTED]   <= marker;
        beat_q.info.flags[BF_TRUNCATED] <= !marker && (trunc_q || beat_fill);
        beat_q.info.sat_cnt             <= '0;
        beat_q.info.mag_sum             <= '0;
      end
    end
  end

  assign beat_o       = beat_q;
  assign beat_valid_o = beat_valid_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) go |-> need != '0)
  else $error("wz_ingress_pack: empty block");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> chunk_valid_i)
  else $error("wz_ingress_pack: pop without a chunk");
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_q |-> beat_q.count <= 5'(BEAT_LLRS))
  else $error("wz_ingress_pack: count above a beat");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      go && !marker && blk_end |-> rem_q == E_W'(need))
  else $error("wz_ingress_pack: block end off its length");
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !carry_valid_q)
  else $error("wz_ingress_pack: carry left over from the previous job");
`endif

endmodule
