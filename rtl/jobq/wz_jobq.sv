// Job queue with descriptor fetch, validation and the job table.
module wz_jobq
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

  localparam int unsigned BEATS = DESC_BYTES / SYS_STRB_W;
  localparam logic [3:0] DESC_SIZE = 4'($clog2(SYS_STRB_W));

  typedef enum logic [1:0] {
    F_IDLE,
    F_AR,
    F_R
  } fetch_state_e;

  typedef enum logic [2:0] {
    V_IDLE,
    V_SEG_REQ,
    V_SEG_RSP,
    V_CHECK,
    V_SUM,
    V_STATUS,
    V_WRITE
  } val_state_e;

  wz_job_t [NUM_SLOTS-1:0] table_q;
  logic [NUM_SLOTS-1:0] stored_q;  // descriptor fully received
  logic [NUM_SLOTS-1:0] takes_beats_q;
  logic [NUM_SLOTS-1:0] desc_err_q;  // a beat of the descriptor returned an error

  // REGISTER FILE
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

  wz_jobq_regs #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .running_o      (running),
      .desc_base_o    (desc_base),
      .ring_mask_o    (ring_mask),
      .desc_head_o    (desc_head),
      .desc_tail_o    (desc_tail),
      .cmpl_tail_o    (cmpl_tail),
      .fetch_i        (fetch),
      .cmpl_ok_i      (cmpl_ok),
      .cmpl_fail_i    (cmpl_fail),
      .cmpl_fail_idx_i(table_q[cmpl_done_i.slot].idx),
      .reject_i       (reject),
      .desc_err_i     (desc_err),
      .events_i       (events_i),
      .busy_count_i   (busy_count),
      .abort_valid_o  (abort_valid),
      .abort_tag_o    (abort_tag),
      .abort_found_i  (abort_found),
      .regs_o         (regs_o),
      .irq_o          (irq_o)
  );

  always_comb begin
    busy_count = '0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      busy_count = busy_count + (SLOT_W + 1)'(table_q[s].busy);
    end
  end

  assign cmpl_ok   = cmpl_done_valid_i && cmpl_done_i.ok;
  assign cmpl_fail = cmpl_done_valid_i && !cmpl_done_i.ok;

  // DESCRIPTOR FETCH
  fetch_state_e fetch_state_q;
  logic [SLOT_W-1:0] fetch_slot_q;
  logic [1:0] beat_q;
  logic beat_err_q;
  addr_t ar_addr_q;
  logic [SLOT_W-1:0] head_slot;
  logic [RING_IDX_W-1:0] ring_used;
  logic can_fetch;
  logic r_beat;
  logic r_err;
  logic r_done;

  assign head_slot = desc_head[SLOT_W-1:0];
  assign ring_used = desc_head - cmpl_tail;
  assign can_fetch = (fetch_state_q == F_IDLE) && running && (desc_head != desc_tail) &&
      !table_q[head_slot].busy && (ring_used <= ring_mask);
  assign fetch = can_fetch;
  assign r_beat = (fetch_state_q == F_R) && axi_rsp_i.r_valid;
  assign r_err = axi_rsp_i.r.resp[1];
  assign r_done = r_beat && axi_rsp_i.r.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_state_q <= F_IDLE;
      fetch_slot_q <= '0;
      beat_q <= '0;
      beat_err_q <= 1'b0;
      ar_addr_q <= '0;
    end else begin
      unique case (fetch_state_q)
        F_IDLE: begin
          if (can_fetch) begin
            fetch_slot_q <= head_slot;
            ar_addr_q <= desc_base + {26'd0, desc_head & ring_mask, 6'd0};
            beat_q <= '0;
            beat_err_q <= 1'b0;
            fetch_state_q <= F_AR;
          end
        end
        F_AR: begin
          if (axi_rsp_i.ar_ready) begin
            fetch_state_q <= F_R;
          end
        end
        F_R: begin
          if (r_beat) begin
            beat_q <= beat_q + 1'b1;
            beat_err_q <= beat_err_q || r_err;
            if (axi_rsp_i.r.last) begin
              fetch_state_q <= F_IDLE;
            end
          end
        end
      endcase
    end
  end

  always_comb begin
    axi_req_o = '0;
    axi_req_o.ar.id = '0;
    axi_req_o.ar.addr = ar_addr_q;
    axi_req_o.ar.len = 8'(BEATS - 1);
    axi_req_o.ar.size = DESC_SIZE[2:0];
    axi_req_o.ar.burst = BURST_INCR;
    axi_req_o.ar_valid = (fetch_state_q == F_AR);
    axi_req_o.r_ready = (fetch_state_q == F_R);
  end

  // VALIDATION
  val_state_e val_state_q;
  logic [RING_IDX_W-1:0] val_idx_q;  // next job to validate, in ring order
  logic [RING_IDX_W-1:0] stored_idx_q;  // one past the last descriptor received
  // verilator lint_off UNUSEDSIGNAL
  // Validation reads only the fields it checks.
  wz_seg_rsp_t seg_q;
  wz_desc_t desc;
  // verilator lint_on UNUSEDSIGNAL
  logic [SLOT_W-1:0] val_slot;
  status_e status_q;
  logic [E_W+CB_W-1:0] g_part0_q;
  logic [E_W+CB_W-1:0] g_part1_q;

  typedef struct packed {
    wz_seg_bad_t seg;  // segmentation rules shared with the downlink queue
    logic iter;
    logic et;
    logic offset;
    logic align;
    logic dup_tag;
  } bad_t;

  bad_t bad;
  bad_t bad_q;

  assign val_slot = val_idx_q[SLOT_W-1:0];
  assign desc = table_q[val_slot].desc;

  // FIELD CHECKS
  wz_seg_bad_t seg_bad;
  logic [NUM_SLOTS-1:0] tag_match;

  assign seg_bad = wz_seg_checks(desc, seg_q, CFG.lanes, CFG.max_cb);

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      tag_match[s] = table_q[s].busy && table_q[s].ready && (table_q[s].status != ST_DESC_ERR) &&
          (table_q[s].desc.tag == desc.tag) && (SLOT_W'(s) != val_slot);
    end
  end

  always_comb begin
    bad = '0;
    bad.seg = seg_bad;
    bad.iter = (desc.max_iter == '0) || (desc.max_iter > ITER_W'(MAX_ITER));
    bad.et = (desc.et_mode_raw == 2'd3) ||
        (desc.et_mode_raw == ET_CRC && desc.crc_type_raw == CRC_TYPE_NONE);
    bad.offset = (desc.offset_raw > 5'd15);
    bad.align = (desc.harq_base[11:0] != '0) || (desc.out_addr[3:0] != '0) ||
        (desc.rpt_addr[3:0] != '0);
    bad.dup_tag = |tag_match;
  end

  // G is a whole number of QM LAYERS groups exactly when the E values add up to it.
  logic g_whole_q;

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
    else if (bad_q.iter) status = ST_BAD_ITER;
    else if (bad_q.et) status = ST_BAD_ET;
    else if (bad_q.offset) status = ST_BAD_OFFSET;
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
          if (val_idx_q != stored_idx_q) begin
            if (desc_err_q[val_slot]) begin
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
      endcase
    end
  end

  assign reject   = (val_state_q == V_WRITE) && (status_q != ST_OK) && (status_q != ST_DESC_ERR);
  assign desc_err = (val_state_q == V_WRITE) && (status_q == ST_DESC_ERR);

  always_comb begin
    wz_seg_req_t request;
    request = '0;
    request.slot = val_slot;
    request.bg2 = desc.bg2;
    request.crc_type = desc.crc_type;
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

  // Code-block CRC
  crc_sel_e cb_crc_sel;

  always_comb begin
    if (seg_q.c > (CB_W + 2)'('d1)) cb_crc_sel = CRC_SEL_24B;
    else if (desc.crc_type_raw == CRC_TYPE_16) cb_crc_sel = CRC_SEL_16;
    else cb_crc_sel = CRC_SEL_24A;
  end

  // ABORT
  logic [NUM_SLOTS-1:0] abort_match;
  logic [NUM_SLOTS-1:0] closing_now;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      closing_now[s] = table_q[s].closing ||
          (cmpl_start_valid_i && cmpl_start_slot_i == SLOT_W'(s));
      abort_match[s] = abort_valid && table_q[s].busy && stored_q[s] && !desc_err_q[s] &&
          (table_q[s].desc.tag == abort_tag) && !closing_now[s];
    end
  end

  assign abort_found = |abort_match;

  // JOB TABLE
  wz_desc_t beat_desc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
      stored_q <= '0;
      takes_beats_q <= '0;
      desc_err_q <= '0;
      stored_idx_q <= '0;
    end else begin
      if (r_done) begin
        stored_idx_q <= stored_idx_q + 1'b1;
      end

      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        // fetch
        if (fetch && head_slot == SLOT_W'(s)) begin
          table_q[s] <= '0;
          table_q[s].busy <= 1'b1;
          table_q[s].idx <= desc_head;
          table_q[s].status <= ST_OK;
          stored_q[s] <= 1'b0;
          desc_err_q[s] <= 1'b0;
          takes_beats_q[s] <= 1'b0;
        end

        // descriptor beats
        if (r_beat && fetch_slot_q == SLOT_W'(s)) begin
          table_q[s].desc <= beat_desc;
          if (r_done) begin
            stored_q[s]   <= 1'b1;
            desc_err_q[s] <= beat_err_q || r_err;
            if (beat_err_q || r_err) begin
              table_q[s].desc.tag <= '0;
            end
          end
        end

        // segmentation result and validation
        if (val_state_q == V_SEG_RSP && seg_rsp_valid_i && val_slot == SLOT_W'(s)) begin
          table_q[s].seg <= wz_seg_rsp_t'(seg_rsp_i);
        end
        if (val_state_q == V_WRITE && val_slot == SLOT_W'(s)) begin
          table_q[s].ready <= 1'b1;
          table_q[s].accepted <= (status_q == ST_OK);
          table_q[s].status <= status_q;
          table_q[s].cb_crc_sel <= cb_crc_sel;
          table_q[s].offset <= desc.offset_raw[OFFSET_W-1:0];
          table_q[s].et_mode <= et_mode_e'(desc.et_mode_raw);
          takes_beats_q[s] <= (status_q != ST_DESC_ERR) && (status_q != ST_DUP_TAG);
        end

        // stream flags
        if (ing_flags_valid_i && ing_flags_i.slot == SLOT_W'(s) && table_q[s].busy &&
            table_q[s].idx == ing_flags_i.idx) begin
          table_q[s].ing_truncated <= table_q[s].ing_truncated || ing_flags_i.truncated;
          table_q[s].ing_overrun   <= table_q[s].ing_overrun || ing_flags_i.overrun;
          table_q[s].ing_timeout   <= table_q[s].ing_timeout || ing_flags_i.timeout;
        end

        // abort and completion
        if (abort_match[s]) begin
          table_q[s].abort <= 1'b1;
        end
        if (cmpl_start_valid_i && cmpl_start_slot_i == SLOT_W'(s)) begin
          table_q[s].closing <= 1'b1;
        end
        if (cmpl_ok && cmpl_done_i.slot == SLOT_W'(s)) begin
          table_q[s].busy <= 1'b0;
          table_q[s].ready <= 1'b0;
          table_q[s].accepted <= 1'b0;
          takes_beats_q[s] <= 1'b0;
        end
      end
    end
  end

  // Each beat rewrites the whole descriptor with its own fields replaced.
  always_comb begin
    logic [SYS_DATA_W-1:0] data;
    data = axi_rsp_i.r.data;
    beat_desc = table_q[fetch_slot_q].desc;
    unique case (beat_q)
      2'd0: begin
        beat_desc.tag = data[15:0];
        beat_desc.crc_type = crc_type_e'(data[17:16]);
        beat_desc.crc_type_raw = data[17:16];
        beat_desc.bg2 = data[18];
        beat_desc.lbrm = data[19];
        beat_desc.combine = data[20];
        beat_desc.rv = data[22:21];
        beat_desc.qm = data[27:24];
        beat_desc.layers = data[30:28];
        beat_desc.descr_off = data[31];
        beat_desc.zc = data[32+:ZC_W];
        beat_desc.max_iter = data[48+:ITER_W];
        beat_desc.et_mode_raw = data[55:54];
        beat_desc.offset_raw = data[60:56];
        beat_desc.tbs_raw = data[95:64];
        beat_desc.g_raw = data[127:96];
      end
      2'd1: begin
        beat_desc.n_ref   = data[31:0];
        beat_desc.c_init  = data[62:32];
        beat_desc.harq_id = data[79:64];
      end
      2'd2: begin
        beat_desc.harq_base = data[63:0];
        beat_desc.out_addr  = data[127:64];
      end
      2'd3: begin
        beat_desc.rpt_addr = data[63:0];
        beat_desc.cookie   = data[127:64];
      end
    endcase
  end

  // SAME-PAGE WAIT
  // The page compare is registered every cycle. At the validation write it
  // holds the previous cycle, which is the same job and the same pages for
  // every slot that is still validated.
  logic [NUM_SLOTS-1:0] same_page_q;
  logic [NUM_SLOTS-1:0] busy;
  logic [NUM_SLOTS-1:0] ready;
  logic [NUM_SLOTS-1:0] lap;
  logic [NUM_SLOTS-1:0] harq_wait;
  // verilator lint_off UNUSEDSIGNAL
  // The masks are read by the coverage and the benches only.
  logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] harq_mask;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_page_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        same_page_q[s] <= table_q[s].desc.harq_base[ADDR_W-1:12] == desc.harq_base[ADDR_W-1:12];
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      busy[s]  = table_q[s].busy;
      ready[s] = table_q[s].ready;
      lap[s]   = table_q[s].idx[SLOT_W];
    end
  end

  wz_jobq_hmask u_hmask (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .busy_i       (busy),
      .ready_i      (ready),
      .lap_i        (lap),
      .set_valid_i  (val_state_q == V_WRITE),
      .set_slot_i   (val_slot),
      .same_page_i  (same_page_q),
      .fetch_valid_i(fetch),
      .fetch_slot_i (head_slot),
      .done_valid_i (cmpl_ok),
      .done_slot_i  (cmpl_done_i.slot),
      .mask_o       (harq_mask),
      .wait_o       (harq_wait)
  );

  // SLOT STATE
  always_comb begin
    slots_o = '0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      slots_o.accepted[s] = table_q[s].accepted;
      slots_o.abort[s]    = table_q[s].abort;
      slots_o.closing[s]  = table_q[s].closing;
      tags_o[s]           = table_q[s].desc.tag;
    end
    slots_o.busy        = busy;
    slots_o.ready       = ready;
    slots_o.lap         = lap;
    slots_o.takes_beats = takes_beats_q;
    slots_o.harq_wait   = harq_wait;
    slots_o.head        = desc_head;
  end

  // CONTEXT READ PORTS
  // verilator lint_off UNUSEDSIGNAL
  // Each consumer gets only its own fields of the table entry.
  function automatic wz_ing_ctx_t ing_fields(wz_job_t job);
    wz_ing_ctx_t ctx;
    ctx.idx       = job.idx;
    ctx.g         = job.desc.g_raw[G_W-1:0];
    ctx.c_init    = job.desc.c_init;
    ctx.descr_off = job.desc.descr_off;
    ctx.c         = job.seg.c;
    ctx.n_e0      = job.seg.n_e0;
    ctx.e0        = job.seg.e0;
    ctx.e1        = job.seg.e1;
    return ctx;
  endfunction

  function automatic wz_rr_ctx_t rr_fields(wz_job_t job);
    wz_rr_ctx_t ctx;
    ctx.bg2       = job.desc.bg2;
    ctx.qm        = job.desc.qm;
    ctx.zc        = job.seg.zc;
    ctx.kp        = job.seg.kp;
    ctx.k         = job.seg.k;
    ctx.f         = job.seg.f;
    ctx.ncb       = job.seg.ncb;
    ctx.e0        = job.seg.e0;
    ctx.e1        = job.seg.e1;
    ctx.n_e0      = job.seg.n_e0;
    ctx.row_start = job.seg.row_start;
    return ctx;
  endfunction

  function automatic wz_harq_ctx_t harq_fields(wz_job_t job);
    wz_harq_ctx_t ctx;
    ctx.page    = job.desc.harq_base[ADDR_W-1:12];
    ctx.harq_id = job.desc.harq_id;
    ctx.combine = job.desc.combine;
    ctx.bg2     = job.desc.bg2;
    ctx.zc      = job.seg.zc;
    ctx.ncb     = job.seg.ncb;
    ctx.kp      = job.seg.kp;
    return ctx;
  endfunction

  function automatic wz_eng_ctx_t eng_fields(wz_job_t job);
    wz_eng_ctx_t ctx;
    ctx.bg2        = job.desc.bg2;
    ctx.zc         = job.seg.zc;
    ctx.ils        = job.seg.ils;
    ctx.kp         = job.seg.kp;
    ctx.k          = job.seg.k;
    ctx.ncb        = job.seg.ncb;
    ctx.max_iter   = job.desc.max_iter;
    ctx.et_mode    = job.et_mode;
    ctx.offset     = job.offset;
    ctx.crc_en     = (job.desc.crc_type != CRC_TYPE_NONE);
    ctx.cb_crc_sel = job.cb_crc_sel;
    return ctx;
  endfunction

  function automatic wz_out_ctx_t out_fields(wz_job_t job);
    wz_out_ctx_t ctx;
    ctx.c        = job.seg.c;
    ctx.crc_none = (job.desc.crc_type == CRC_TYPE_NONE);
    ctx.kp       = job.seg.kp;
    ctx.l_cb     = job.seg.l_cb;
    ctx.zc       = job.seg.zc;
    ctx.b_bits   = job.seg.b_bits;
    ctx.out_addr = addr_t'(job.desc.out_addr);
    ctx.rpt_addr = addr_t'(job.desc.rpt_addr);
    return ctx;
  endfunction

  function automatic wz_cmpl_ctx_t cmpl_fields(wz_job_t job);
    wz_cmpl_ctx_t ctx;
    ctx.idx           = job.idx;
    ctx.status        = job.status;
    ctx.ing_truncated = job.ing_truncated;
    ctx.ing_overrun   = job.ing_overrun;
    ctx.ing_timeout   = job.ing_timeout;
    ctx.c             = job.seg.c;
    ctx.tag           = job.desc.tag;
    ctx.cookie        = job.desc.cookie;
    return ctx;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ing_ctx_o  <= '0;
      pack_ctx_o <= '0;
      rr_ctx_o   <= '0;
      disp_ctx_o <= '0;
      harq_ctx_o <= '0;
      out_ctx_o  <= '0;
      cmpl_ctx_o <= '0;
    end else begin
      ing_ctx_o  <= ing_fields(table_q[ing_ctx_slot_i]);
      pack_ctx_o <= ing_fields(table_q[pack_ctx_slot_i]);
      rr_ctx_o   <= rr_fields(table_q[rr_ctx_slot_i]);
      disp_ctx_o <= '{c: table_q[disp_ctx_slot_i].seg.c};
      harq_ctx_o <= harq_fields(table_q[harq_ctx_slot_i]);
      out_ctx_o  <= out_fields(table_q[out_ctx_slot_i]);
      cmpl_ctx_o <= cmpl_fields(table_q[cmpl_ctx_slot_i]);
    end
  end

  for (genvar e = 0; e < CFG.engines; e++) begin : g_eng_ctx
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        eng_ctx_o[e] <= '0;
      end else begin
        eng_ctx_o[e] <= eng_fields(table_q[eng_ctx_slot_i[e]]);
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ))
  else $error("wz_jobq: AR dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) seg_req_valid_o && !seg_req_ready_i |=> seg_req_valid_o && $stable(
      seg_req_o
  ))
  else $error("wz_jobq: segmentation request dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.r_valid |-> fetch_state_q == F_R && axi_req_o.r_ready)
  else $error("wz_jobq: read data without an outstanding descriptor read");
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_beat |-> axi_rsp_i.r.id == '0 &&
                   (axi_rsp_i.r.last == (beat_q == 2'(BEATS - 1))))
  else $error("wz_jobq: descriptor burst with a wrong ID or length");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_done_valid_i |-> table_q[cmpl_done_i.slot].busy &&
                   table_q[cmpl_done_i.slot].ready)
  else $error("wz_jobq: completion for a slot without a validated job");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_start_valid_i |-> table_q[cmpl_start_slot_i].ready)
  else $error("wz_jobq: completion start for a slot without a validated job");
  // A flag may name a job that has completed, never one not yet fetched.
  logic [RING_IDX_W-1:0] flag_age;

  assign flag_age = desc_head - ing_flags_i.idx;

  assert property (@(posedge clk_i) disable iff (!rst_ni) ing_flags_valid_i |->
                   (flag_age != '0) && !flag_age[RING_IDX_W-1])
  else $error("wz_jobq: stream flags for a job not yet fetched");
  assert property (@(posedge clk_i) disable iff (!rst_ni) val_state_q != V_IDLE |-> table_q[val_slot].busy && stored_q[val_slot])
  else $error("wz_jobq: validating a slot without a stored descriptor");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch |-> !table_q[head_slot].busy)
  else $error("wz_jobq: fetch into a busy slot");
`endif

endmodule
