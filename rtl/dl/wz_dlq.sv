// Downlink job queue with descriptor fetch, validation, job table and completions.
module wz_dlq
  import wz_pkg::*;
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

  typedef enum logic [2:0] {
    V_IDLE,
    V_SEG_REQ,
    V_SEG_RSP,
    V_CHECK,
    V_SUM,
    V_STATUS,
    V_WRITE
  } val_state_e;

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

  dl_job_t [DL_SLOTS-1:0] table_q;
  logic active_q;  // low in reset and its first cycle, holds done_ready_o low

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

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
  logic cmpl_start;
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

  always_comb begin
    busy_count = '0;
    for (int unsigned s = 0; s < DL_SLOTS; s++) begin
      busy_count = busy_count + (DL_SLOT_W + 1)'(table_q[s].busy);
    end
  end

  // DESCRIPTOR FETCH
  logic [DL_SLOT_W-1:0] head_slot;
  logic [DL_SLOTS-1:0] busy;
  logic [DL_SLOTS-1:0] stored;  // descriptor fully received
  logic [DL_SLOTS-1:0] slot_desc_err;  // a beat of the descriptor returned an error
  logic [RING_IDX_W-1:0] stored_idx;  // one past the last descriptor received
  logic beat_valid;
  logic [DL_SLOT_W-1:0] beat_slot;
  logic [1:0] beat_idx;
  logic [SYS_DATA_W-1:0] beat_data;
  logic beat_last;
  logic beat_err;
  axi_req_t fetch_req;

  always_comb begin
    for (int unsigned s = 0; s < DL_SLOTS; s++) begin
      busy[s] = table_q[s].busy;
    end
  end

  wz_ring_fetch #(
      .SLOTS    (DL_SLOTS),
      .DESC_W   (DESC_BYTES * 8),
      .ID       (SYS_ID_DLQ),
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
      .busy_i      (busy),
      .fetch_o     (fetch),
      .head_slot_o (head_slot),
      .axi_req_o   (fetch_req),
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

  // Each beat rewrites the whole descriptor with its own fields replaced.
  dl_desc_t beat_desc;

  // verilator lint_off UNUSEDSIGNAL
  // Address bits 63 to 48 and the unused descriptor words are ignored.
  always_comb begin
    logic [SYS_DATA_W-1:0] data;
    data = beat_data;
    beat_desc = table_q[beat_slot].desc;
    unique case (beat_idx)
      2'd0: begin
        beat_desc.tag = data[15:0];
        beat_desc.crc_type_raw = data[17:16];
        beat_desc.bg2 = data[18];
        beat_desc.lbrm = data[19];
        beat_desc.rv = data[22:21];
        beat_desc.qm = data[27:24];
        beat_desc.layers = data[30:28];
        beat_desc.zc = data[32+:ZC_W];
        beat_desc.tbs_raw = data[95:64];
        beat_desc.g_raw = data[127:96];
      end
      2'd1: begin
        beat_desc.n_ref = data[31:0];
      end
      2'd2: begin
        beat_desc.payload_addr = data[ADDR_W-1:0];
        beat_desc.out_addr = data[64+:ADDR_W];
      end
      2'd3: begin
        beat_desc.cookie = data[127:64];
      end
    endcase
  end
  // verilator lint_on UNUSEDSIGNAL

  // VALIDATION
  val_state_e val_state_q;
  logic [RING_IDX_W-1:0] val_idx_q;  // next job to validate, in ring order
  logic [DL_SLOT_W-1:0] val_slot;
  dl_desc_t desc;
  // verilator lint_off UNUSEDSIGNAL
  // The checks read only some segmentation fields.
  wz_seg_rsp_t seg_q;
  // verilator lint_on UNUSEDSIGNAL
  status_e status_q;
  logic [E_W+CB_W-1:0] g_part0_q;
  logic [E_W+CB_W-1:0] g_part1_q;
  logic g_whole_q;  // the E values add up to G

  assign val_slot = val_idx_q[DL_SLOT_W-1:0];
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

  typedef struct packed {
    wz_seg_bad_t seg;
    logic        align;
    logic        dup_tag;
  } bad_t;

  bad_t bad;
  bad_t bad_q;
  logic [DL_SLOTS-1:0] tag_match;

  always_comb begin
    for (int unsigned s = 0; s < DL_SLOTS; s++) begin
      tag_match[s] = table_q[s].busy && table_q[s].ready && !slot_desc_err[s] &&
          (table_q[s].desc.tag == desc.tag) && (DL_SLOT_W'(s) != val_slot);
    end
    bad.seg = wz_seg_checks(shared_fields(desc), seg_q, CFG.lanes, CFG.max_cb);
    bad.align = (desc.payload_addr[3:0] != '0) || (desc.out_addr[3:0] != '0);
    bad.dup_tag = |tag_match;
  end

  status_e status;

  always_comb begin
    status = ST_OK;
    if (bad_q.seg.crc_type) status = ST_BAD_CRC_TYPE;
    else if (bad_q.seg.tbs) status = ST_BAD_TBS;
    else if (bad_q.seg.zc) status = ST_BAD_ZC;
    else if (bad_q.seg.seg_align) status = ST_BAD_SEG_ALIGN;
    else if (bad_q.seg.too_many_cb) status = ST_TOO_MANY_CB;
    else if (bad_q.seg.qm) status = ST_BAD_QM;
    else if (bad_q.seg.layers) status = ST_BAD_LAYERS;
    else if (bad_q.seg.g_range || !g_whole_q) status = ST_BAD_G;
    else if (bad_q.seg.ncb) status = ST_BAD_NCB;
    else if (bad_q.align) status = ST_BAD_ALIGN;
    else if (bad_q.dup_tag) status = ST_DUP_TAG;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      val_state_q <= V_IDLE;
      val_idx_q <= '0;
      seg_q <= '0;
      bad_q <= '0;
      status_q <= ST_OK;
      g_part0_q <= '0;
      g_part1_q <= '0;
      g_whole_q <= 1'b0;
    end else begin
      unique case (val_state_q)
        V_IDLE: begin
          if (val_idx_q != stored_idx) begin
            if (slot_desc_err[val_slot]) begin
              status_q <= ST_DESC_ERR;
              val_state_q <= V_WRITE;
            end else begin
              val_state_q <= V_SEG_REQ;
            end
          end
        end
        V_SEG_REQ: begin
          if (seg_req_ready_i) begin
            val_state_q <= V_SEG_RSP;
          end
        end
        V_SEG_RSP: begin
          if (seg_rsp_valid_i) begin
            seg_q <= wz_seg_rsp_t'(seg_rsp_i);
            val_state_q <= V_CHECK;
          end
        end
        V_CHECK: begin
          bad_q <= bad;
          g_part0_q <= (E_W + CB_W)'(seg_q.n_e0) * (E_W + CB_W)'(seg_q.e0);
          g_part1_q <= (E_W + CB_W)'(CB_W'(seg_q.c) - seg_q.n_e0) * (E_W + CB_W)'(seg_q.e1);
          val_state_q <= V_SUM;
        end
        V_SUM: begin
          g_whole_q   <= (g_part0_q + g_part1_q == desc.g_raw);
          val_state_q <= V_STATUS;
        end
        V_STATUS: begin
          status_q <= status;
          val_state_q <= V_WRITE;
        end
        V_WRITE: begin
          val_idx_q   <= val_idx_q + 1'b1;
          val_state_q <= V_IDLE;
        end
        default: val_state_q <= V_IDLE;
      endcase
    end
  end

  assign reject   = (val_state_q == V_WRITE) && (status_q != ST_OK) && (status_q != ST_DESC_ERR);
  assign desc_err = (val_state_q == V_WRITE) && (status_q == ST_DESC_ERR);

  always_comb begin
    wz_seg_req_t request;
    request = '0;
    request.slot = SLOT_W'(val_slot);
    request.bg2 = desc.bg2;
    request.crc_type = crc_type_e'(desc.crc_type_raw);
    request.tbs = desc.tbs_raw[TBS_W-1:0];
    request.g = desc.g_raw[G_W-1:0];
    request.qm = desc.qm;
    request.layers = desc.layers;
    request.rv = desc.rv;
    request.lbrm = desc.lbrm;
    request.n_ref = desc.n_ref;
    seg_req_o = seg_req_t'(request);
  end

  assign seg_req_valid_o = (val_state_q == V_SEG_REQ);
  assign seg_rsp_ready_o = (val_state_q == V_SEG_RSP);

  // JOB ISSUE
  logic [RING_IDX_W-1:0] issue_idx_q;  // next job to hand to wz_enc_src or skip
  logic [DL_SLOT_W-1:0] issue_slot;
  logic issue_here;
  logic issue_skip;
  logic issue_fire;

  assign issue_slot = issue_idx_q[DL_SLOT_W-1:0];
  assign issue_here = table_q[issue_slot].busy && table_q[issue_slot].ready &&
      (table_q[issue_slot].idx == issue_idx_q);
  assign issue_skip = issue_here && !table_q[issue_slot].accepted;
  assign job_valid_o = issue_here && table_q[issue_slot].accepted;
  assign issue_fire = job_valid_o && job_ready_i;
  assign job_o = '{slot: issue_slot, idx: issue_idx_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_idx_q <= '0;
    end else if (issue_skip || issue_fire) begin
      issue_idx_q <= issue_idx_q + 1'b1;
    end
  end

  assign done_ready_o = active_q;

  // ABORT
  logic [DL_SLOTS-1:0] abort_match;

  always_comb begin
    for (int unsigned s = 0; s < DL_SLOTS; s++) begin
      abort_match[s] = abort_valid && table_q[s].busy && stored[s] &&
          !slot_desc_err[s] && (table_q[s].desc.tag == abort_tag) && !table_q[s].closing &&
          !(cmpl_start && cmpl_slot == DL_SLOT_W'(s));
    end
  end

  assign abort_found = |abort_match;

  // COMPLETION
  logic [CMPL_BYTES*8-1:0] record;
  logic cmpl_ready;
  addr_t cmpl_addr;
  axi_req_t cmpl_req;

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

  assign cmpl_ready = table_q[cmpl_slot].busy && table_q[cmpl_slot].ready &&
      (table_q[cmpl_slot].idx == cmpl_head) && !table_q[cmpl_slot].closing &&
      (!table_q[cmpl_slot].accepted || table_q[cmpl_slot].done) && !halted;
  assign cmpl_addr = cmpl_base + {27'd0, cmpl_head & ring_mask, 5'd0};

  wz_ring_cmpl #(
      .ID       (SYS_ID_DLQ),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_cmpl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(cmpl_ready),
      .record_i     (record),
      .addr_i       (cmpl_addr),
      .halted_i     (halted),
      .start_o      (cmpl_start),
      .ok_o         (cmpl_ok),
      .fail_o       (cmpl_fail),
      .axi_req_o    (cmpl_req),
      .axi_rsp_i    (axi_rsp_i)
  );

  // SYSTEM PORT
  // The fetch drives only the read channels and the writer only the write
  // channels, each leaving the other half at zero.
  assign axi_req_o = fetch_req | cmpl_req;

  // JOB TABLE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
    end else begin
      for (int unsigned s = 0; s < DL_SLOTS; s++) begin
        // fetch
        if (fetch && head_slot == DL_SLOT_W'(s)) begin
          table_q[s] <= '0;
          table_q[s].busy <= 1'b1;
          table_q[s].idx <= desc_head;
          table_q[s].status <= ST_OK;
        end

        // descriptor beats
        if (beat_valid && beat_slot == DL_SLOT_W'(s)) begin
          table_q[s].desc <= beat_desc;
          if (beat_last && beat_err) begin
            table_q[s].desc.tag <= '0;
          end
        end

        // segmentation result and validation
        if (val_state_q == V_SEG_RSP && seg_rsp_valid_i && val_slot == DL_SLOT_W'(s)) begin
          table_q[s].seg <= wz_seg_rsp_t'(seg_rsp_i);
        end
        if (val_state_q == V_WRITE && val_slot == DL_SLOT_W'(s)) begin
          table_q[s].ready <= 1'b1;
          table_q[s].accepted <= (status_q == ST_OK);
          table_q[s].status <= status_q;
        end

        // issue, done report and abort
        if (issue_fire && issue_slot == DL_SLOT_W'(s)) begin
          table_q[s].issued <= 1'b1;
        end
        if (done_fire && done_i.slot == DL_SLOT_W'(s)) begin
          table_q[s].done <= 1'b1;
          table_q[s].blocks <= done_i.blocks;
          table_q[s].cause <= done_i.cause;
          table_q[s].out_err <= done_i.out_err;
        end
        if (abort_match[s]) begin
          table_q[s].abort_req <= 1'b1;
        end

        // completion
        if (cmpl_start && cmpl_slot == DL_SLOT_W'(s)) begin
          table_q[s].closing <= 1'b1;
        end
        if (cmpl_ok && cmpl_slot == DL_SLOT_W'(s)) begin
          table_q[s].busy <= 1'b0;
          table_q[s].ready <= 1'b0;
          table_q[s].accepted <= 1'b0;
          table_q[s].issued <= 1'b0;
          table_q[s].done <= 1'b0;
          table_q[s].abort_req <= 1'b0;
          table_q[s].closing <= 1'b0;
        end
      end
    end
  end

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
  logic [DL_SLOTS-1:0] older_pending;

  always_comb begin
    for (int unsigned s = 0; s < DL_SLOTS; s++) begin
      older_pending[s] = table_q[s].issued && !table_q[s].done &&
          ((table_q[s].idx - table_q[done_i.slot].idx) >= 16'h8000);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) seg_req_valid_o && !seg_req_ready_i |=> seg_req_valid_o && $stable(
      seg_req_o
  ))
  else $error("wz_dlq: segmentation request dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) val_state_q != V_IDLE |-> table_q[val_slot].busy && stored[val_slot])
  else $error("wz_dlq: validating a slot without a stored descriptor");
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ))
  else $error("wz_dlq: job tag dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_o |-> table_q[issue_slot].accepted && !table_q[issue_slot].issued)
  else $error("wz_dlq: job handed on twice or without acceptance");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i |-> table_q[done_i.slot].busy &&
                   table_q[done_i.slot].accepted && table_q[done_i.slot].issued &&
                   !table_q[done_i.slot].done)
  else $error("wz_dlq: done report for a job that is not in encoding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i |-> older_pending == '0)
  else $error("wz_dlq: done report out of ring order");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_start |-> table_q[cmpl_slot].idx == cmpl_head &&
                   !table_q[cmpl_slot].closing && !halted)
  else $error("wz_dlq: completion out of ring order or repeated");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_ok || cmpl_fail |-> table_q[cmpl_slot].closing)
  else $error("wz_dlq: completion response for a job that is not closing");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cmpl_start && table_q[cmpl_slot].accepted) |-> table_q[cmpl_slot].done)
  else $error("wz_dlq: completion of an accepted job before its done report");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fetch_req & cmpl_req) == '0)
  else $error("wz_dlq: read and write halves of the system port overlap");
  assert property (@(posedge clk_i) !rst_ni |-> !axi_req_o.ar_valid && !axi_req_o.r_ready &&
                   !axi_req_o.aw_valid && !axi_req_o.w_valid && !axi_req_o.b_ready &&
                   !seg_req_valid_o && !seg_rsp_ready_o && !job_valid_o && !done_ready_o)
  else $error("wz_dlq: handshake output high in reset");
`endif

endmodule
