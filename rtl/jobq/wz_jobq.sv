// Job queue with descriptor fetch, validation and the job table.
module wz_jobq
  import wz_pkg::*;
  import wz_jobq_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    parameter type apb_req_t = wz_pkg::apb_req_t,
    parameter type apb_rsp_t = wz_pkg::apb_rsp_t,
    parameter type axi_req_t = wz_pkg::axi_sys_req_t,
    parameter type axi_rsp_t = wz_pkg::axi_sys_rsp_t,
    parameter type seg_req_t = wz_pkg::wz_seg_req_t,
    parameter type seg_rsp_t = wz_pkg::wz_seg_rsp_t,
    parameter type llr_cmd_req_t = wz_pkg::llr_cmd_req_t,
    parameter type llr_cmd_rsp_t = wz_pkg::llr_cmd_rsp_t
) (
    input  logic                        clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  apb_req_t                    apb_req_i,
    output apb_rsp_t                    apb_rsp_o,
    output axi_req_t                    axi_req_o,
    // verilator lint_off UNUSEDSIGNAL
    // The write channels of the system port belong to the output unit.
    input  axi_rsp_t                    axi_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output seg_req_t                    seg_req_o,
    output logic                        seg_req_valid_o,
    input  logic                        seg_req_ready_i,
    input  seg_rsp_t                    seg_rsp_i,
    input  logic                        seg_rsp_valid_i,
    output logic                        seg_rsp_ready_o,
    output wz_slot_state_t              slots_o,
    output wz_slot_tags_t               tags_o,
    input  logic           [SLOT_W-1:0] ing_ctx_slot_i,
    output wz_ing_ctx_t                 ing_ctx_o,
    input  logic           [SLOT_W-1:0] pack_ctx_slot_i,
    output wz_ing_ctx_t                 pack_ctx_o,
    input  logic           [SLOT_W-1:0] rr_ctx_slot_i,
    output wz_rr_ctx_t                  rr_ctx_o,
    input  logic           [SLOT_W-1:0] disp_ctx_slot_i,
    output wz_disp_ctx_t                disp_ctx_o,
    input  logic           [SLOT_W-1:0] harq_ctx_slot_i,
    output wz_harq_ctx_t                harq_ctx_o,
    input  logic           [SLOT_W-1:0] eng_ctx_slot_i    [CFG.engines],
    output wz_eng_ctx_t                 eng_ctx_o         [CFG.engines],
    input  logic           [SLOT_W-1:0] out_ctx_slot_i,
    output wz_out_ctx_t                 out_ctx_o,
    input  logic           [SLOT_W-1:0] cmpl_ctx_slot_i,
    output wz_cmpl_ctx_t                cmpl_ctx_o,
    output wz_regs_t                    regs_o,
    input  wz_ing_flags_t               ing_flags_i,
    input  logic                        ing_flags_valid_i,
    input  wz_events_t                  events_i,
    input  logic           [SLOT_W-1:0] cmpl_start_slot_i,
    input  logic                        cmpl_start_valid_i,
    input  wz_cmpl_done_t               cmpl_done_i,
    input  logic                        cmpl_done_valid_i,
    output llr_cmd_req_t                m_llr_req_o,
    input  llr_cmd_rsp_t                m_llr_rsp_i,
    input  wz_ing_stream_t              ing_stream_i,
    input  logic                        ing_stream_valid_i,
    output logic                        irq_o
);

  // SLOT COUNT
  // The fetch takes the slot from the low bits of DESC_HEAD, so the count
  // must be a power of two. Any other count is elaborated at NUM_SLOTS, so
  // that the error below is the only message about it.
  localparam bit SLOTS_OK = CFG.job_slots inside {2, 4, NUM_SLOTS};
  localparam int unsigned SLOTS = SLOTS_OK ? CFG.job_slots : NUM_SLOTS;
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);

  if (!SLOTS_OK) begin : g_slot_check
    $error("wz_jobq: job_slots must be 2, 4 or 8");
  end

  // REGISTER FILE
  localparam int unsigned CELLS = CFG.cells;

  logic [CELLS-1:0] cell_running;
  addr_t [CELLS-1:0] cell_desc_base;
  logic [CELLS-1:0][RING_IDX_W-1:0] cell_ring_mask;
  logic [CELLS-1:0][RING_IDX_W-1:0] cell_desc_head;
  logic [CELLS-1:0][RING_IDX_W-1:0] cell_desc_tail;
  logic [CELLS-1:0][RING_IDX_W-1:0] cell_cmpl_tail;
  // verilator lint_off UNUSEDSIGNAL
  // The late scans run continuously, so they do not need the change strobe.
  logic time_change;
  // verilator lint_on UNUSEDSIGNAL
  logic [CELLS-1:0][SLACK_W-1:0] slack;
  logic deadline;
  logic [CELLS-1:0] cell_fetch;
  logic [CELLS-1:0][SLOT_W:0] cell_busy_count;
  wz_stage_t [CELLS-1:0] stage_head;
  logic [CELLS-1:0] stage_fetch;
  logic [CELLS-1:0][STAGE_PER_CELL:0] stage_count;
  logic stage_reject;
  logic stage_desc_err;
  logic stage_abort_found;
  logic move;  // a staged job takes the next slot
  logic [CELL_W-1:0] cmpl_cell;
  logic running;
  addr_t desc_base;
  logic [RING_IDX_W-1:0] ring_mask;
  logic [RING_IDX_W-1:0] desc_head;
  logic [RING_IDX_W-1:0] desc_tail;
  logic [RING_IDX_W-1:0] cmpl_tail;
  logic fetch;
  logic cmpl_ok;
  logic cmpl_fail;
  logic reject;
  logic desc_err;
  logic [SLOT_W:0] busy_count;
  logic abort_valid;
  logic [TAG_W-1:0] abort_tag;
  logic abort_found;
  logic [RING_IDX_W-1:0] cmpl_idx;
  logic [NUM_SLOTS-1:0] busy;

  // In-order mode serves cell 0 only.
  assign running = cell_running[0] && !deadline;
  assign desc_base = cell_desc_base[0];
  assign ring_mask = cell_ring_mask[0];
  assign desc_head = cell_desc_head[0];
  assign desc_tail = cell_desc_tail[0];
  assign cmpl_tail = cell_cmpl_tail[0];

  // Every cell counts its jobs from the fetch to the completion, staged ones included.
  always_comb begin
    cell_fetch = stage_fetch;
    cell_fetch[0] = stage_fetch[0] || fetch;
    cell_busy_count = '0;
    if (deadline) begin
      for (int unsigned k = 0; k < CELLS; k++) begin
        cell_busy_count[k] = (SLOT_W + 1)'(stage_count[k]);
        for (int unsigned s = 0; s < SLOTS; s++) begin
          if (busy[s] && slots_o.cell_id[s] == CELL_W'(k)) begin
            cell_busy_count[k] = cell_busy_count[k] + 1'b1;
          end
        end
      end
    end else begin
      cell_busy_count[0] = busy_count;
    end
  end

  assign cmpl_cell = slots_o.cell_id[cmpl_done_i.slot];
  assign deadline  = regs_o.deadline_mode;

  wz_jobq_regs #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .running_o      (cell_running),
      .desc_base_o    (cell_desc_base),
      .ring_mask_o    (cell_ring_mask),
      .desc_head_o    (cell_desc_head),
      .desc_tail_o    (cell_desc_tail),
      .cmpl_tail_o    (cell_cmpl_tail),
      .fetch_i        (cell_fetch),
      .cmpl_ok_i      (cmpl_ok),
      .cmpl_fail_i    (cmpl_fail),
      .cmpl_fail_idx_i(cmpl_idx),
      .cmpl_cell_i    (cmpl_cell),
      .cmpl_miss_i    (cmpl_done_i.miss),
      .reject_i       (reject || stage_reject),
      .desc_err_i     (desc_err || stage_desc_err),
      .events_i       (events_i),
      .busy_count_i   (cell_busy_count),
      .abort_valid_o  (abort_valid),
      .abort_tag_o    (abort_tag),
      .abort_found_i  (abort_found || stage_abort_found),
      .time_change_o  (time_change),
      .slack_o        (slack),
      .regs_o         (regs_o),
      .irq_o          (irq_o)
  );

  assign cmpl_ok   = cmpl_done_valid_i && cmpl_done_i.ok;
  assign cmpl_fail = cmpl_done_valid_i && !cmpl_done_i.ok;

  // DESCRIPTOR FETCH
  // In-order mode fetches straight into the table. The read data of the system port goes
  // only to the fetch of the current mode, which changes only while no job is in the block.
  axi_req_t inorder_axi_req;
  axi_rsp_t inorder_axi_rsp;
  axi_req_t stage_axi_req;
  axi_rsp_t stage_axi_rsp;

  always_comb begin
    inorder_axi_rsp = axi_rsp_i;
    stage_axi_rsp = axi_rsp_i;
    if (deadline) begin
      inorder_axi_rsp.ar_ready = 1'b0;
      inorder_axi_rsp.r_valid  = 1'b0;
    end else begin
      stage_axi_rsp.ar_ready = 1'b0;
      stage_axi_rsp.r_valid  = 1'b0;
    end
  end

  assign axi_req_o = deadline ? stage_axi_req : inorder_axi_req;

  // IN-ORDER COORDINATES
  // Deadline mode advances DESC_HEAD of cell 0 and the job sequence without the in-order
  // path, whose fetch and validation count in their own sequence. ring_shift_q is DESC_HEAD
  // minus that sequence, and slot_shift_q the table slot of its slot 0. Both are 0 until
  // deadline mode has run, so the in-order path is then exactly as without them.
  typedef logic [SLOTS-1:0] slot_vec_t;

  logic [RING_IDX_W-1:0] ring_shift_q;
  logic [SLOT_IDX_W-1:0] slot_shift_q;
  logic [RING_IDX_W-1:0] path_head;
  slot_vec_t path_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_shift_q <= '0;
      slot_shift_q <= '0;
    end else begin
      if (stage_fetch[0]) ring_shift_q <= ring_shift_q + 1'b1;
      if (move) slot_shift_q <= slot_shift_q + 1'b1;
    end
  end

  function automatic logic [SLOT_IDX_W-1:0] table_slot(logic [SLOT_IDX_W-1:0] path_slot);
    return path_slot + slot_shift_q;
  endfunction

  function automatic slot_vec_t path_vec(slot_vec_t by_table_slot);
    slot_vec_t vec;
    for (int unsigned p = 0; p < SLOTS; p++) vec[p] = by_table_slot[SLOT_IDX_W'(p)+slot_shift_q];
    return vec;
  endfunction

  function automatic slot_vec_t table_vec(slot_vec_t by_path_slot);
    slot_vec_t vec;
    for (int unsigned t = 0; t < SLOTS; t++) vec[t] = by_path_slot[SLOT_IDX_W'(t)-slot_shift_q];
    return vec;
  endfunction

  assign path_head = desc_head - ring_shift_q;
  assign path_busy = path_vec(busy[SLOTS-1:0]);

  logic [SLOT_W-1:0] head_slot;
  slot_vec_t path_stored;
  slot_vec_t path_desc_err;
  logic [SLOTS-1:0] stored;  // descriptor fully received
  logic [SLOTS-1:0] slot_desc_err;  // a beat of the descriptor returned an error

  assign stored = table_vec(path_stored);
  assign slot_desc_err = table_vec(path_desc_err);
  logic [RING_IDX_W-1:0] stored_idx;  // one past the last descriptor received
  logic beat_valid;
  logic [SLOT_IDX_W-1:0] beat_slot;
  logic [1:0] beat_idx;
  logic [SYS_DATA_W-1:0] beat_data;
  logic beat_last;
  logic beat_err;

  wz_ring_fetch #(
      .SLOTS    (SLOTS),
      .DESC_W   (DESC_BYTES * 8),
      .ID       (SYS_ID_JOBQ),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .running_i   (running),
      .desc_base_i (desc_base),
      .ring_mask_i (ring_mask),
      .desc_head_i (path_head),
      .desc_tail_i (desc_tail - ring_shift_q),
      .cmpl_tail_i (cmpl_tail - ring_shift_q),
      .ring_offset_i(ring_shift_q),
      .busy_i      (path_busy),
      .fetch_o     (fetch),
      .head_slot_o (head_slot[SLOT_IDX_W-1:0]),
      .axi_req_o   (inorder_axi_req),
      .axi_rsp_i   (inorder_axi_rsp),
      .beat_valid_o(beat_valid),
      .beat_slot_o (beat_slot),
      .beat_idx_o  (beat_idx),
      .beat_data_o (beat_data),
      .beat_last_o (beat_last),
      .beat_err_o  (beat_err),
      .stored_o    (path_stored),
      .desc_err_o  (path_desc_err),
      .stored_idx_o(stored_idx)
  );

  // VALIDATION
  localparam logic [2:0] V_IDLE = 3'd0;

  // val_state_q is the state register of u_val, which also drives the write.
  logic [2:0] val_state_q;
  logic val_write;
  // verilator lint_off UNUSEDSIGNAL
  // Validation reads only the fields it checks.
  wz_seg_rsp_t seg_q;
  wz_desc_t desc;
  // verilator lint_on UNUSEDSIGNAL
  logic [SLOT_W-1:0] val_slot;
  status_e status_q;
  status_e own_status;
  logic seg_take;
  logic dup_tag;
  seg_req_t inorder_seg_req;
  logic inorder_seg_req_valid;
  logic inorder_seg_rsp_ready;
  seg_req_t stage_seg_req;
  logic stage_seg_req_valid;
  logic stage_seg_rsp_ready;

  assign seg_req_o = deadline ? stage_seg_req : inorder_seg_req;
  assign seg_req_valid_o = deadline ? stage_seg_req_valid : inorder_seg_req_valid;
  assign seg_rsp_ready_o = deadline ? stage_seg_rsp_ready : inorder_seg_rsp_ready;

  // UPLINK CHECKS
  assign own_status = wz_uplink_status(desc, dup_tag);

  // Slot number bits past the count
  if (SLOTS < NUM_SLOTS) begin : g_slot_pad
    assign head_slot[SLOT_W-1:SLOT_IDX_W] = '0;
    assign val_slot[SLOT_W-1:SLOT_IDX_W]  = '0;
  end

  wz_seg_val #(
      .CFG      (CFG),
      .SLOTS    (SLOTS),
      .seg_req_t(seg_req_t),
      .seg_rsp_t(seg_rsp_t)
  ) u_val (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stored_idx_i   (stored_idx),
      .stored_i       (path_stored),
      .desc_err_i     (path_desc_err),
      .busy_i         (path_busy),
      .val_slot_o     (val_slot[SLOT_IDX_W-1:0]),
      .desc_i         (desc),
      .own_status_i   (own_status),
      .seg_req_o      (inorder_seg_req),
      .seg_req_valid_o(inorder_seg_req_valid),
      .seg_req_ready_i(seg_req_ready_i && !deadline),
      .seg_rsp_i      (seg_rsp_i),
      .seg_rsp_valid_i(seg_rsp_valid_i && !deadline),
      .seg_rsp_ready_o(inorder_seg_rsp_ready),
      .seg_take_o     (seg_take),
      .seg_o          (seg_q),
      .state_o        (val_state_q),
      .write_o        (val_write),
      .status_o       (status_q),
      .reject_o       (reject),
      .desc_err_o     (desc_err)
  );

  // Code-block CRC
  crc_sel_e cb_crc_sel;

  assign cb_crc_sel = wz_cb_crc(seg_q.c, desc.crc_type_raw);

  // TABLE STATE
  logic [SLOTS-1:0] same_page;
  logic [NUM_SLOTS-1:0] ready;
  logic [NUM_SLOTS-1:0] accepted;
  logic [NUM_SLOTS-1:0] abort;
  logic [NUM_SLOTS-1:0] closing;
  logic [NUM_SLOTS-1:0] lap;
  logic [NUM_SLOTS-1:0] takes_beats;
  logic [NUM_SLOTS-1:0] harq_wait;
  // verilator lint_off UNUSEDSIGNAL
  // The masks are read by the coverage and the benches only.
  logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] harq_mask;
  // verilator lint_on UNUSEDSIGNAL

  // STAGING
  logic [CELL_W-1:0] move_cell;
  logic move_abort;
  logic load_abort;
  logic [NUM_SLOTS-1:0] tag_valid;

  wz_jobq_stage #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .seg_req_t(seg_req_t),
      .seg_rsp_t(seg_rsp_t)
  ) u_stage (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .deadline_i       (deadline),
      .running_i        (cell_running),
      .desc_base_i      (cell_desc_base),
      .ring_mask_i      (cell_ring_mask),
      .desc_head_i      (cell_desc_head),
      .desc_tail_i      (cell_desc_tail),
      .cmpl_tail_i      (cell_cmpl_tail),
      .fetch_o          (stage_fetch),
      .axi_req_o        (stage_axi_req),
      .axi_rsp_i        (stage_axi_rsp),
      .seg_req_o        (stage_seg_req),
      .seg_req_valid_o  (stage_seg_req_valid),
      .seg_req_ready_i  (seg_req_ready_i && deadline),
      .seg_rsp_i        (seg_rsp_i),
      .seg_rsp_valid_i  (seg_rsp_valid_i && deadline),
      .seg_rsp_ready_o  (stage_seg_rsp_ready),
      .time_i           (regs_o.time_now),
      .slack_i          (slack),
      .table_tag_valid_i(tag_valid),
      .table_tags_i     (tags_o),
      .abort_valid_i    (abort_valid),
      .abort_tag_i      (abort_tag),
      .abort_found_o    (stage_abort_found),
      .head_o           (stage_head),
      .move_i           (move),
      .move_cell_i      (move_cell),
      .count_o          (stage_count),
      .move_abort_o     (move_abort),
      .reject_o         (stage_reject),
      .desc_err_o       (stage_desc_err)
  );

  // SCHEDULER
  logic [RING_IDX_W-1:0] seq;
  logic [NUM_SLOTS-1:0] sw_abort;
  logic [NUM_SLOTS-1:0] late_abort;
  logic [NUM_SLOTS-1:0] requested;
  logic [NUM_SLOTS-1:0] cancelled;
  logic [NUM_SLOTS-1:0] dl_abort;
  logic [NUM_SLOTS-1:0][CELL_W-1:0] slot_cell;
  logic [NUM_SLOTS-1:0][RING_IDX_W-1:0] slot_ring_idx;
  logic [SLOT_IDX_W-1:0] seq_slot;
  llr_cmd_req_t llr_req;

  assign seq_slot = seq[SLOT_IDX_W-1:0];

  wz_jobq_sched #(
      .CFG          (CFG),
      .llr_cmd_req_t(llr_cmd_req_t),
      .llr_cmd_rsp_t(llr_cmd_rsp_t),
      .SLOTS        (SLOTS)
  ) u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .deadline_i     (deadline),
      .time_i         (regs_o.time_now),
      .inorder_fetch_i(fetch),
      .inorder_ring_idx_i(desc_head),
      .seq_o          (seq),
      .head_i         (stage_head),
      .move_abort_i   (move_abort),
      .move_o         (move),
      .move_cell_o    (move_cell),
      .load_abort_o   (load_abort),
      .busy_i         (busy),
      .abort_i        (abort),
      .closing_i      (closing),
      .sw_abort_i     (sw_abort),
      .tags_i         (tags_o),
      .done_valid_i   (cmpl_ok),
      .done_slot_i    (cmpl_done_i.slot),
      .late_abort_o   (late_abort),
      .requested_o    (requested),
      .cancelled_o    (cancelled),
      .dl_abort_o     (dl_abort),
      .cell_id_o      (slot_cell),
      .ring_idx_o     (slot_ring_idx),
      .stream_i       (ing_stream_i),
      .stream_valid_i (ing_stream_valid_i),
      .llr_req_o      (llr_req),
      .llr_rsp_i      (m_llr_rsp_i)
  );

  assign m_llr_req_o = llr_req;

  // JOB TABLE
  wz_jobq_table #(
      .CFG  (CFG),
      .SLOTS(SLOTS)
  ) u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .deadline_i        (deadline),
      .fetch_i           (fetch),
      .fetch_slot_i      (deadline ? seq_slot : table_slot(head_slot[SLOT_IDX_W-1:0])),
      .fetch_idx_i       (seq),
      .load_i            (move),
      .load_job_i        (stage_head[move_cell]),
      .load_abort_i      (load_abort),
      .late_abort_i      (late_abort),
      .slot_cell_i       (slot_cell),
      .slot_ring_idx_i   (slot_ring_idx),
      .beat_valid_i      (beat_valid),
      .beat_slot_i       (table_slot(beat_slot)),
      .beat_idx_i        (beat_idx),
      .beat_data_i       (beat_data),
      .beat_last_i       (beat_last),
      .beat_err_i        (beat_err),
      .stored_i          (stored),
      .desc_err_i        (slot_desc_err),
      .val_slot_i        (table_slot(val_slot[SLOT_IDX_W-1:0])),
      .val_desc_o        (desc),
      .dup_tag_o         (dup_tag),
      .seg_valid_i       (seg_take),
      .seg_i             (wz_seg_rsp_t'(seg_rsp_i)),
      .val_write_i       (val_write),
      .val_status_i      (status_q),
      .val_crc_sel_i     (cb_crc_sel),
      .ing_flags_i       (ing_flags_i),
      .ing_flags_valid_i (ing_flags_valid_i),
      .abort_valid_i     (abort_valid),
      .abort_tag_i       (abort_tag),
      .abort_found_o     (abort_found),
      .sw_abort_o        (sw_abort),
      .tag_valid_o       (tag_valid),
      .cmpl_start_slot_i (cmpl_start_slot_i[SLOT_IDX_W-1:0]),
      .cmpl_start_valid_i(cmpl_start_valid_i),
      .cmpl_done_slot_i  (cmpl_done_i.slot[SLOT_IDX_W-1:0]),
      .cmpl_ok_i         (cmpl_ok),
      .cmpl_idx_o        (cmpl_idx),
      .busy_count_o      (busy_count),
      .busy_o            (busy),
      .ready_o           (ready),
      .accepted_o        (accepted),
      .abort_o           (abort),
      .closing_o         (closing),
      .lap_o             (lap),
      .takes_beats_o     (takes_beats),
      .same_page_o       (same_page),
      .tags_o            (tags_o),
      .ing_ctx_slot_i    (ing_ctx_slot_i),
      .ing_ctx_o         (ing_ctx_o),
      .pack_ctx_slot_i   (pack_ctx_slot_i),
      .pack_ctx_o        (pack_ctx_o),
      .rr_ctx_slot_i     (rr_ctx_slot_i),
      .rr_ctx_o          (rr_ctx_o),
      .disp_ctx_slot_i   (disp_ctx_slot_i),
      .disp_ctx_o        (disp_ctx_o),
      .harq_ctx_slot_i   (harq_ctx_slot_i),
      .harq_ctx_o        (harq_ctx_o),
      .eng_ctx_slot_i    (eng_ctx_slot_i),
      .eng_ctx_o         (eng_ctx_o),
      .out_ctx_slot_i    (out_ctx_slot_i),
      .out_ctx_o         (out_ctx_o),
      .cmpl_ctx_slot_i   (cmpl_ctx_slot_i),
      .cmpl_ctx_o        (cmpl_ctx_o)
  );

  // SAME-PAGE WAIT
  // Only an accepted job takes a mask, and only accepted jobs are named in one, because a
  // rejected or descriptor-error job makes no HARQ access and its HARQ base may be garbage.
  wz_jobq_hmask #(
      .SLOTS(SLOTS)
  ) u_hmask (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .busy_i       (busy[SLOTS-1:0]),
      .ready_i      (ready[SLOTS-1:0]),
      .accepted_i   (accepted[SLOTS-1:0]),
      .lap_i        (lap[SLOTS-1:0]),
      .set_valid_i  ((val_write && status_q == ST_OK) || (move && stage_head[move_cell].status == ST_OK)),
      .set_slot_i   (move ? seq_slot : table_slot(val_slot[SLOT_IDX_W-1:0])),
      .same_page_i  (same_page),
      .fetch_valid_i(fetch || move),
      .fetch_slot_i (move ? seq_slot : table_slot(head_slot[SLOT_IDX_W-1:0])),
      .done_valid_i (cmpl_ok),
      .done_slot_i  (cmpl_done_i.slot[SLOT_IDX_W-1:0]),
      .mask_o       (harq_mask),
      .wait_o       (harq_wait)
  );

  // SLOT STATE
  always_comb begin
    slots_o             = '0;
    slots_o.accepted    = accepted;
    slots_o.abort       = abort;
    slots_o.closing     = closing;
    slots_o.busy        = busy;
    slots_o.ready       = ready;
    slots_o.lap         = lap;
    slots_o.takes_beats = takes_beats;
    slots_o.harq_wait   = harq_wait;
    slots_o.head        = seq;
    slots_o.deadline_mode = deadline;
    slots_o.requested   = requested;
    slots_o.cancelled   = cancelled;
    slots_o.dl_abort    = dl_abort;
    if (deadline) slots_o.cell_id = slot_cell;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_done_valid_i |-> busy[cmpl_done_i.slot] &&
                   ready[cmpl_done_i.slot])
  else $error("wz_jobq: completion for a slot without a validated job");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_start_valid_i |-> ready[cmpl_start_slot_i])
  else $error("wz_jobq: completion start for a slot without a validated job");
  // The sequence leaves DESC_HEAD of cell 0 only once deadline mode has fetched a job.
  logic inorder_moved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) inorder_moved_q <= 1'b0;
    else if (move || |stage_fetch) inorder_moved_q <= 1'b1;
  end

  // Every staged job takes exactly one slot: jobs fetched by the staging equal the moves
  // plus the jobs still staged.
  logic [31:0] staged_in_q;
  logic [31:0] moved_q;
  logic [31:0] staged_now;

  always_comb begin
    staged_now = '0;
    for (int unsigned k = 0; k < CELLS; k++) staged_now += 32'(stage_count[k]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_in_q <= '0;
      moved_q <= '0;
    end else begin
      staged_in_q <= staged_in_q + 32'($countones(stage_fetch));
      moved_q <= moved_q + 32'(move);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) staged_in_q == moved_q + staged_now)
  else $error("wz_jobq: %0d jobs staged, %0d moved and %0d waiting", staged_in_q, moved_q, staged_now);
  logic [SLOT_IDX_W-1:0] moved_slot_q;
  logic [RING_IDX_W-1:0] moved_ring_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_slot_q <= '0;
      moved_ring_idx_q <= '0;
    end else if (move) begin
      moved_slot_q <= seq_slot;
      moved_ring_idx_q <= stage_head[move_cell].ring_idx;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) move |=> busy[moved_slot_q] &&
                   slot_ring_idx[moved_slot_q] == moved_ring_idx_q)
  else $error("wz_jobq: a moved job did not take its slot");

  // A flag may name a job that has completed, never one not yet fetched.
  logic [RING_IDX_W-1:0] flag_age;

  assign flag_age = seq - ing_flags_i.idx;

  assert property (@(posedge clk_i) disable iff (!rst_ni) ing_flags_valid_i |->
                   (flag_age != '0) && !flag_age[RING_IDX_W-1])
  else $error("wz_jobq: stream flags for a job not yet fetched");
  assert property (@(posedge clk_i) disable iff (!rst_ni) val_state_q != V_IDLE |->
                   path_busy[val_slot[SLOT_IDX_W-1:0]] && path_stored[val_slot[SLOT_IDX_W-1:0]])
  else $error("wz_jobq: validating a slot without a stored descriptor");

  // SLOTS PAST THE COUNT
  assert property (@(posedge clk_i) disable iff (!rst_ni) !deadline |->
                   table_slot(path_head[SLOT_IDX_W-1:0]) == seq_slot)
  else $error("wz_jobq: in-order fetch slot apart from the job sequence %0d", seq);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !inorder_moved_q |-> seq == desc_head)
  else $error("wz_jobq: job sequence %0d apart from DESC_HEAD %0d before deadline mode", seq,
               desc_head);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch |-> 32'(head_slot) < SLOTS &&
                   head_slot == SLOT_W'(path_head[SLOT_IDX_W-1:0]) &&
                   table_slot(head_slot[SLOT_IDX_W-1:0]) == seq_slot)
  else $error("wz_jobq: fetch into slot %0d for ring index %0d", head_slot, desc_head);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(val_slot) < SLOTS)
  else $error("wz_jobq: validation of slot %0d past the slot count", val_slot);
  for (genvar s = SLOTS; s < NUM_SLOTS; s++) begin : g_idle_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(busy[s] || ready[s] || accepted[s] ||
                     abort[s] || closing[s] || takes_beats[s] || harq_wait[s]) && tags_o[s] == '0)
    else $error("wz_jobq: slot %0d past the slot count is in use", s);
  end
`endif

endmodule
