  // LLR SOURCE AND INGRESS
  // Streams follow the requests on m_llr_req. The table hands the scheduler the slot
  // number as the tag, so a request names its slot.
  slot_idx_t [SLOTS-1:0] stream_slot_q;
  logic [SLOT_IDX_W:0] stream_count_q;
  logic stream_begun_q;
  logic request_fire;
  logic stream_first;
  logic stream_last;
  logic [NUM_SLOTS-1:0] streaming;  // request taken, TLAST not yet

  always_comb begin
    slot_tags = '0;
    for (int unsigned s = 0; s < SLOTS; s++) slot_tags[s] = TAG_W'(s);
  end

  assign llr_rsp.tready = llr_ready_i;
  assign request_fire = llr_req.tvalid && llr_ready_i && !llr_req.tuser;
  assign stream_first = stream_first_i && stream_count_q != '0 && !stream_begun_q;
  assign stream_last = stream_last_i && stream_count_q != '0 && (stream_begun_q || stream_first);
  assign stream_valid = stream_first || stream_last;

  always_comb begin
    stream = '0;
    stream.slot = SLOT_W'(stream_slot_q[0]);
    stream.first = stream_first;
    stream.last = stream_last;
    streaming = '0;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      if (i < 32'(stream_count_q)) streaming[stream_slot_q[i]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      stream_slot_q  <= '0;
      stream_count_q <= '0;
      stream_begun_q <= 1'b0;
    end else begin
      if (stream_last) begin
        for (int unsigned i = 0; i + 1 < SLOTS; i++) stream_slot_q[i] <= stream_slot_q[i+1];
        stream_begun_q <= 1'b0;
      end else if (stream_first) begin
        stream_begun_q <= 1'b1;
      end
      if (request_fire) begin
        stream_slot_q[stream_count_q-(SLOT_IDX_W+1)'(stream_last)] <= llr_req.tdata[SLOT_IDX_W-1:0];
      end
      stream_count_q <= stream_count_q + (SLOT_IDX_W + 1)'(request_fire) -
          (SLOT_IDX_W + 1)'(stream_last);
    end
  end

  // JOB TABLE
  // Slots fill in sequence and complete in sequence. A requested job completes once its
  // request has left and its stream has ended.
  logic [NUM_SLOTS-1:0] sent_q;  // request of the slot taken on m_llr_req
  slot_idx_t seq_slot;
  logic oldest_clear;

  assign seq_slot = seq[SLOT_IDX_W-1:0];
  assign sw_abort = NUM_SLOTS'(sw_abort_i) & busy_q & ~abort_q;
  assign oldest_clear = !streaming[oldest_q] && (!requested[oldest_q] || sent_q[oldest_q]);
  assign done = done_i && busy_q[oldest_q] && closing_q[oldest_q] && oldest_clear;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      busy_q       <= '0;
      abort_q      <= '0;
      closing_q    <= '0;
      sent_q       <= '0;
      oldest_q     <= '0;
      table_tags_q <= '0;
    end else begin
      abort_q <= abort_q | sw_abort | late_abort;
      if (close_i && busy_q[oldest_q]) closing_q[oldest_q] <= 1'b1;
      if (request_fire) sent_q[llr_req.tdata[SLOT_IDX_W-1:0]] <= 1'b1;
      if (done) begin
        busy_q[oldest_q]    <= 1'b0;
        abort_q[oldest_q]   <= 1'b0;
        closing_q[oldest_q] <= 1'b0;
        oldest_q            <= oldest_q + 1'b1;
      end
      if (move) begin
        busy_q[seq_slot]       <= 1'b1;
        abort_q[seq_slot]      <= load_abort;
        closing_q[seq_slot]    <= 1'b0;
        sent_q[seq_slot]       <= 1'b0;
        table_tags_q[seq_slot] <= head[move_cell].desc.tag;
      end
    end
  end

  // SHADOW OF THE STAGED AND MOVED JOBS
  // A move is seen one cycle later in the slot it filled. Each cell keeps the ring index of
  // its next fetch, of its next expected move and of its last slot entry.
  logic move_q;
  slot_idx_t move_slot_q;
  slot_idx_t fill_q;  // next slot in sequence
  logic [CELL_W-1:0] entry_cell;
  ring_idx_t entry_idx;
  ring_idx_t [CELLS-1:0] fetched_q;
  ring_idx_t [CELLS-1:0] moved_q;
  ring_idx_t [CELLS-1:0] last_entry_q;
  logic [CELLS-1:0] entered_q;
  logic [NUM_SLOTS-1:0][CELL_W-1:0] cell_past_q;
  ring_idx_t [NUM_SLOTS-1:0] ring_idx_past_q;
  logic [NUM_SLOTS-1:0] begun_q;

  assign entry_cell = slot_cell[move_slot_q];
  assign entry_idx  = slot_ring_idx[move_slot_q];

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      move_q          <= 1'b0;
      move_slot_q     <= '0;
      fill_q          <= '0;
      fetched_q       <= '{default: RING_START};
      moved_q         <= '{default: RING_START};
      last_entry_q    <= '0;
      entered_q       <= '0;
      cell_past_q     <= '0;
      ring_idx_past_q <= '0;
      begun_q         <= '0;
    end else begin
      move_q          <= move;
      move_slot_q     <= seq_slot;
      cell_past_q     <= slot_cell;
      ring_idx_past_q <= slot_ring_idx;
      if (move) fill_q <= fill_q + 1'b1;
      for (int unsigned k = 0; k < CELLS; k++) begin
        if (fetch[k]) fetched_q[k] <= fetched_q[k] + 1'b1;
      end
      if (move_q && 32'(entry_cell) < CELLS) begin
        moved_q[entry_cell]      <= moved_q[entry_cell] + 1'b1;
        last_entry_q[entry_cell] <= entry_idx;
        entered_q[entry_cell]    <= 1'b1;
      end
      if (stream_first) begin
        begun_q[stream_slot_q[0]] <= 1'b1;
      end
      if (move) begin
        begun_q[seq_slot] <= 1'b0;
      end
    end
  end

  // PROPERTIES
  // Ring order: a cell's slot entry follows its last one by one ring index.
  logic ring_order;

  assign ring_order = !move_q || (32'(entry_cell) < CELLS &&
      (!entered_q[entry_cell] || entry_idx == last_entry_q[entry_cell] + 1'b1));

  // One slot per staged job: the entry is the oldest staged job not yet moved, every
  // staged job is still held, and a move fills only the next free slot in sequence.
  logic entry_staged;
  logic [CELLS-1:0] staged_held;
  logic [NUM_SLOTS-1:0] entry_kept;
  logic move_free;

  assign entry_staged = !move_q || (32'(entry_cell) < CELLS &&
      entry_idx == moved_q[entry_cell] && moved_q[entry_cell] != fetched_q[entry_cell]);
  assign move_free = !move || (!busy_q[seq_slot] && seq_slot == fill_q);

  always_comb begin
    for (int unsigned k = 0; k < CELLS; k++) begin
      staged_held[k] = (fetched_q[k] - moved_q[k]) ==
          ring_idx_t'(stage_count[k]) + ring_idx_t'(move_q && entry_cell == CELL_W'(k));
    end
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      entry_kept[s] = (move_q && move_slot_q == slot_idx_t'(s)) ||
          (slot_cell[s] == cell_past_q[s] && slot_ring_idx[s] == ring_idx_past_q[s]);
    end
  end

  // One waiting request: requested jobs in the table, not aborted, whose stream has not begun.
  logic [NUM_SLOTS-1:0] waiting;
  logic [2:0] waiting_count;

  always_comb begin
    waiting_count = '0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      waiting[s] = busy_q[s] && requested[s] && !abort_q[s] && !begun_q[s];
      waiting_count = waiting_count + 3'(waiting[s]);
    end
  end

`ifdef FORMAL
  assert property (@(posedge clk_i) disable iff (!rst_n) ring_order);
  assert property (@(posedge clk_i) disable iff (!rst_n) entry_staged);
  assert property (@(posedge clk_i) disable iff (!rst_n) staged_held == '1);
  assert property (@(posedge clk_i) disable iff (!rst_n) entry_kept == '1);
  assert property (@(posedge clk_i) disable iff (!rst_n) move_free);
  assert property (@(posedge clk_i) disable iff (!rst_n) waiting_count <= 3'd1);
`else
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   move_q && entered_q[entry_cell] |-> entry_idx == last_entry_q[entry_cell] + 1'b1)
  else $error("%m: cell %0d took ring index %0d after %0d", entry_cell, entry_idx,
               last_entry_q[entry_cell]);
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   move_q |-> entry_idx == moved_q[entry_cell] && moved_q[entry_cell] != fetched_q[entry_cell])
  else $error("%m: slot entry of cell %0d is not its oldest staged job", entry_cell);
  assert property (@(posedge clk_i) disable iff (!rst_n) staged_held == '1)
  else $error("%m: staged job lost");
  assert property (@(posedge clk_i) disable iff (!rst_n) entry_kept == '1)
  else $error("%m: slot entry changed without a move into it");
  assert property (@(posedge clk_i) disable iff (!rst_n) move |-> !busy_q[seq_slot] && seq_slot == fill_q)
  else $error("%m: move into slot %0d out of sequence or busy", seq_slot);
  assert property (@(posedge clk_i) disable iff (!rst_n) $countones(waiting) <= 1)
  else $error("%m: %0d requested jobs wait for their streams", $countones(waiting));
`endif
