// Staging of the deadline mode: descriptor fetch over the cells, validation and the staged jobs.
module wz_jobq_stage
  import wz_pkg::*;
  import wz_jobq_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    parameter type axi_req_t = wz_pkg::axi_sys_req_t,
    parameter type axi_rsp_t = wz_pkg::axi_sys_rsp_t,
    parameter type seg_req_t = wz_pkg::wz_seg_req_t,
    parameter type seg_rsp_t = wz_pkg::wz_seg_rsp_t,
    localparam int unsigned CELLS = CFG.cells,
    // The fetch takes the entry from the low bits of its sequence, so the count is a power of two.
    localparam int unsigned ENTRIES = 2 ** $clog2(STAGE_PER_CELL * CELLS),
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic deadline_i, // MODE.DEADLINE

    // rings of the cells
    input  logic  [CELLS-1:0]                 running_i,
    input  addr_t [CELLS-1:0]                 desc_base_i,
    input  logic  [CELLS-1:0][RING_IDX_W-1:0] ring_mask_i,
    input  logic  [CELLS-1:0][RING_IDX_W-1:0] desc_head_i,
    input  logic  [CELLS-1:0][RING_IDX_W-1:0] desc_tail_i,
    input  logic  [CELLS-1:0][RING_IDX_W-1:0] cmpl_tail_i,
    output logic  [CELLS-1:0]                 fetch_o,      // DESC_HEAD of the cell advances

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output seg_req_t seg_req_o,
    output logic     seg_req_valid_o,
    input  logic     seg_req_ready_i,
    input  seg_rsp_t seg_rsp_i,
    input  logic     seg_rsp_valid_i,
    output logic     seg_rsp_ready_o,

    input logic [TIME_W-1:0] time_i,
    input logic [CELLS-1:0][SLACK_W-1:0] slack_i,

    // tags of the table for the duplicate check
    input logic          [NUM_SLOTS-1:0] table_tag_valid_i,
    input wz_slot_tags_t                 table_tags_i,

    input  logic             abort_valid_i,
    input  logic [TAG_W-1:0] abort_tag_i,
    output logic             abort_found_o,

    // heads, one per cell, and the move of one of them to the table
    output wz_stage_t [ CELLS-1:0] head_o,
    input  logic                   move_i,
    input  logic      [CELL_W-1:0] move_cell_i,

    output logic [CELLS-1:0][STAGE_PER_CELL:0] count_o,  // jobs of each cell, fetching or staged
    output logic move_abort_o,  // an abort finds the moving head
    output logic reject_o,
    output logic desc_err_o
);

  typedef logic [STAGE_PER_CELL-1:0][ENTRY_W-1:0] cell_queue_t;

  wz_stage_t [ENTRIES-1:0] entries_q;
  logic [ENTRIES-1:0] entry_busy;
  logic [RING_IDX_W-1:0] fetch_seq_q;  // fetches since reset, the entry is its low bits

  // Entries of each cell in ring order
  cell_queue_t [CELLS-1:0] queue_q;
  logic [CELLS-1:0][STAGE_PER_CELL:0] count_q;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) entry_busy[e] = entries_q[e].busy;
  end

  // FETCH CHOICE
  // The cell is chosen one cycle ahead, round robin from the cell after the last one fetched.
  // The pointer resets to the last cell, so cell 0 is first after reset.
  // The choice is stale for one cycle at most, and the fetch checks the ring of the chosen
  // cell again.
  logic [CELLS-1:0] posted;
  logic [CELL_W-1:0] last_q;
  logic [CELL_W-1:0] choice_q;
  logic choice_valid_q;
  logic [CELL_W-1:0] choice;
  logic choice_valid;

  always_comb begin
    for (int unsigned k = 0; k < CELLS; k++) begin
      posted[k] = running_i[k] && (desc_head_i[k] != desc_tail_i[k]) &&
          ((desc_head_i[k] - cmpl_tail_i[k]) <= ring_mask_i[k]) &&
          (count_q[k] < (STAGE_PER_CELL + 1)'(STAGE_PER_CELL));
    end
    choice = last_q;
    choice_valid = 1'b0;
    for (int unsigned step = 1; step <= CELLS; step++) begin
      int unsigned k;
      k = 32'(last_q) + step;
      if (k >= CELLS) k = k - CELLS;
      if (!choice_valid && posted[k]) begin
        choice = CELL_W'(k);
        choice_valid = 1'b1;
      end
    end
  end

  // DESCRIPTOR FETCH
  logic fetch;
  logic [ENTRY_W-1:0] fetch_entry;
  logic [RING_IDX_W-1:0] head_seq;
  logic [RING_IDX_W-1:0] ring_offset;
  logic [ENTRIES-1:0] stored;
  logic [ENTRIES-1:0] entry_desc_err;
  logic [RING_IDX_W-1:0] stored_idx;
  logic beat_valid;
  logic [ENTRY_W-1:0] beat_entry;
  logic [1:0] beat_idx;
  logic [SYS_DATA_W-1:0] beat_data;
  logic beat_last;
  logic beat_err;

  // The fetch counts in its own sequence, so the ring indices of the chosen cell are moved
  // into that sequence and the address is formed from the cell's DESC_HEAD.
  assign head_seq = fetch_seq_q;
  assign ring_offset = desc_head_i[choice_q] - fetch_seq_q;

  wz_ring_fetch #(
      .SLOTS    (ENTRIES),
      .DESC_W   (DESC_BYTES * 8),
      .ID       (SYS_ID_JOBQ),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_fetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .running_i    (deadline_i && choice_valid_q && running_i[choice_q]),
      .desc_base_i  (desc_base_i[choice_q]),
      .ring_mask_i  (ring_mask_i[choice_q]),
      .desc_head_i  (head_seq),
      .desc_tail_i  (desc_tail_i[choice_q] - ring_offset),
      .cmpl_tail_i  (cmpl_tail_i[choice_q] - ring_offset),
      .ring_offset_i(ring_offset),
      .busy_i       (entry_busy),
      .fetch_o      (fetch),
      .head_slot_o  (fetch_entry),
      .axi_req_o    (axi_req_o),
      .axi_rsp_i    (axi_rsp_i),
      .beat_valid_o (beat_valid),
      .beat_slot_o  (beat_entry),
      .beat_idx_o   (beat_idx),
      .beat_data_o  (beat_data),
      .beat_last_o  (beat_last),
      .beat_err_o   (beat_err),
      .stored_o     (stored),
      .desc_err_o   (entry_desc_err),
      .stored_idx_o (stored_idx)
  );

  always_comb begin
    fetch_o = '0;
    fetch_o[choice_q] = fetch;
  end

  // VALIDATION
  logic [ENTRY_W-1:0] val_entry;
  wz_desc_t val_desc;
  logic [CELL_W-1:0] val_cell;
  status_e own_status;
  status_e val_status;
  logic val_write;
  logic seg_take;
  // verilator lint_off UNUSEDSIGNAL
  // The state is read by the assertions, and the shared rejects are widened below.
  logic [2:0] val_state;
  logic shared_reject;
  logic shared_desc_err;
  // verilator lint_on UNUSEDSIGNAL
  wz_seg_rsp_t val_seg;
  logic dup_tag;

  assign val_desc = entries_q[val_entry].desc;
  assign val_cell = entries_q[val_entry].cell_id;

  // A tag must differ from every job in the table and every other validated staged job.
  always_comb begin
    dup_tag = 1'b0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (table_tag_valid_i[s] && table_tags_i[s] == val_desc.tag) dup_tag = 1'b1;
    end
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (entries_q[e].busy && entries_q[e].ready && !entries_q[e].desc_err &&
          ENTRY_W'(e) != val_entry && entries_q[e].desc.tag == val_desc.tag)
        dup_tag = 1'b1;
    end
  end

  assign own_status = wz_uplink_status(val_desc, dup_tag);

  wz_seg_val #(
      .CFG      (CFG),
      .SLOTS    (ENTRIES),
      .seg_req_t(seg_req_t),
      .seg_rsp_t(seg_rsp_t)
  ) u_val (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stored_idx_i   (stored_idx),
      .stored_i       (stored),
      .desc_err_i     (entry_desc_err),
      .busy_i         (entry_busy),
      .val_slot_o     (val_entry),
      .desc_i         (val_desc),
      .own_status_i   (own_status),
      .seg_req_o      (seg_req_o),
      .seg_req_valid_o(seg_req_valid_o),
      .seg_req_ready_i(seg_req_ready_i),
      .seg_rsp_i      (seg_rsp_i),
      .seg_rsp_valid_i(seg_rsp_valid_i),
      .seg_rsp_ready_o(seg_rsp_ready_o),
      .seg_take_o     (seg_take),
      .seg_o          (val_seg),
      .state_o        (val_state),
      .write_o        (val_write),
      .status_o       (val_status),
      .reject_o       (shared_reject),
      .desc_err_o     (shared_desc_err)
  );

  // CELL AND DEADLINE RULES
  // Both follow every other rule. The window and the slack key are registered from the entry
  // under validation, which stays the same from its fetch to its validation write. Until that
  // write the key field holds TIME of the last descriptor beat, and SLACK is added here.
  localparam logic [TIME_W-1:0] WINDOW = TIME_W'(1) << DEADLINE_WINDOW_LOG2;

  logic [TIME_W-1:0] ahead;  // deadline minus TIME
  logic outside_q;
  logic [TIME_W-1:0] slack_key_q;
  status_e final_status;

  assign ahead = val_desc.deadline - time_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outside_q   <= 1'b0;
      slack_key_q <= '0;
    end else begin
      outside_q   <= val_desc.deadline_valid && !ahead[TIME_W-1] && (ahead > WINDOW);
      slack_key_q <= entries_q[val_entry].key + TIME_W'(slack_i[val_cell]);
    end
  end

  always_comb begin
    final_status = val_status;
    if (val_status == ST_OK) begin
      if (val_desc.tag[TAG_W-1-:CELL_W] != val_cell) final_status = ST_BAD_CELL;
      else if (outside_q) final_status = ST_BAD_DEADLINE;
    end
  end

  assign reject_o   = val_write && (final_status != ST_OK) && (final_status != ST_DESC_ERR);
  assign desc_err_o = val_write && (final_status == ST_DESC_ERR);

  // LATE SCAN
  // One entry is compared with TIME per cycle, so every entry is seen within ENTRIES cycles.
  logic [ENTRY_W-1:0] scan_q;
  logic [TIME_W-1:0] overdue;  // TIME minus the deadline of the scanned entry
  logic scan_late;

  assign overdue = time_i - entries_q[scan_q].desc.deadline;
  assign scan_late = entries_q[scan_q].busy && entries_q[scan_q].stored &&
      !entries_q[scan_q].desc_err && entries_q[scan_q].desc.deadline_valid && !overdue[TIME_W-1];

  // ABORT BY TAG
  logic [ENTRIES-1:0] abort_hit;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      abort_hit[e] = abort_valid_i && entries_q[e].busy && entries_q[e].stored &&
          !entries_q[e].desc_err && entries_q[e].desc.tag == abort_tag_i;
    end
  end

  assign abort_found_o = |abort_hit;

  // HEADS
  logic [ENTRY_W-1:0] move_entry;

  always_comb begin
    for (int unsigned k = 0; k < CELLS; k++) begin
      head_o[k] = entries_q[queue_q[k][0]];
      head_o[k].ready = entries_q[queue_q[k][0]].ready && (count_q[k] != '0);
    end
  end

  assign move_entry = queue_q[move_cell_i][0];
  assign move_abort_o = abort_hit[move_entry];
  assign count_o = count_q;

  // ENTRIES
  localparam int unsigned QUEUE_IDX_W = $clog2(STAGE_PER_CELL);

  logic [CELLS-1:0] push;
  logic [CELLS-1:0] pop;
  logic [CELLS-1:0][QUEUE_IDX_W-1:0] push_pos;

  always_comb begin
    for (int unsigned k = 0; k < CELLS; k++) begin
      push[k] = fetch && choice_q == CELL_W'(k);
      pop[k] = move_i && move_cell_i == CELL_W'(k);
      push_pos[k] = QUEUE_IDX_W'(count_q[k] - (STAGE_PER_CELL + 1)'(pop[k]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < ENTRIES; e++) entries_q[e] <= '0;
      fetch_seq_q <= '0;
      queue_q <= '0;
      count_q <= '0;
      last_q <= CELL_W'(CELLS - 1);
      choice_q <= '0;
      choice_valid_q <= 1'b0;
      scan_q <= '0;
    end else begin
      choice_q <= choice;
      choice_valid_q <= choice_valid && !fetch;
      scan_q <= scan_q + 1'b1;

      // a cell's queue takes the entry at its fetch and gives up its head at the move
      for (int unsigned k = 0; k < CELLS; k++) begin
        if (pop[k]) begin
          for (int unsigned i = 0; i + 1 < STAGE_PER_CELL; i++) queue_q[k][i] <= queue_q[k][i+1];
        end
        if (push[k]) begin
          queue_q[k][push_pos[k]] <= fetch_entry;
        end
        count_q[k] <= count_q[k] + (STAGE_PER_CELL + 1)'(push[k]) - (STAGE_PER_CELL + 1)'(pop[k]);
      end

      if (fetch) begin
        fetch_seq_q <= fetch_seq_q + 1'b1;
        last_q <= choice_q;
        entries_q[fetch_entry] <= '0;
        entries_q[fetch_entry].busy <= 1'b1;
        entries_q[fetch_entry].cell_id <= choice_q;
        entries_q[fetch_entry].ring_idx <= desc_head_i[choice_q];
      end

      if (beat_valid) begin
        entries_q[beat_entry].desc <= wz_desc_beat(
            entries_q[beat_entry].desc, beat_idx, beat_data, beat_last, beat_err, 1'b1
        );
        if (beat_last) begin
          entries_q[beat_entry].stored   <= 1'b1;
          entries_q[beat_entry].desc_err <= beat_err;
          entries_q[beat_entry].key      <= time_i;
        end
      end

      if (val_write) begin
        entries_q[val_entry].ready <= 1'b1;
        entries_q[val_entry].status <= final_status;
        entries_q[val_entry].seg <= val_seg;
        entries_q[val_entry].cb_crc_sel <= wz_cb_crc(val_seg.c, val_desc.crc_type_raw);
        entries_q[val_entry].key <= val_desc.deadline_valid ? val_desc.deadline : slack_key_q;
      end

      if (scan_late) begin
        entries_q[scan_q].late <= 1'b1;
      end
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (abort_hit[e]) entries_q[e].aborted <= 1'b1;
      end

      if (move_i) begin
        entries_q[move_entry].busy  <= 1'b0;
        entries_q[move_entry].ready <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) move_i |->
                   32'(move_cell_i) < CELLS && count_q[move_cell_i] != '0 && head_o[move_cell_i].ready)
  else $error("wz_jobq_stage: move of cell %0d without a validated head", move_cell_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch |-> !entry_busy[fetch_entry])
  else $error("wz_jobq_stage: fetch into a staged entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !deadline_i |-> !fetch)
  else $error("wz_jobq_stage: fetch in in-order mode");
  assert property (@(posedge clk_i) disable iff (!rst_ni) seg_take |-> entry_busy[val_entry])
  else $error("wz_jobq_stage: segmentation result for a free entry");

  // Every cell's entries are busy, in ring order, and the counts add up to the busy entries.
  int unsigned queued;

  always_comb begin
    queued = 0;
    for (int unsigned k = 0; k < CELLS; k++) queued += 32'(count_q[k]);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) queued == 32'($countones(entry_busy)))
  else
    $error("wz_jobq_stage: %0d queued jobs for %0d busy entries", queued, $countones(entry_busy));
  for (genvar k = 0; k < CELLS; k++) begin : g_cell_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     count_q[k] <= (STAGE_PER_CELL + 1)'(STAGE_PER_CELL))
    else $error("wz_jobq_stage: cell %0d holds more than its staged jobs", k);
    for (genvar i = 0; i < STAGE_PER_CELL; i++) begin : g_queued
      assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q[k]) > i |->
                       entries_q[queue_q[k][i]].busy && entries_q[queue_q[k][i]].cell_id == CELL_W'(k))
      else $error("wz_jobq_stage: cell %0d queues an entry that is not its own", k);
    end
    if (STAGE_PER_CELL > 1) begin : g_order
      assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[k] > 1 |->
                       entries_q[queue_q[k][1]].ring_idx == entries_q[queue_q[k][0]].ring_idx + 1'b1)
      else $error("wz_jobq_stage: staged jobs of cell %0d out of ring order", k);
    end
  end
`endif

endmodule
