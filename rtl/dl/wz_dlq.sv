// Downlink job queue with descriptor fetch, validation, job table and completions.
module wz_dlq
  import wz_pkg::*;
  import wz_ring_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    parameter type apb_req_t = wz_pkg::apb_req_t,
    parameter type apb_rsp_t = wz_pkg::apb_rsp_t,
    parameter type axi_req_t = wz_pkg::axi_sys_req_t,
    parameter type axi_rsp_t = wz_pkg::axi_sys_rsp_t,
    parameter type seg_req_t = wz_pkg::wz_seg_req_t,
    parameter type seg_rsp_t = wz_pkg::wz_seg_rsp_t
) (
    input  logic                              clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input  logic                              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  apb_req_t                          apb_req_i,
    output apb_rsp_t                          apb_rsp_o,
    output axi_req_t                          axi_req_o,
    input  axi_rsp_t                          axi_rsp_i,
    output seg_req_t                          seg_req_o,
    output logic                              seg_req_valid_o,
    input  logic                              seg_req_ready_i,
    input  seg_rsp_t                          seg_rsp_i,
    input  logic                              seg_rsp_valid_i,
    output logic                              seg_rsp_ready_o,
    output wz_dl_slot_state_t                 slots_o,
    output wz_dl_job_tag_t                    job_o,
    output logic                              job_valid_o,
    input  logic                              job_ready_i,
    input  logic              [DL_SLOT_W-1:0] src_ctx_slot_i,
    output wz_dl_src_ctx_t                    src_ctx_o,
    input  logic              [DL_SLOT_W-1:0] enc_ctx_slot_i,
    output wz_dl_enc_ctx_t                    enc_ctx_o,
    input  logic              [DL_SLOT_W-1:0] rm_ctx_slot_i,
    output wz_dl_rm_ctx_t                     rm_ctx_o,
    input  wz_dl_done_t                       done_i,
    input  logic                              done_valid_i,
    output logic                              done_ready_o,
    output logic                              irq_o
);

  // DESCRIPTOR AND JOB TABLE ENTRY
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [1:0]          crc_type_raw;
    logic                bg2;
    logic                lbrm;
    logic [1:0]          rv;
    logic [QM_W-1:0]     qm;
    logic [LAYERS_W-1:0] layers;
    logic [ZC_W-1:0]     zc;
    logic [31:0]         tbs_raw;
    logic [31:0]         g_raw;
    logic [31:0]         n_ref;
    addr_t               payload_addr;
    addr_t               out_addr;
    logic [63:0]         cookie;
  } dl_desc_t;

  typedef struct packed {
    logic [CB_W-1:0] blocks;
    dl_end_e         cause;
    logic            out_err;
  } dl_res_t;

  typedef struct packed {
    logic                  busy;
    logic                  ready;      // validated
    logic                  accepted;
    logic                  issued;     // handed to wz_enc_src
    logic                  done;       // done report received
    logic                  abort_req;  // an abort request found the job
    logic                  closing;    // completion write started
    logic [RING_IDX_W-1:0] idx;
    status_e               status;     // validation outcome
    logic [CB_W-1:0]       blocks;
    dl_end_e               cause;
    logic                  out_err;
    dl_desc_t              desc;
    wz_seg_rsp_t           seg;
  } dl_job_t;

  // The table lives in the slots below. table_q gathers their flops under the
  // name that the coverage collector reads.
  dl_job_t [DL_SLOTS-1:0] table_q;

  // REGISTER FILE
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
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the coverage collector.
  logic cmpl_start;
  // verilator lint_on UNUSEDSIGNAL
  logic cmpl_ok;
  logic cmpl_fail;
  logic reject;
  logic desc_err;
  logic done_fire;
  logic [DL_SLOT_W:0] busy_count;
  logic abort_valid;
  logic [TAG_W-1:0] abort_tag;
  logic abort_found;
  logic [DL_SLOT_W-1:0] cmpl_slot;

  assign cmpl_slot = cmpl_head[DL_SLOT_W-1:0];
  assign done_fire = done_valid_i && done_ready_o;

  wz_dlq_regs #(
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
      .payload_err_i  (done_fire && done_i.cause == DL_END_PAYLOAD),
      .out_err_i      (done_fire && done_i.out_err),
      .blocks_valid_i (done_fire),
      .blocks_i       (done_i.blocks),
      .busy_count_i   (busy_count),
      .abort_valid_o  (abort_valid),
      .abort_tag_o    (abort_tag),
      .abort_found_i  (abort_found),
      .irq_o          (irq_o)
  );

  // DESCRIPTOR FETCH
  logic [DL_SLOTS-1:0] busy;
  logic [DL_SLOTS-1:0] stored;  // descriptor fully received
  logic [DL_SLOTS-1:0] slot_desc_err;  // a beat of the descriptor returned an error
  logic [RING_IDX_W-1:0] stored_idx;  // one past the last descriptor received
  logic [1:0] beat_idx;
  logic [SYS_DATA_W-1:0] beat_data;
  logic beat_failed;

  // Each beat rewrites the whole descriptor of its slot with its own fields
  // replaced, and a failed last beat leaves tag 0.
  // verilator lint_off UNUSEDSIGNAL
  // Address bits 63 to 48 and the unused descriptor words are ignored.
  function automatic dl_desc_t beat_fields(dl_desc_t old, logic [1:0] index,
                                           logic [SYS_DATA_W-1:0] data, logic failed);
    dl_desc_t d;
    d = old;
    unique case (index)
      2'd0: begin
        d.tag = data[15:0];
        d.crc_type_raw = data[17:16];
        d.bg2 = data[18];
        d.lbrm = data[19];
        d.rv = data[22:21];
        d.qm = data[27:24];
        d.layers = data[30:28];
        d.zc = data[32+:ZC_W];
        d.tbs_raw = data[95:64];
        d.g_raw = data[127:96];
      end
      2'd1: begin
        d.n_ref = data[31:0];
      end
      2'd2: begin
        d.payload_addr = data[ADDR_W-1:0];
        d.out_addr = data[64+:ADDR_W];
      end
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

  // VALIDATION
  logic val_write;
  logic [DL_SLOT_W-1:0] val_slot;
  dl_desc_t desc;
  status_e own_status;
  status_e status_q;
  logic dup_tag;
  logic seg_take;

  assign desc = table_q[val_slot].desc;

  // The shared rules take the uplink descriptor, so only the fields they read are filled.
  // verilator lint_off UNUSEDSIGNAL
  function automatic wz_desc_t shared_fields(dl_desc_t d);
    wz_desc_t x;
    x = '0;
    x.tag = d.tag;
    x.crc_type = crc_type_e'(d.crc_type_raw);
    x.crc_type_raw = d.crc_type_raw;
    x.bg2 = d.bg2;
    x.lbrm = d.lbrm;
    x.rv = d.rv;
    x.qm = d.qm;
    x.layers = d.layers;
    x.zc = d.zc;
    x.tbs_raw = d.tbs_raw;
    x.g_raw = d.g_raw;
    x.n_ref = d.n_ref;
    return x;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    own_status = ST_OK;
    if ((desc.payload_addr[3:0] != '0) || (desc.out_addr[3:0] != '0)) own_status = ST_BAD_ALIGN;
    else if (dup_tag) own_status = ST_DUP_TAG;
  end

  wz_seg_val #(
      .CFG      (CFG),
      .SLOTS    (DL_SLOTS),
      .seg_req_t(seg_req_t),
      .seg_rsp_t(seg_rsp_t)
  ) u_val (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stored_idx_i   (stored_idx),
      .stored_i       (stored),
      .desc_err_i     (slot_desc_err),
      .busy_i         (busy),
      .val_slot_o     (val_slot),
      .desc_i         (shared_fields(desc)),
      .own_status_i   (own_status),
      .seg_req_o      (seg_req_o),
      .seg_req_valid_o(seg_req_valid_o),
      .seg_req_ready_i(seg_req_ready_i),
      .seg_rsp_i      (seg_rsp_i),
      .seg_rsp_valid_i(seg_rsp_valid_i),
      .seg_rsp_ready_o(seg_rsp_ready_o),
      .seg_take_o     (seg_take),
      /* verilator lint_off PINCONNECTEMPTY */
      .seg_o          (),
      .state_o        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .write_o        (val_write),
      .status_o       (status_q),
      .reject_o       (reject),
      .desc_err_o     (desc_err)
  );

  // JOB TABLE
  wz_ring_state_t [DL_SLOTS-1:0] state;
  logic [DL_SLOTS-1:0][TAG_W-1:0] tags;
  dl_desc_t [DL_SLOTS-1:0] beat_desc;
  dl_desc_t [DL_SLOTS-1:0] slot_desc;
  wz_seg_rsp_t [DL_SLOTS-1:0] slot_seg;
  dl_res_t [DL_SLOTS-1:0] slot_res;
  logic [DL_SLOT_W-1:0] job_slot;
  logic [RING_IDX_W-1:0] job_idx;
  dl_res_t done_res;

  assign job_o = '{slot: job_slot, idx: job_idx};
  assign done_res = '{blocks: done_i.blocks, cause: done_i.cause, out_err: done_i.out_err};

  for (genvar s = 0; s < DL_SLOTS; s++) begin : g_slot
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
      table_q[s].status    = status_e'(state[s].status);
      table_q[s].blocks    = slot_res[s].blocks;
      table_q[s].cause     = slot_res[s].cause;
      table_q[s].out_err   = slot_res[s].out_err;
      table_q[s].desc      = slot_desc[s];
      table_q[s].seg       = slot_seg[s];
    end
  end

  // COMPLETION RECORD
  logic [CMPL_BYTES*8-1:0] record;

  // verilator lint_off UNUSEDSIGNAL
  // The record takes a few fields of the oldest entry.
  always_comb begin
    dl_job_t job;
    status_e final_status;
    logic [7:0] c_field;
    job = table_q[cmpl_slot];
    final_status = job.status;
    if (job.accepted) begin
      if (job.cause == DL_END_PAYLOAD) final_status = ST_PAYLOAD_ERR;
      else if (job.abort_req || job.cause == DL_END_ABORT) final_status = ST_ABORTED;
      else if (job.out_err) final_status = ST_OUTPUT_ERR;
    end
    c_field = (job.status inside {ST_DESC_ERR, ST_BAD_CRC_TYPE, ST_BAD_TBS}) ? '0 : job.seg.c[7:0];
    record = '0;
    record[15:0] = job.desc.tag;
    record[23:16] = final_status;
    record[31:24] = c_field;
    record[39:32] = job.accepted ? job.blocks : '0;
    record[48] = job.abort_req;
    record[95:80] = job.idx;
    record[191:128] = slot_desc_err[cmpl_slot] ? '0 : job.desc.cookie;
  end
  // verilator lint_on UNUSEDSIGNAL

  // RING
  wz_ring_queue #(
      .SLOTS    (DL_SLOTS),
      .ID       (SYS_ID_DLQ),
      .desc_t   (dl_desc_t),
      .info_t   (wz_seg_rsp_t),
      .res_t    (dl_res_t),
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
      .cmpl_start_o (cmpl_start),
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
      .dup_tag_o    (dup_tag),
      .info_valid_i (seg_take),
      .info_data_i  (wz_seg_rsp_t'(seg_rsp_i)),
      .val_write_i  (val_write),
      .val_status_i (status_q),
      .issue_valid_o(job_valid_o),
      .issue_ready_i(job_ready_i),
      .issue_slot_o (job_slot),
      .issue_idx_o  (job_idx),
      .done_valid_i (done_valid_i),
      .done_slot_i  (done_i.slot),
      .done_data_i  (done_res),
      .done_ready_o (done_ready_o),
      .record_i     (record),
      .state_o      (state),
      .desc_o       (slot_desc),
      .info_o       (slot_seg),
      .res_o        (slot_res),
      .axi_req_o    (axi_req_o),
      .axi_rsp_i    (axi_rsp_i)
  );

  // SLOT STATE
  always_comb begin
    slots_o = '0;
    slots_o.busy = busy;
    for (int unsigned s = 0; s < DL_SLOTS; s++) begin
      slots_o.ready[s]    = table_q[s].ready;
      slots_o.accepted[s] = table_q[s].accepted;
      slots_o.abort[s]    = table_q[s].abort_req;
      slots_o.closing[s]  = table_q[s].closing;
    end
  end

  // CONTEXT READ PORTS
  // verilator lint_off UNUSEDSIGNAL
  // Each consumer gets only its own fields of the table entry.
  function automatic wz_dl_src_ctx_t src_fields(dl_job_t job);
    wz_dl_src_ctx_t ctx;
    ctx.payload_addr = job.desc.payload_addr;
    ctx.tbs          = job.desc.tbs_raw[TBS_W-1:0];
    ctx.crc_type     = crc_type_e'(job.desc.crc_type_raw);
    ctx.bg2          = job.desc.bg2;
    ctx.zc           = job.seg.zc;
    ctx.c            = job.seg.c;
    ctx.kp           = job.seg.kp;
    ctx.k            = job.seg.k;
    ctx.l_cb         = job.seg.l_cb;
    return ctx;
  endfunction

  function automatic wz_dl_enc_ctx_t enc_fields(dl_job_t job);
    wz_dl_enc_ctx_t ctx;
    ctx.bg2  = job.desc.bg2;
    ctx.zc   = job.seg.zc;
    ctx.ils  = job.seg.ils;
    ctx.kp   = job.seg.kp;
    ctx.k    = job.seg.k;
    ctx.ncb  = job.seg.ncb;
    ctx.k0   = job.seg.k0;
    ctx.e0   = job.seg.e0;
    ctx.e1   = job.seg.e1;
    ctx.n_e0 = job.seg.n_e0;
    return ctx;
  endfunction

  function automatic wz_dl_rm_ctx_t rm_fields(dl_job_t job);
    wz_dl_rm_ctx_t ctx;
    ctx.bg2       = job.desc.bg2;
    ctx.qm        = job.desc.qm;
    ctx.zc        = job.seg.zc;
    ctx.kp        = job.seg.kp;
    ctx.k         = job.seg.k;
    ctx.ncb       = job.seg.ncb;
    ctx.e0        = job.seg.e0;
    ctx.e1        = job.seg.e1;
    ctx.n_e0      = job.seg.n_e0;
    ctx.g         = job.desc.g_raw[G_W-1:0];
    ctx.out_addr  = job.desc.out_addr;
    ctx.row_start = job.seg.row_start;
    return ctx;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_ctx_o <= '0;
      enc_ctx_o <= '0;
      rm_ctx_o  <= '0;
    end else begin
      src_ctx_o <= src_fields(table_q[src_ctx_slot_i]);
      enc_ctx_o <= enc_fields(table_q[enc_ctx_slot_i]);
      rm_ctx_o  <= rm_fields(table_q[rm_ctx_slot_i]);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) !rst_ni |-> !axi_req_o.ar_valid && !axi_req_o.r_ready &&
                   !axi_req_o.aw_valid && !axi_req_o.w_valid && !axi_req_o.b_ready &&
                   !seg_req_valid_o && !seg_rsp_ready_o && !job_valid_o && !done_ready_o)
  else $error("wz_dlq: handshake output high in reset");
`endif

endmodule
