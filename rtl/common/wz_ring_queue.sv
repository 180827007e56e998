// Ring core shared by the downlink and UCI queues, from descriptor fetch to completion write.
module wz_ring_queue
  import wz_pkg::*;
  import wz_ring_pkg::*;
#(
    parameter int unsigned SLOTS = NUM_SLOTS,
    parameter logic [SYS_ID_W-1:0] ID = SYS_ID_DLQ,
    parameter type desc_t = logic,  // descriptor fields of the queue
    parameter type info_t = logic,  // validation result kept with the job
    parameter type res_t = logic,  // done report of the path
    parameter type axi_req_t = wz_pkg::axi_sys_req_t,
    parameter type axi_rsp_t = wz_pkg::axi_sys_rsp_t,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS),
    localparam int unsigned BEAT_IDX_W = $clog2(DESC_BYTES * 8 / SYS_DATA_W)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // REGISTER PAGE
    input  logic                   running_i,
    input  logic                   halted_i,
    input  addr_t                  desc_base_i,
    input  addr_t                  cmpl_base_i,
    input  logic  [RING_IDX_W-1:0] ring_mask_i,
    input  logic  [RING_IDX_W-1:0] desc_head_i,
    input  logic  [RING_IDX_W-1:0] desc_tail_i,
    input  logic  [RING_IDX_W-1:0] cmpl_head_i,
    input  logic  [RING_IDX_W-1:0] cmpl_tail_i,
    output logic                   fetch_o,
    output logic                   cmpl_start_o,
    output logic                   cmpl_ok_o,
    output logic                   cmpl_fail_o,
    output logic  [     SLOTS-1:0] busy_o,
    output logic  [  SLOT_IDX_W:0] busy_count_o,
    input  logic                   abort_valid_i,
    input  logic  [     TAG_W-1:0] abort_tag_i,
    output logic                   abort_found_o,

    // DESCRIPTOR BEATS
    output logic  [BEAT_IDX_W-1:0] beat_idx_o,
    output logic  [SYS_DATA_W-1:0] beat_data_o,
    output logic                   beat_failed_o,  // last beat, with a failed beat in the burst
    input  desc_t [     SLOTS-1:0] beat_desc_i,    // slot descriptors with the beat merged in
    output logic  [     SLOTS-1:0] stored_o,
    output logic  [     SLOTS-1:0] desc_err_o,
    output logic  [RING_IDX_W-1:0] stored_idx_o,

    // VALIDATION
    input  logic  [     SLOT_IDX_W-1:0]            val_slot_i,
    input  logic  [          SLOTS-1:0][TAG_W-1:0] tags_i,
    output logic                                   dup_tag_o,
    input  logic                                   info_valid_i,
    input  info_t                                  info_data_i,
    input  logic                                   val_write_i,
    input  logic  [$bits(status_e)-1:0]            val_status_i,

    // ISSUE AND DONE
    output logic                  issue_valid_o,
    input  logic                  issue_ready_i,
    output logic [SLOT_IDX_W-1:0] issue_slot_o,
    output logic [RING_IDX_W-1:0] issue_idx_o,
    input  logic                  done_valid_i,
    input  logic [SLOT_IDX_W-1:0] done_slot_i,
    input  res_t                  done_data_i,
    output logic                  done_ready_o,

    // SLOTS
    input logic [CMPL_BYTES*8-1:0] record_i,  // completion record of the slot at cmpl_head_i
    output wz_ring_state_t [SLOTS-1:0] state_o,
    output desc_t [SLOTS-1:0] desc_o,
    output info_t [SLOTS-1:0] info_o,
    output res_t [SLOTS-1:0] res_o,

    // SYSTEM PORT
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i
);

  logic [SLOT_IDX_W-1:0] cmpl_slot;

  assign cmpl_slot = cmpl_head_i[SLOT_IDX_W-1:0];

  // DESCRIPTOR FETCH
  logic [SLOT_IDX_W-1:0] head_slot;
  logic beat_valid;
  logic [SLOT_IDX_W-1:0] beat_slot;
  logic beat_last;
  logic beat_err;
  axi_req_t fetch_req;

  wz_ring_fetch #(
      .SLOTS    (SLOTS),
      .DESC_W   (DESC_BYTES * 8),
      .ID       (ID),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .running_i   (running_i),
      .desc_base_i (desc_base_i),
      .ring_mask_i (ring_mask_i),
      .desc_head_i (desc_head_i),
      .desc_tail_i (desc_tail_i),
      .cmpl_tail_i (cmpl_tail_i),
      .busy_i      (busy_o),
      .fetch_o     (fetch_o),
      .head_slot_o (head_slot),
      .axi_req_o   (fetch_req),
      .axi_rsp_i   (axi_rsp_i),
      .beat_valid_o(beat_valid),
      .beat_slot_o (beat_slot),
      .beat_idx_o  (beat_idx_o),
      .beat_data_o (beat_data_o),
      .beat_last_o (beat_last),
      .beat_err_o  (beat_err),
      .stored_o    (stored_o),
      .desc_err_o  (desc_err_o),
      .stored_idx_o(stored_idx_o)
  );

  assign beat_failed_o = beat_last && beat_err;

  // CROSS-SLOT RULES
  logic [SLOTS-1:0] abort_match;
  logic [SLOTS-1:0] close_slot;
  logic [SLOTS-1:0] free_slot;
  logic [SLOTS-1:0] issue_slot;
  logic [SLOTS-1:0] done_slot;
  logic cmpl_ready;

  wz_ring_jobs #(
      .SLOTS(SLOTS),
      .ISSUE(1'b1)
  ) u_jobs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .state_i      (state_o),
      .tags_i       (tags_i),
      .stored_i     (stored_o),
      .desc_err_i   (desc_err_o),
      .busy_o       (busy_o),
      .busy_count_o (busy_count_o),
      .val_slot_i   (val_slot_i),
      .dup_tag_o    (dup_tag_o),
      .abort_valid_i(abort_valid_i),
      .abort_tag_i  (abort_tag_i),
      .abort_o      (abort_match),
      .abort_found_o(abort_found_o),
      .close_valid_i(cmpl_start_o),
      .close_slot_i (cmpl_slot),
      .close_o      (close_slot),
      .free_valid_i (cmpl_ok_o),
      .free_slot_i  (cmpl_slot),
      .free_o       (free_slot),
      .issue_valid_o(issue_valid_o),
      .issue_ready_i(issue_ready_i),
      .issue_slot_o (issue_slot_o),
      .issue_idx_o  (issue_idx_o),
      .issue_o      (issue_slot),
      .done_valid_i (done_valid_i),
      .done_slot_i  (done_slot_i),
      .done_ready_o (done_ready_o),
      .done_o       (done_slot),
      .cmpl_idx_i   (cmpl_head_i),
      .halted_i     (halted_i),
      .cmpl_ready_o (cmpl_ready)
  );

  // JOB TABLE
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    wz_ring_slot #(
        .desc_t    (desc_t),
        .info_t    (info_t),
        .res_t     (res_t),
        .ISSUE     (1'b1),
        .KEEP_FLAGS(1'b0)
    ) u_slot (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .fetch_i     (fetch_o && head_slot == SLOT_IDX_W'(s)),
        .fetch_idx_i (desc_head_i),
        .beat_i      (beat_valid && beat_slot == SLOT_IDX_W'(s)),
        .beat_desc_i (beat_desc_i[s]),
        .info_i      (info_valid_i && val_slot_i == SLOT_IDX_W'(s)),
        .info_data_i (info_data_i),
        .val_write_i (val_write_i && val_slot_i == SLOT_IDX_W'(s)),
        .val_status_i(val_status_i),
        .issue_i     (issue_slot[s]),
        .res_i       (done_slot[s]),
        .res_data_i  (done_data_i),
        .abort_i     (abort_match[s]),
        .close_i     (close_slot[s]),
        .free_i      (free_slot[s]),
        .state_o     (state_o[s]),
        .desc_o      (desc_o[s]),
        .info_o      (info_o[s]),
        .res_o       (res_o[s])
    );
  end

  // COMPLETION
  logic [RING_IDX_W-1:0] cmpl_pos;
  addr_t cmpl_addr;
  axi_req_t cmpl_req;

  assign cmpl_pos  = cmpl_head_i & ring_mask_i;
  assign cmpl_addr = cmpl_base_i + (addr_t'(cmpl_pos) << $clog2(CMPL_BYTES));

  wz_ring_cmpl #(
      .ID       (ID),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_cmpl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(cmpl_ready),
      .record_i     (record_i),
      .addr_i       (cmpl_addr),
      .halted_i     (halted_i),
      .start_o      (cmpl_start_o),
      .ok_o         (cmpl_ok_o),
      .fail_o       (cmpl_fail_o),
      .axi_req_o    (cmpl_req),
      .axi_rsp_i    (axi_rsp_i)
  );

  // SYSTEM PORT
  // The fetch drives only the read channels and the writer only the write
  // channels, each leaving the other half at zero.
  assign axi_req_o = fetch_req | cmpl_req;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_ok_o || cmpl_fail_o |-> state_o[cmpl_slot].closing)
  else $error("wz_ring_queue: completion response for a job that is not closing");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fetch_req & cmpl_req) == '0)
  else $error("wz_ring_queue: read and write halves of the system port overlap");
`endif

endmodule
