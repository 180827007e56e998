// UCI job queue with descriptor fetch, validation, code parameters, job table and completions.
module wz_ucq
  import wz_pkg::*;
  import wz_ring_pkg::*;
  import wz_uci_pkg::*;
#(
    parameter type apb_req_t = wz_pkg::apb_req_t,
    parameter type apb_rsp_t = wz_pkg::apb_rsp_t,
    parameter type axi_req_t = wz_pkg::axi_sys_req_t,
    parameter type axi_rsp_t = wz_pkg::axi_sys_rsp_t
) (
    input  logic                               clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input  logic                               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  apb_req_t                           apb_req_i,
    output apb_rsp_t                           apb_rsp_o,
    output axi_req_t                           axi_req_o,
    input  axi_rsp_t                           axi_rsp_i,
    output wz_uci_job_t                        job_o,
    output logic                               job_valid_o,
    input  logic                               job_ready_i,
    output wz_uci_slot_state_t                 slots_o,
    output logic               [DTX_THR_W-1:0] dtx_thresh_o,
    input  wz_uci_done_t                       done_i,
    input  logic                               done_valid_i,
    output logic                               done_ready_o,
    output logic                               irq_o
);

  typedef enum logic [1:0] {
    V_IDLE,
    V_REQ,
    V_RSP,
    V_WRITE
  } val_state_e;

  // DESCRIPTOR AND JOB TABLE ENTRY
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [UCI_A_W-1:0]    a;
    logic [UCI_EUCI_W-1:0] e_uci;
    addr_t                 llr_addr;
    addr_t                 payload_addr;
    logic [63:0]           cookie;
  } uci_desc_t;

  typedef struct packed {
    logic         two_seg;
    logic         filler;
    wz_pol_code_t code;
  } uci_info_t;

  typedef struct packed {
    logic                  busy;
    logic                  ready;      // validated
    logic                  accepted;
    logic                  issued;     // handed to wz_pol_src
    logic                  done;       // done record received
    logic                  abort_req;  // an abort request found the job
    logic                  closing;    // completion write started
    logic [RING_IDX_W-1:0] idx;
    logic [7:0]            status;     // validation outcome
    logic                  two_seg;
    logic                  filler;
    wz_pol_code_t          code;
    uci_desc_t             desc;
    wz_uci_done_t          res;
  } uci_job_t;

  // The table lives in the slots below. table_q gathers their flops under the
  // name that the benches read.
  uci_job_t [UCI_SLOTS-1:0] table_q;

  // REGISTER PAGE
  logic running;
  logic halted;
  addr_t desc_base;
  addr_t cmpl_base;
  logic [RING_IDX_W-1:0] ring_mask;
  logic [RING_IDX_W-1:0] desc_head;
  logic [RING_IDX_W-1:0] desc_tail;
  logic [RING_IDX_W-1:0] cmpl_head;
  logic [RING_IDX_W-1:0] cmpl_tail;
  logic fetch;
  logic cmpl_ok;
  logic cmpl_fail;
  logic reject;
  logic desc_err;
  logic done_fire;
  logic [UCI_MAX_SEG-1:0] done_decoded;

  // Outcome of a done record as counted, one cycle after the record
  typedef struct packed {
    logic                   valid;
    logic                   llr_err;
    logic                   out_err;
    logic [UCI_MAX_SEG-1:0] decoded;
    logic [UCI_MAX_SEG-1:0] crc_fail;
    logic [UCI_MAX_SEG-1:0] dtx;
  } done_count_t;

  done_count_t count_q;
  logic [UCI_SLOT_W:0] busy_count;
  logic abort_valid;
  logic [TAG_W-1:0] abort_tag;
  logic abort_found;
  logic [UCI_SLOT_W-1:0] cmpl_slot;

  assign cmpl_slot = cmpl_head[UCI_SLOT_W-1:0];
  assign done_fire = done_valid_i && done_ready_o;

  wz_ucq_regs #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .running_o      (running),
      .halted_o       (halted),
      .desc_base_o    (desc_base),
      .cmpl_base_o    (cmpl_base),
      .ring_mask_o    (ring_mask),
      .desc_head_o    (desc_head),
      .desc_tail_o    (desc_tail),
      .cmpl_head_o    (cmpl_head),
      .cmpl_tail_o    (cmpl_tail),
      .fetch_i        (fetch),
      .cmpl_ok_i      (cmpl_ok),
      .cmpl_fail_i    (cmpl_fail),
      .cmpl_fail_idx_i(table_q[cmpl_slot].idx),
      .reject_i       (reject),
      .desc_err_i     (desc_err),
      .done_valid_i   (count_q.valid),
      .llr_err_i      (count_q.llr_err),
      .out_err_i      (count_q.out_err),
      .decoded_i      (count_q.decoded),
      .crc_fail_i     (count_q.crc_fail),
      .dtx_i          (count_q.dtx),
      .busy_count_i   (busy_count),
      .abort_valid_o  (abort_valid),
      .abort_tag_o    (abort_tag),
      .abort_found_i  (abort_found),
      .dtx_thresh_o   (dtx_thresh_o),
      .irq_o          (irq_o)
  );

  // DESCRIPTOR FETCH
  logic [UCI_SLOTS-1:0] busy;
  logic [UCI_SLOTS-1:0] stored;  // descriptor fully received
  logic [UCI_SLOTS-1:0] slot_desc_err;  // a beat of the descriptor returned an error
  logic [RING_IDX_W-1:0] stored_idx;  // one past the last descriptor received
  logic [1:0] beat_idx;
  logic [SYS_DATA_W-1:0] beat_data;
  logic beat_failed;

  // Each beat rewrites the whole descriptor of its slot with its own fields
  // replaced, and a failed last beat leaves tag 0.
  // verilator lint_off UNUSEDSIGNAL
  // Address bits 63 to 48 and the unused descriptor words are ignored.
  function automatic uci_desc_t beat_fields(uci_desc_t old, logic [1:0] index,
                                            logic [SYS_DATA_W-1:0] data, logic failed);
    uci_desc_t d;
    d = old;
    unique case (index)
      2'd0: begin
        d.tag   = data[15:0];
        d.a     = data[32+:UCI_A_W];
        d.e_uci = data[64+:UCI_EUCI_W];
      end
      2'd1: begin
        d.llr_addr = data[0+:ADDR_W];
        d.payload_addr = data[64+:ADDR_W];
      end
      2'd2: ;
      2'd3: begin
        d.cookie = data[127:64];
      end
    endcase
    if (failed) begin
      d.tag = '0;
    end
    return d;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // VALIDATION AND CODE PARAMETERS
  val_state_e val_state_q;
  logic [RING_IDX_W-1:0] val_idx_q;  // next job to validate, in ring order
  logic [UCI_SLOT_W-1:0] val_slot;
  logic val_write;
  // verilator lint_off UNUSEDSIGNAL
  // Validation reads A, E_UCI and the low address bits.
  uci_desc_t desc;
  // verilator lint_on UNUSEDSIGNAL
  logic [7:0] status_q;
  logic two_seg_q;
  logic filler_q;
  wz_pol_code_t code_q;
  logic code_ready;
  logic code_rsp_valid;
  logic [7:0] code_status;
  logic code_two_seg;
  logic code_filler;
  wz_pol_code_t code;

  assign val_slot = val_idx_q[UCI_SLOT_W-1:0];
  assign desc = table_q[val_slot].desc;

  wz_ucq_code u_code (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (val_state_q == V_REQ),
      .req_ready_o (code_ready),
      .a_i         (desc.a),
      .e_uci_i     (desc.e_uci),
      .misaligned_i((desc.llr_addr[3:0] != '0) || (desc.payload_addr[3:0] != '0)),
      .rsp_valid_o (code_rsp_valid),
      .status_o    (code_status),
      .two_seg_o   (code_two_seg),
      .filler_o    (code_filler),
      .code_o      (code)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      val_state_q <= V_IDLE;
      val_idx_q <= '0;
      status_q <= ST_OK;
      two_seg_q <= 1'b0;
      filler_q <= 1'b0;
      code_q <= '0;
    end else begin
      unique case (val_state_q)
        V_IDLE: begin
          if (val_idx_q != stored_idx) begin
            if (slot_desc_err[val_slot]) begin
              status_q <= ST_DESC_ERR;
              two_seg_q <= 1'b0;
              filler_q <= 1'b0;
              code_q <= '0;
              val_state_q <= V_WRITE;
            end else begin
              val_state_q <= V_REQ;
            end
          end
        end
        V_REQ: begin
          if (code_ready) begin
            val_state_q <= V_RSP;
          end
        end
        V_RSP: begin
          if (code_rsp_valid) begin
            status_q <= code_status;
            two_seg_q <= code_two_seg;
            filler_q <= code_filler;
            code_q <= code;
            val_state_q <= V_WRITE;
          end
        end
        V_WRITE: begin
          val_idx_q   <= val_idx_q + 1'b1;
          val_state_q <= V_IDLE;
        end
      endcase
    end
  end

  assign val_write = (val_state_q == V_WRITE);
  assign reject = val_write && (status_q != ST_OK) && (status_q != ST_DESC_ERR);
  assign desc_err = val_write && (status_q == ST_DESC_ERR);

  // JOB ISSUE
  logic [UCI_SLOT_W-1:0] issue_slot;
  logic [RING_IDX_W-1:0] issue_idx;

  // verilator lint_off UNUSEDSIGNAL
  // The job takes some fields of the entry.
  always_comb begin
    uci_job_t entry;
    entry = table_q[issue_slot];
    job_o = '0;
    job_o.slot = issue_slot;
    job_o.idx = issue_idx;
    job_o.two_seg = entry.two_seg;
    job_o.filler = entry.filler;
    job_o.a = entry.desc.a;
    job_o.code = entry.code;
    job_o.llr_addr = entry.desc.llr_addr;
    job_o.payload_addr = entry.desc.payload_addr;
  end
  // verilator lint_on UNUSEDSIGNAL

  // DONE RECORDS
  // The segments written follow from the payload bits written, W = 0, the
  // bits of segment 0 or A, and every written segment that is not DTX was
  // decoded.
  logic [UCI_MAX_SEG-1:0] done_written;

  // verilator lint_off UNUSEDSIGNAL
  // The count needs only A and C of the job.
  always_comb begin
    uci_job_t entry;
    entry = table_q[done_i.slot];
    if (done_i.bits_written == '0) done_written = 2'b00;
    else if (done_i.bits_written == entry.desc.a && entry.two_seg) done_written = 2'b11;
    else done_written = 2'b01;
  end
  // verilator lint_on UNUSEDSIGNAL

  assign done_decoded = done_written & ~done_i.dtx;

  // The counters take the record a cycle later, so that the compare of W with
  // A and the counter adds fall in different cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q.valid <= done_fire;
      count_q.llr_err <= done_i.llr_err;
      count_q.out_err <= done_i.out_err;
      count_q.decoded <= done_decoded;
      count_q.crc_fail <= done_i.crc_fail;
      count_q.dtx <= done_i.dtx;
    end
  end

  // COMPLETION RECORD
  logic [CMPL_BYTES*8-1:0] record;

  // verilator lint_off UNUSEDSIGNAL
  // The record takes a few fields of the oldest entry.
  always_comb begin
    uci_job_t job;
    logic [7:0] final_status;
    logic [7:0] c_field;
    job = table_q[cmpl_slot];
    final_status = job.status;
    if (job.accepted) begin
      if (job.abort_req || job.res.aborted) final_status = ST_ABORTED;
      else if (job.res.llr_err) final_status = ST_UCI_LLR_ERR;
      else if (job.res.out_err) final_status = ST_OUTPUT_ERR;
      else if (job.res.dtx != '0) final_status = ST_UCI_DTX;
      else if (job.res.crc_fail != '0) final_status = ST_UCI_CRC_FAIL;
    end
    c_field = job.two_seg ? 8'd2 : 8'd1;
    if (job.status inside {ST_DESC_ERR, ST_UCI_SMALL_A, ST_UCI_BAD_A}) c_field = '0;
    record = '0;
    record[15:0] = job.desc.tag;
    record[23:16] = final_status;
    record[31:24] = c_field;
    if (job.accepted) begin
      record[33:32] = job.res.dtx;
      record[35:34] = job.res.crc_fail;
      record[36] = job.res.llr_err;
      record[37] = job.res.out_err;
      record[64+:UCI_A_W] = job.res.bits_written;
      record[96+:POL_PM_W] = job.res.metric[0];
      record[112+:POL_PM_W] = job.res.metric[1];
      record[128+:UCI_MAG_W] = job.res.mag_sum[0];
      record[160+:UCI_MAG_W] = job.res.mag_sum[1];
    end
    record[38] = job.abort_req;
    record[95:80] = job.idx;
    record[255:192] = slot_desc_err[cmpl_slot] ? '0 : job.desc.cookie;
  end
  // verilator lint_on UNUSEDSIGNAL

  // JOB TABLE
  wz_ring_state_t [UCI_SLOTS-1:0] state;
  logic [UCI_SLOTS-1:0][TAG_W-1:0] tags;
  uci_desc_t [UCI_SLOTS-1:0] beat_desc;
  uci_desc_t [UCI_SLOTS-1:0] slot_desc;
  uci_info_t [UCI_SLOTS-1:0] slot_info;
  wz_uci_done_t [UCI_SLOTS-1:0] slot_res;
  uci_info_t val_info;

  assign val_info = '{two_seg: two_seg_q, filler: filler_q, code: code_q};

  for (genvar s = 0; s < UCI_SLOTS; s++) begin : g_slot
    assign tags[s] = slot_desc[s].tag;
    assign beat_desc[s] = beat_fields(slot_desc[s], beat_idx, beat_data, beat_failed);

    always_comb begin
      table_q[s].busy      = state[s].busy;
      table_q[s].ready     = state[s].ready;
      table_q[s].accepted  = state[s].accepted;
      table_q[s].issued    = state[s].issued;
      table_q[s].done      = state[s].done;
      table_q[s].abort_req = state[s].aborted;
      table_q[s].closing   = state[s].closing;
      table_q[s].idx       = state[s].idx;
      table_q[s].status    = state[s].status;
      table_q[s].two_seg   = slot_info[s].two_seg;
      table_q[s].filler    = slot_info[s].filler;
      table_q[s].code      = slot_info[s].code;
      table_q[s].desc      = slot_desc[s];
      table_q[s].res       = slot_res[s];
    end
  end

  // RING
  wz_ring_queue #(
      .SLOTS    (UCI_SLOTS),
      .ID       (SYS_ID_UCQ),
      .desc_t   (uci_desc_t),
      .info_t   (uci_info_t),
      .res_t    (wz_uci_done_t),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_ring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .running_i    (running),
      .halted_i     (halted),
      .desc_base_i  (desc_base),
      .cmpl_base_i  (cmpl_base),
      .ring_mask_i  (ring_mask),
      .desc_head_i  (desc_head),
      .desc_tail_i  (desc_tail),
      .cmpl_head_i  (cmpl_head),
      .cmpl_tail_i  (cmpl_tail),
      .fetch_o      (fetch),
      /* verilator lint_off PINCONNECTEMPTY */
      .cmpl_start_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .cmpl_ok_o    (cmpl_ok),
      .cmpl_fail_o  (cmpl_fail),
      .busy_o       (busy),
      .busy_count_o (busy_count),
      .abort_valid_i(abort_valid),
      .abort_tag_i  (abort_tag),
      .abort_found_o(abort_found),
      .beat_idx_o   (beat_idx),
      .beat_data_o  (beat_data),
      .beat_failed_o(beat_failed),
      .beat_desc_i  (beat_desc),
      .stored_o     (stored),
      .desc_err_o   (slot_desc_err),
      .stored_idx_o (stored_idx),
      .val_slot_i   (val_slot),
      .tags_i       (tags),
      /* verilator lint_off PINCONNECTEMPTY */
      .dup_tag_o    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .info_valid_i (val_write),
      .info_data_i  (val_info),
      .val_write_i  (val_write),
      .val_status_i (status_q),
      .issue_valid_o(job_valid_o),
      .issue_ready_i(job_ready_i),
      .issue_slot_o (issue_slot),
      .issue_idx_o  (issue_idx),
      .done_valid_i (done_valid_i),
      .done_slot_i  (done_i.slot),
      .done_data_i  (done_i),
      .done_ready_o (done_ready_o),
      .record_i     (record),
      .state_o      (state),
      .desc_o       (slot_desc),
      .info_o       (slot_info),
      .res_o        (slot_res),
      .axi_req_o    (axi_req_o),
      .axi_rsp_i    (axi_rsp_i)
  );

  // SLOT STATE
  always_comb begin
    slots_o = '0;
    slots_o.busy = busy;
    for (int unsigned s = 0; s < UCI_SLOTS; s++) begin
      slots_o.abort[s]   = table_q[s].abort_req;
      slots_o.closing[s] = table_q[s].closing;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) val_state_q != V_IDLE |-> table_q[val_slot].busy && stored[val_slot])
  else $error("wz_ucq: validating a slot without a stored descriptor");
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ))
  else $error("wz_ucq: job dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i |->
                   done_i.bits_written <= table_q[done_i.slot].desc.a &&
                   (table_q[done_i.slot].two_seg || done_i.dtx[1] == 1'b0))
  else $error("wz_ucq: done record with more bits or segments than its job");
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_o |->
                   table_q[issue_slot].status == ST_OK && 32'(job_o.a) >= UCI_A_MIN &&
                   32'(job_o.a) <= UCI_A_MAX && job_o.filler == (job_o.two_seg && job_o.a[0]))
  else $error("wz_ucq: job handed on with parameters out of range");
  assert property (@(posedge clk_i) !rst_ni |-> !axi_req_o.ar_valid && !axi_req_o.r_ready &&
                   !axi_req_o.aw_valid && !axi_req_o.w_valid && !axi_req_o.b_ready &&
                   !job_valid_o && !done_ready_o)
  else $error("wz_ucq: handshake output high in reset");
`endif

endmodule
