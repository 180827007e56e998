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
    parameter type seg_rsp_t = wz_pkg::wz_seg_rsp_t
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

  // verilator lint_off UNUSEDSIGNAL
  // The rings of cells 1 to 3, the time base and the slack feed the deadline scheduler.
  logic [CELLS-1:0] cell_running;
  addr_t [CELLS-1:0] cell_desc_base;
  logic [CELLS-1:0][RING_IDX_W-1:0] cell_ring_mask;
  logic [CELLS-1:0][RING_IDX_W-1:0] cell_desc_head;
  logic [CELLS-1:0][RING_IDX_W-1:0] cell_desc_tail;
  logic [CELLS-1:0][RING_IDX_W-1:0] cell_cmpl_tail;
  logic time_change;
  logic [CELLS-1:0][SLACK_W-1:0] slack;
  // verilator lint_on UNUSEDSIGNAL
  logic [CELLS-1:0] cell_fetch;
  logic [CELLS-1:0][SLOT_W:0] cell_busy_count;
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
  assign running = cell_running[0];
  assign desc_base = cell_desc_base[0];
  assign ring_mask = cell_ring_mask[0];
  assign desc_head = cell_desc_head[0];
  assign desc_tail = cell_desc_tail[0];
  assign cmpl_tail = cell_cmpl_tail[0];

  always_comb begin
    cell_fetch = '0;
    cell_fetch[0] = fetch;
    cell_busy_count = '0;
    cell_busy_count[0] = busy_count;
  end

  assign cmpl_cell = slots_o.cell_id[cmpl_done_i.slot];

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
      .reject_i       (reject),
      .desc_err_i     (desc_err),
      .events_i       (events_i),
      .busy_count_i   (cell_busy_count),
      .abort_valid_o  (abort_valid),
      .abort_tag_o    (abort_tag),
      .abort_found_i  (abort_found),
      .time_change_o  (time_change),
      .slack_o        (slack),
      .regs_o         (regs_o),
      .irq_o          (irq_o)
  );

  assign cmpl_ok   = cmpl_done_valid_i && cmpl_done_i.ok;
  assign cmpl_fail = cmpl_done_valid_i && !cmpl_done_i.ok;

  // DESCRIPTOR FETCH
  logic [SLOT_W-1:0] head_slot;
  logic [SLOTS-1:0] stored;  // descriptor fully received
  logic [SLOTS-1:0] slot_desc_err;  // a beat of the descriptor returned an error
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
      .desc_head_i (desc_head),
      .desc_tail_i (desc_tail),
      .cmpl_tail_i (cmpl_tail),
      .busy_i      (busy[SLOTS-1:0]),
      .fetch_o     (fetch),
      .head_slot_o (head_slot[SLOT_IDX_W-1:0]),
      .axi_req_o   (axi_req_o),
      .axi_rsp_i   (axi_rsp_i),
      .beat_valid_o(beat_valid),
      .beat_slot_o (beat_slot),
      .beat_idx_o  (beat_idx),
      .beat_data_o (beat_data),
      .beat_last_o (beat_last),
      .beat_err_o  (beat_err),
      .stored_o    (stored),
      .desc_err_o  (slot_desc_err),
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
      .stored_i       (stored),
      .desc_err_i     (slot_desc_err),
      .busy_i         (busy[SLOTS-1:0]),
      .val_slot_o     (val_slot[SLOT_IDX_W-1:0]),
      .desc_i         (desc),
      .own_status_i   (own_status),
      .seg_req_o      (seg_req_o),
      .seg_req_valid_o(seg_req_valid_o),
      .seg_req_ready_i(seg_req_ready_i),
      .seg_rsp_i      (seg_rsp_i),
      .seg_rsp_valid_i(seg_rsp_valid_i),
      .seg_rsp_ready_o(seg_rsp_ready_o),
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

  // JOB TABLE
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

  wz_jobq_table #(
      .CFG  (CFG),
      .SLOTS(SLOTS)
  ) u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fetch_i           (fetch),
      .fetch_slot_i      (head_slot[SLOT_IDX_W-1:0]),
      .fetch_idx_i       (desc_head),
      .beat_valid_i      (beat_valid),
      .beat_slot_i       (beat_slot),
      .beat_idx_i        (beat_idx),
      .beat_data_i       (beat_data),
      .beat_last_i       (beat_last),
      .beat_err_i        (beat_err),
      .stored_i          (stored),
      .desc_err_i        (slot_desc_err),
      .val_slot_i        (val_slot[SLOT_IDX_W-1:0]),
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
      .set_valid_i  (val_write && status_q == ST_OK),
      .set_slot_i   (val_slot[SLOT_IDX_W-1:0]),
      .same_page_i  (same_page),
      .fetch_valid_i(fetch),
      .fetch_slot_i (head_slot[SLOT_IDX_W-1:0]),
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
    slots_o.head        = desc_head;
    slots_o.deadline_mode = regs_o.deadline_mode;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_done_valid_i |-> busy[cmpl_done_i.slot] &&
                   ready[cmpl_done_i.slot])
  else $error("wz_jobq: completion for a slot without a validated job");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_start_valid_i |-> ready[cmpl_start_slot_i])
  else $error("wz_jobq: completion start for a slot without a validated job");
  // A flag may name a job that has completed, never one not yet fetched.
  logic [RING_IDX_W-1:0] flag_age;

  assign flag_age = desc_head - ing_flags_i.idx;

  assert property (@(posedge clk_i) disable iff (!rst_ni) ing_flags_valid_i |->
                   (flag_age != '0) && !flag_age[RING_IDX_W-1])
  else $error("wz_jobq: stream flags for a job not yet fetched");
  assert property (@(posedge clk_i) disable iff (!rst_ni) val_state_q != V_IDLE |-> busy[val_slot] &&
                   stored[val_slot[SLOT_IDX_W-1:0]])
  else $error("wz_jobq: validating a slot without a stored descriptor");

  // SLOTS PAST THE COUNT
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch |-> 32'(head_slot) < SLOTS &&
                   head_slot == SLOT_W'(desc_head[SLOT_IDX_W-1:0]))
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
