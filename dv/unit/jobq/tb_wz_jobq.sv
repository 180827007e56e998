// Directed testbench of the job queue with the segmentation engine attached.
module tb_wz_jobq;
  import wz_pkg::*;

`ifdef LANES
  localparam int unsigned LANES = `LANES;
`else
  localparam int unsigned LANES = 384;
`endif
`ifdef JOB_SLOTS
  localparam int unsigned JOB_SLOTS = `JOB_SLOTS;
`else
  localparam int unsigned JOB_SLOTS = NUM_SLOTS;
`endif
  localparam int unsigned LAP_BIT = $clog2(JOB_SLOTS);  // ring index bit of slots_o.lap
  localparam logic [NUM_SLOTS-1:0] CONFIGURED = NUM_SLOTS'((64'd1 << JOB_SLOTS) - 1);
  localparam wz_cfg_t CFG = '{
      lanes: LANES,
      engines: 2,
      job_slots: JOB_SLOTS,
      max_cb: MAX_CB,
      tag_w: TAG_W,
      sys_id_w: SYS_ID_W,
      harq_id_w: HARQ_ID_W,
      harq_stride: HARQ_STRIDE,
      uci_slots: 4,
      pol_list: 8,
      cells: WZ_CFG_DEFAULT.cells
  };
  localparam longint unsigned WATCHDOG = 200_000;

  // The directed cases keep up to four jobs in flight.
  if (JOB_SLOTS < 4) begin : g_slots_check
    $error("tb_wz_jobq: the directed cases need at least 4 job slots");
  end

  // REGISTER OFFSETS
  localparam logic [11:0] R_ID = 12'h000;
  localparam logic [11:0] R_CTRL = 12'h004;
  localparam logic [11:0] R_STATUS = 12'h008;
  localparam logic [11:0] R_RESTART = 12'h00C;
  localparam logic [11:0] R_DESC_BASE_LO = 12'h010;
  localparam logic [11:0] R_DESC_BASE_HI = 12'h014;
  localparam logic [11:0] R_RING_LOG2 = 12'h018;
  localparam logic [11:0] R_DESC_TAIL = 12'h01C;
  localparam logic [11:0] R_DESC_HEAD = 12'h020;
  localparam logic [11:0] R_CMPL_BASE_LO = 12'h024;
  localparam logic [11:0] R_CMPL_BASE_HI = 12'h028;
  localparam logic [11:0] R_CMPL_HEAD = 12'h02C;
  localparam logic [11:0] R_CMPL_TAIL = 12'h030;
  localparam logic [11:0] R_IRQ_STATUS = 12'h040;
  localparam logic [11:0] R_IRQ_ENABLE = 12'h044;
  localparam logic [11:0] R_FATAL_INDEX = 12'h048;
  localparam logic [11:0] R_ABORT = 12'h050;
  localparam logic [11:0] R_ABORT_STATUS = 12'h054;
  localparam logic [11:0] R_DTX_THRESH = 12'h060;
  localparam logic [11:0] R_TIMEOUT = 12'h064;
  localparam logic [11:0] R_CNT_DONE = 12'h070;
  localparam logic [11:0] R_CNT_REJECTED = 12'h074;
  localparam logic [11:0] R_CNT_DROPPED = 12'h078;
  localparam logic [11:0] R_CNT_BLK_FAIL = 12'h07C;
  localparam logic [11:0] R_CNT_HARQ_ERR = 12'h080;
  localparam logic [11:0] R_SLACK = 12'h090;
  localparam logic [11:0] R_CNT_CMPL = 12'h094;
  localparam logic [11:0] R_CNT_MISS = 12'h098;
  localparam logic [11:0] R_MODE = 12'h0A0;
  localparam logic [11:0] R_TIME = 12'h0A4;
  localparam logic [11:0] R_TIME_DIV = 12'h0A8;
  localparam logic [11:0] R_FATAL_CELL = 12'h0AC;
  localparam logic [11:0] CELL_PAGE = 12'h100;  // cell k's ring registers at k * CELL_PAGE
  localparam int unsigned CELLS = CFG.cells;
  localparam int unsigned IRQ_MODE_ERR = 7;
  localparam int unsigned IRQ_MISS = 8;  // cell k at IRQ_MISS + k
  localparam int unsigned IRQ_CELL_LEVEL = 12;  // cell k above 0 at IRQ_CELL_LEVEL + k

  localparam logic [47:0] DESC_BASE = 48'h0001_2345_6000;
  localparam logic [47:0] CMPL_BASE = 48'h0000_7700_0020;

  // DESCRIPTOR AS SOFTWARE WRITES IT
  typedef struct {
    logic [15:0] tag;
    logic [1:0]  crc;
    logic        bg2;
    logic        lbrm;
    logic        combine;
    logic [1:0]  rv;
    logic [3:0]  qm;
    logic [2:0]  layers;
    logic        descr_off;
    logic [8:0]  zc;
    logic [5:0]  max_iter;
    logic [1:0]  et;
    logic [4:0]  offset;
    logic [31:0] tbs;
    logic [31:0] g;
    logic [31:0] n_ref;
    logic [30:0] c_init;
    logic [15:0] harq_id;
    logic [63:0] harq_base;
    logic [63:0] out_addr;
    logic [63:0] rpt_addr;
    logic [63:0] cookie;
    logic        deadline_valid;
    logic [31:0] deadline;
  } desc_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge

  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  axi_sys_req_t axi_req;
  axi_sys_rsp_t axi_rsp;
  wz_seg_req_t seg_req;
  logic seg_req_valid;
  logic seg_req_ready;
  wz_seg_rsp_t seg_rsp;
  logic seg_rsp_valid;
  logic seg_rsp_ready;
  wz_job_t [NUM_SLOTS-1:0] job_table;  // internal table, read for the field checks
  wz_slot_state_t slots;
  wz_slot_tags_t tags;
  logic [SLOT_W-1:0] ing_ctx_slot;
  wz_ing_ctx_t ing_ctx;
  logic [SLOT_W-1:0] pack_ctx_slot;
  wz_ing_ctx_t pack_ctx;
  logic [SLOT_W-1:0] rr_ctx_slot;
  wz_rr_ctx_t rr_ctx;
  logic [SLOT_W-1:0] disp_ctx_slot;
  wz_disp_ctx_t disp_ctx;
  logic [SLOT_W-1:0] harq_ctx_slot;
  wz_harq_ctx_t harq_ctx;
  logic [SLOT_W-1:0] eng_ctx_slot[CFG.engines];
  wz_eng_ctx_t eng_ctx[CFG.engines];
  logic [SLOT_W-1:0] out_ctx_slot;
  wz_out_ctx_t out_ctx;
  logic [SLOT_W-1:0] cmpl_ctx_slot;
  wz_cmpl_ctx_t cmpl_ctx;
  wz_regs_t regs;
  wz_ing_flags_t ing_flags;
  logic ing_flags_valid;
  wz_events_t events;
  logic [SLOT_W-1:0] cmpl_start_slot;
  logic cmpl_start_valid;
  wz_cmpl_done_t cmpl_done;
  logic cmpl_done_valid;
  logic irq;
  llr_cmd_req_t llr_req;
  llr_cmd_rsp_t llr_rsp;
  wz_ing_stream_t ing_stream;
  logic ing_stream_valid;

  wz_jobq #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .axi_req_t(axi_sys_req_t),
      .axi_rsp_t(axi_sys_rsp_t),
      .seg_req_t(wz_seg_req_t),
      .seg_rsp_t(wz_seg_rsp_t)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .apb_req_i         (apb_req),
      .apb_rsp_o         (apb_rsp),
      .axi_req_o         (axi_req),
      .axi_rsp_i         (axi_rsp),
      .seg_req_o         (seg_req),
      .seg_req_valid_o   (seg_req_valid),
      .seg_req_ready_i   (seg_req_ready),
      .seg_rsp_i         (seg_rsp),
      .seg_rsp_valid_i   (seg_rsp_valid),
      .seg_rsp_ready_o   (seg_rsp_ready),
      .slots_o           (slots),
      .tags_o            (tags),
      .ing_ctx_slot_i    (ing_ctx_slot),
      .ing_ctx_o         (ing_ctx),
      .pack_ctx_slot_i   (pack_ctx_slot),
      .pack_ctx_o        (pack_ctx),
      .rr_ctx_slot_i     (rr_ctx_slot),
      .rr_ctx_o          (rr_ctx),
      .disp_ctx_slot_i   (disp_ctx_slot),
      .disp_ctx_o        (disp_ctx),
      .harq_ctx_slot_i   (harq_ctx_slot),
      .harq_ctx_o        (harq_ctx),
      .eng_ctx_slot_i    (eng_ctx_slot),
      .eng_ctx_o         (eng_ctx),
      .out_ctx_slot_i    (out_ctx_slot),
      .out_ctx_o         (out_ctx),
      .cmpl_ctx_slot_i   (cmpl_ctx_slot),
      .cmpl_ctx_o        (cmpl_ctx),
      .regs_o            (regs),
      .ing_flags_i       (ing_flags),
      .ing_flags_valid_i (ing_flags_valid),
      .events_i          (events),
      .cmpl_start_slot_i (cmpl_start_slot),
      .cmpl_start_valid_i(cmpl_start_valid),
      .cmpl_done_i       (cmpl_done),
      .cmpl_done_valid_i (cmpl_done_valid),
      .m_llr_req_o       (llr_req),
      .m_llr_rsp_i       (llr_rsp),
      .ing_stream_i      (ing_stream),
      .ing_stream_valid_i(ing_stream_valid),
      .irq_o             (irq)
  );

  wz_seg #(
      .CFG  (CFG),
      .req_t(wz_seg_req_t),
      .rsp_t(wz_seg_rsp_t)
  ) u_seg (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (seg_req),
      .req_valid_i(seg_req_valid),
      .req_ready_o(seg_req_ready),
      .rsp_o      (seg_rsp),
      .rsp_valid_o(seg_rsp_valid),
      .rsp_ready_i(seg_rsp_ready)
  );

  assign job_table = dut.u_table.entries;

  always #1ns clk = ~clk;

  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;
  int unsigned seg_requests;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (seg_req_valid && seg_req_ready) seg_requests <= seg_requests + 1;
  end

  // WATCHDOG
  initial begin
    cycle = 0;
    wait (cycle == WATCHDOG);
    $display("watchdog: test still running after %0d cycles", WATCHDOG);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  // CHECKS
  task automatic check(string what, logic [63:0] got, logic [63:0] want);
    if (got === want) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: got 0x%0h, expected 0x%0h", what, got, want);
    end
  endtask

  // RING BOOKKEEPING
  function automatic int unsigned slot_of(int unsigned index);
    return index % JOB_SLOTS;
  endfunction

  function automatic logic lap_of(int unsigned index);
    return 1'((index >> LAP_BIT) & 1);
  endfunction

  // CONTEXT READ PORTS
  // Every port reads a random slot each cycle and must return that slot's
  // fields, as the table stood in the cycle of the read, one cycle later.
  function automatic wz_ing_ctx_t want_ing(wz_job_t job);
    wz_ing_ctx_t ctx;
    ctx = '{
        idx: job.idx,
        g: job.desc.g_raw[G_W-1:0],
        c_init: job.desc.c_init,
        descr_off: job.desc.descr_off,
        c: job.seg.c,
        n_e0: job.seg.n_e0,
        e0: job.seg.e0,
        e1: job.seg.e1
    };
    return ctx;
  endfunction

  function automatic wz_rr_ctx_t want_rr(wz_job_t job);
    wz_rr_ctx_t ctx;
    ctx = '{
        bg2: job.desc.bg2,
        qm: job.desc.qm,
        zc: job.seg.zc,
        kp: job.seg.kp,
        k: job.seg.k,
        f: job.seg.f,
        ncb: job.seg.ncb,
        e0: job.seg.e0,
        e1: job.seg.e1,
        n_e0: job.seg.n_e0,
        row_start: job.seg.row_start
    };
    return ctx;
  endfunction

  function automatic wz_harq_ctx_t want_harq(wz_job_t job);
    wz_harq_ctx_t ctx;
    ctx = '{
        page: job.desc.harq_base[47:12],
        harq_id: job.desc.harq_id,
        combine: job.desc.combine,
        bg2: job.desc.bg2,
        zc: job.seg.zc,
        ncb: job.seg.ncb,
        kp: job.seg.kp
    };
    return ctx;
  endfunction

  function automatic wz_eng_ctx_t want_eng(wz_job_t job);
    wz_eng_ctx_t ctx;
    ctx = '{
        bg2: job.desc.bg2,
        zc: job.seg.zc,
        ils: job.seg.ils,
        kp: job.seg.kp,
        k: job.seg.k,
        ncb: job.seg.ncb,
        max_iter: job.desc.max_iter,
        et_mode: job.et_mode,
        offset: job.offset,
        crc_en: job.desc.crc_type != CRC_TYPE_NONE,
        cb_crc_sel: job.cb_crc_sel
    };
    return ctx;
  endfunction

  function automatic wz_out_ctx_t want_out(wz_job_t job);
    wz_out_ctx_t ctx;
    ctx = '{
        c: job.seg.c,
        crc_none: job.desc.crc_type == CRC_TYPE_NONE,
        kp: job.seg.kp,
        l_cb: job.seg.l_cb,
        zc: job.seg.zc,
        b_bits: job.seg.b_bits,
        out_addr: job.desc.out_addr[47:0],
        rpt_addr: job.desc.rpt_addr[47:0]
    };
    return ctx;
  endfunction

  // Once deadline mode has run, the cell and ring index of a slot come from the scheduler,
  // and the slot fill checks follow them from the posted descriptors.
  function automatic wz_cmpl_ctx_t want_cmpl(wz_job_t job, logic [SLOT_W-1:0] slot);
    wz_cmpl_ctx_t ctx;
    ctx = '{
        idx: job.idx,
        status: job.status,
        ing_truncated: job.ing_truncated,
        ing_overrun: job.ing_overrun,
        ing_timeout: job.ing_timeout,
        c: job.seg.c,
        tag: job.desc.tag,
        cookie: job.desc.cookie,
        cell_id: slots.deadline_mode ? slots.cell_id[slot] : '0,
        ring_idx: dut.inorder_moved_q ? dut.slot_ring_idx[slot] : job.idx,
        deadline_valid: job.desc.deadline_valid,
        deadline: job.desc.deadline
    };
    return ctx;
  endfunction

  logic ctx_hold;  // set by a directed check, all ports then read ctx_held_slot
  logic [SLOT_W-1:0] ctx_held_slot;
  int unsigned ctx_reads;
  int unsigned ctx_errors;
  int unsigned slot_errors;

  task automatic ctx_mismatch(string port, logic [SLOT_W-1:0] slot);
    ctx_errors++;
    failed++;
    if (ctx_errors <= 10)
      $display("FAIL %s context read of slot %0d at cycle %0d", port, slot, cycle);
  endtask

  // SAME-PAGE MASK MODEL
  // The model follows the mask rules from what it sees at the slot vectors
  // and the completion input, with the pages taken from the placed descriptors.
  logic [35:0] page_of[int unsigned];
  logic [NUM_SLOTS-1:0] model_mask[NUM_SLOTS];
  logic [NUM_SLOTS-1:0] busy_seen;
  logic [NUM_SLOTS-1:0] ready_seen;
  logic [NUM_SLOTS-1:0] accepted_seen;
  int unsigned slot_job[NUM_SLOTS];
  int unsigned fetch_count;
  int unsigned wait_cycles;
  int unsigned mask_errors;
  int unsigned ring_errors;
  int unsigned idle_errors;
  int unsigned idle_cycles;
  logic edge_done;
  logic [SLOT_W-1:0] edge_done_slot;
  wz_ing_flags_t edge_flags;
  logic edge_flags_valid;

  always @(posedge clk) begin
    edge_done = cmpl_done_valid && cmpl_done.ok;
    edge_done_slot = cmpl_done.slot;
    edge_flags = ing_flags;
    edge_flags_valid = ing_flags_valid;
  end

  function automatic logic [35:0] job_page(int unsigned index);
    return page_of.exists(index) ? page_of[index] : '0;
  endfunction

  task automatic step_mask_model();
    logic [NUM_SLOTS-1:0] cleared;
    logic [NUM_SLOTS-1:0] validated_now;
    logic [NUM_SLOTS-1:0] row;
    logic want_wait;

    cleared = slots.busy & ~busy_seen;
    if (edge_done) cleared[edge_done_slot] = 1'b1;
    validated_now = slots.ready & ~ready_seen;

    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (slots.busy[s] && !busy_seen[s]) begin
        if (slot_of(fetch_count) != s) begin
          failed++;
          $display("FAIL fetch %0d landed in slot %0d", fetch_count, s);
        end
        slot_job[s] = fetch_count;
        fetch_count++;
      end
    end

    // A staged job is loaded and validated in the cycle it takes its slot, so the clears of
    // the cycle go first and the new rows leave out every slot they clear.
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (cleared[s]) model_mask[s] = '0;
      model_mask[s] &= ~cleared;
    end

    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (s < JOB_SLOTS && validated_now[s] && slots.accepted[s]) begin
        row = '0;
        for (int unsigned j = 0; j < JOB_SLOTS; j++) begin
          row[j] = (j != s) && busy_seen[j] && accepted_seen[j] &&
              !(edge_done && edge_done_slot == SLOT_W'(j)) &&
              job_page(slot_job[j]) == job_page(slot_job[s]);
        end
        model_mask[s] = row;
      end
    end

    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      want_wait = |(model_mask[s] & slots.busy);
      wait_cycles += 32'(want_wait);
      if (slots.harq_wait[s] !== want_wait || dut.u_hmask.mask_q[s] !== model_mask[s]) begin
        mask_errors++;
        failed++;
        if (mask_errors <= 10) begin
          $display("FAIL slot %0d wait %0b mask 0x%0h, expected %0b 0x%0h at cycle %0d", s,
                   slots.harq_wait[s], dut.u_hmask.mask_q[s], want_wait, model_mask[s], cycle);
        end
      end
    end

    busy_seen     = slots.busy;
    ready_seen    = slots.ready;
    accepted_seen = slots.accepted;
  endtask

  // SLOT OCCUPANCY
  // A busy slot holds the job that the fetch count placed there, and the slots
  // past the configured count stay empty.
  task automatic step_ring_checks();
    logic [NUM_SLOTS-1:0] column;

    for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
      if (slots.busy[s] &&
          (job_table[s].idx !== 16'(slot_job[s]) || slots.lap[s] !== lap_of(slot_job[s]))) begin
        ring_errors++;
        failed++;
        if (ring_errors <= 10) begin
          $display("FAIL slot %0d idx 0x%0h lap %0b, expected job %0d lap %0b at cycle %0d", s,
                   job_table[s].idx, slots.lap[s], slot_job[s], lap_of(slot_job[s]), cycle);
        end
      end
    end

    for (int unsigned s = JOB_SLOTS; s < NUM_SLOTS; s++) begin
      for (int unsigned r = 0; r < NUM_SLOTS; r++) column[r] = dut.u_hmask.mask_q[r][s];
      if ({slots.busy[s], slots.ready[s], slots.accepted[s], slots.abort[s], slots.closing[s],
           slots.takes_beats[s], slots.harq_wait[s]} !== '0 || tags[s] !== '0 ||
          job_table[s] !== '0 || dut.u_hmask.mask_q[s] !== '0 || column !== '0) begin
        idle_errors++;
        failed++;
        if (idle_errors <= 10) begin
          $display("FAIL unconfigured slot %0d not idle at cycle %0d", s, cycle);
        end
      end
    end
    if (JOB_SLOTS < NUM_SLOTS) idle_cycles++;
  endtask

  // The checks run at the falling edge, where the table and the ports are stable.
  initial begin
    wz_ing_ctx_t want_ing_ctx;
    wz_ing_ctx_t want_pack_ctx;
    wz_rr_ctx_t want_rr_ctx;
    wz_disp_ctx_t want_disp_ctx;
    wz_harq_ctx_t want_harq_ctx;
    wz_eng_ctx_t want_eng_ctx[CFG.engines];
    wz_out_ctx_t want_out_ctx;
    wz_cmpl_ctx_t want_cmpl_ctx;
    wz_job_t cmpl_read_job;
    logic armed;

    armed = 1'b0;
    ctx_hold = 1'b0;
    ctx_held_slot = '0;
    ctx_reads = 0;
    ctx_errors = 0;
    slot_errors = 0;
    mask_errors = 0;
    ring_errors = 0;
    idle_errors = 0;
    idle_cycles = 0;
    wait_cycles = 0;
    fetch_count = 0;
    busy_seen = '0;
    ready_seen = '0;
    accepted_seen = '0;
    edge_done = 1'b0;
    edge_flags_valid = 1'b0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) model_mask[s] = '0;
    forever begin
      @(negedge clk);

      // read results
      if (armed && rst_n) begin
        ctx_reads++;
        if (ing_ctx !== want_ing_ctx) ctx_mismatch("ingress", ing_ctx_slot);
        if (pack_ctx !== want_pack_ctx) ctx_mismatch("packer", pack_ctx_slot);
        if (rr_ctx !== want_rr_ctx) ctx_mismatch("rate recovery", rr_ctx_slot);
        if (disp_ctx !== want_disp_ctx) ctx_mismatch("dispatch", disp_ctx_slot);
        if (harq_ctx !== want_harq_ctx) ctx_mismatch("harq", harq_ctx_slot);
        for (int unsigned e = 0; e < CFG.engines; e++) begin
          if (eng_ctx[e] !== want_eng_ctx[e])
            ctx_mismatch($sformatf("engine %0d", e), eng_ctx_slot[e]);
        end
        if (out_ctx !== want_out_ctx) ctx_mismatch("output", out_ctx_slot);
        // The completion read also carries a stream flag written at the edge of the read.
        if (edge_flags_valid && edge_flags.slot == cmpl_ctx_slot && cmpl_read_job.busy &&
            cmpl_read_job.idx == edge_flags.idx) begin
          want_cmpl_ctx.ing_truncated |= edge_flags.truncated;
          want_cmpl_ctx.ing_overrun |= edge_flags.overrun;
          want_cmpl_ctx.ing_timeout |= edge_flags.timeout;
        end
        if (cmpl_ctx !== want_cmpl_ctx) ctx_mismatch("completion", cmpl_ctx_slot);
      end

      // slot vectors
      if (rst_n) begin
        for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
          if (slots.busy[s] !== job_table[s].busy || slots.ready[s] !== job_table[s].ready ||
              slots.accepted[s] !== job_table[s].accepted || slots.abort[s] !== job_table[s].abort ||
              slots.closing[s] !== job_table[s].closing ||
              slots.lap[s] !== job_table[s].idx[LAP_BIT] ||
              slots.takes_beats[s] !== (job_table[s].ready && job_table[s].status != ST_DESC_ERR &&
                                        job_table[s].status != ST_DUP_TAG) ||
              tags[s] !== job_table[s].desc.tag) begin
            slot_errors++;
            failed++;
            if (slot_errors <= 10) $display("FAIL slot %0d state vectors at cycle %0d", s, cycle);
          end
        end
      end

      // same-page mask
      if (!rst_n) begin
        fetch_count   = 0;
        busy_seen     = '0;
        ready_seen    = '0;
        accepted_seen = '0;
        for (int unsigned s = 0; s < NUM_SLOTS; s++) model_mask[s] = '0;
      end else begin
        step_mask_model();
        step_ring_checks();
      end

      // next reads
      ing_ctx_slot  = ctx_hold ? ctx_held_slot : SLOT_W'($urandom);
      pack_ctx_slot = ctx_hold ? ctx_held_slot : SLOT_W'($urandom);
      rr_ctx_slot   = ctx_hold ? ctx_held_slot : SLOT_W'($urandom);
      disp_ctx_slot = ctx_hold ? ctx_held_slot : SLOT_W'($urandom);
      harq_ctx_slot = ctx_hold ? ctx_held_slot : SLOT_W'($urandom);
      for (int unsigned e = 0; e < CFG.engines; e++) begin
        eng_ctx_slot[e] = ctx_hold ? ctx_held_slot : SLOT_W'($urandom);
      end
      out_ctx_slot  = ctx_hold ? ctx_held_slot : SLOT_W'($urandom);
      cmpl_ctx_slot = ctx_hold ? ctx_held_slot : SLOT_W'($urandom);

      want_ing_ctx  = want_ing(job_table[ing_ctx_slot]);
      want_pack_ctx = want_ing(job_table[pack_ctx_slot]);
      want_rr_ctx   = want_rr(job_table[rr_ctx_slot]);
      want_disp_ctx = '{c: job_table[disp_ctx_slot].seg.c};
      want_harq_ctx = want_harq(job_table[harq_ctx_slot]);
      for (int unsigned e = 0; e < CFG.engines; e++) begin
        want_eng_ctx[e] = want_eng(job_table[eng_ctx_slot[e]]);
      end
      want_out_ctx = want_out(job_table[out_ctx_slot]);
      cmpl_read_job = job_table[cmpl_ctx_slot];
      want_cmpl_ctx = want_cmpl(cmpl_read_job, cmpl_ctx_slot);
      armed = rst_n;
    end
  end

  // STANDALONE MASK
  // A fetch of a slot that still has bits in its column cannot happen in the
  // job queue, so the column clear on fetch is driven here on its own.
  logic [NUM_SLOTS-1:0] alone_busy;
  logic [NUM_SLOTS-1:0] alone_ready;
  logic [NUM_SLOTS-1:0] alone_accepted;
  logic alone_set;
  logic [SLOT_W-1:0] alone_set_slot;
  logic [NUM_SLOTS-1:0] alone_same_page;
  logic alone_fetch;
  logic [SLOT_W-1:0] alone_fetch_slot;
  logic alone_done;
  logic [SLOT_W-1:0] alone_done_slot;
  logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] alone_mask;
  logic [NUM_SLOTS-1:0] alone_wait;

  wz_jobq_hmask u_hmask_alone (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .busy_i       (alone_busy),
      .ready_i      (alone_ready),
      .accepted_i   (alone_accepted),
      .lap_i        ('0),
      .set_valid_i  (alone_set),
      .set_slot_i   (alone_set_slot),
      .same_page_i  (alone_same_page),
      .fetch_valid_i(alone_fetch),
      .fetch_slot_i (alone_fetch_slot),
      .done_valid_i (alone_done),
      .done_slot_i  (alone_done_slot),
      .mask_o       (alone_mask),
      .wait_o       (alone_wait)
  );

  initial begin
    alone_busy = '0;
    alone_ready = '0;
    alone_accepted = '0;
    alone_set = 1'b0;
    alone_set_slot = '0;
    alone_same_page = '0;
    alone_fetch = 1'b0;
    alone_fetch_slot = '0;
    alone_done = 1'b0;
    alone_done_slot = '0;
  end

  // Slots 1 to 3 are validated on the page of slot 4, slot 3 rejected. Slot 4 is
  // accepted, then slot 1 is fetched while its bit is still set.
  task automatic standalone_mask_checks();
    @(negedge clk);
    alone_busy = 8'b0001_1110;
    alone_ready = 8'b0000_1110;
    alone_accepted = 8'b0000_0110;
    alone_same_page = 8'b0001_1110;
    alone_set = 1'b1;
    alone_set_slot = 3'd4;
    @(negedge clk);
    alone_set = 1'b0;
    alone_ready[4] = 1'b1;
    alone_accepted[4] = 1'b1;
    check("standalone mask after acceptance", 64'(alone_mask[4]), 64'h06);
    check("standalone wait after acceptance", 64'(alone_wait), 64'h10);
    alone_fetch = 1'b1;
    alone_fetch_slot = 3'd1;
    @(negedge clk);
    alone_fetch = 1'b0;
    check("standalone column clear on fetch", 64'(alone_mask[4]), 64'h04);
    check("standalone wait after fetch", 64'(alone_wait), 64'h10);
    alone_done = 1'b1;
    alone_done_slot = 3'd2;
    @(negedge clk);
    alone_done = 1'b0;
    alone_busy[2] = 1'b0;
    alone_ready[2] = 1'b0;
    check("standalone column clear on completion", 64'(alone_mask[4]), 64'h00);
    check("standalone wait after completion", 64'(alone_wait), 64'h00);
    alone_busy     = '0;
    alone_ready    = '0;
    alone_accepted = '0;
  endtask

  // APB MASTER
  // Inputs change at the falling edge and the response is sampled half a phase later.
  logic stray_with_access;

  task automatic apb_access(logic write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata);
    @(negedge clk);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = write;
    apb_req.paddr = addr;
    apb_req.pwdata = wdata;
    apb_req.pstrb = 4'hF;
    @(negedge clk);
    apb_req.penable = 1'b1;
    if (stray_with_access) events.stray_beat = 1'b1;
    #0.5ns;
    if (!apb_rsp.pready) begin
      failed++;
      $display("FAIL apb: PREADY low in the access phase at 0x%0h", addr);
    end
    if (apb_rsp.pslverr) begin
      failed++;
      $display("FAIL apb: PSLVERR at 0x%0h", addr);
    end
    rdata = apb_rsp.prdata;
    @(negedge clk);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    events.stray_beat = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, unused);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    apb_access(1'b0, addr, '0, data);
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] want);
    logic [31:0] value;
    apb_read(addr, value);
    check($sformatf("register 0x%03h", addr), 64'(value), 64'(want));
  endtask

  // MEMORY AND AXI READ SLAVE
  logic [127:0] memory[longint unsigned];
  bit error_beat[longint unsigned];
  logic [47:0] ar_seen[$];

  function automatic logic [127:0] desc_beat(desc_t d, int unsigned beat);
    logic [511:0] image;
    image = '0;
    image[15:0] = d.tag;
    image[17:16] = d.crc;
    image[18] = d.bg2;
    image[19] = d.lbrm;
    image[20] = d.combine;
    image[22:21] = d.rv;
    image[27:24] = d.qm;
    image[30:28] = d.layers;
    image[31] = d.descr_off;
    image[32+:9] = d.zc;
    image[32+16+:6] = d.max_iter;
    image[32+22+:2] = d.et;
    image[32+24+:5] = d.offset;
    image[64+:32] = d.tbs;
    image[96+:32] = d.g;
    image[128+:32] = d.n_ref;
    image[160+:31] = d.c_init;
    image[192+:16] = d.harq_id;
    image[256+:64] = d.harq_base;
    image[320+:64] = d.out_addr;
    image[384+:64] = d.rpt_addr;
    image[448+:64] = d.cookie;
    image[223] = d.deadline_valid;
    image[224+:32] = d.deadline;
    return image[128*beat+:128];
  endfunction

  task automatic place(int unsigned index, desc_t d, int ring_size);
    longint unsigned addr;
    addr = longint'(DESC_BASE) + 64 * (index % ring_size);
    page_of[index] = d.harq_base[47:12];
    for (int unsigned beat = 0; beat < 4; beat++) begin
      memory[(addr>>4)+beat] = desc_beat(d, beat);
      error_beat[(addr>>4)+beat] = 1'b0;
    end
  endtask

  initial begin
    axi_rsp = '0;
    @(posedge rst_n);
    forever begin
      longint unsigned line;
      @(negedge clk);
      axi_rsp.ar_ready = ($urandom_range(0, 2) != 0);
      if (!(axi_req.ar_valid && axi_rsp.ar_ready)) continue;
      ar_seen.push_back(axi_req.ar.addr);
      if (axi_req.ar.id != 0 || axi_req.ar.len != 3 || axi_req.ar.size != 4 ||
          axi_req.ar.burst != BURST_INCR || axi_req.ar.lock || axi_req.ar.cache != 0 ||
          axi_req.ar.prot != 0 || axi_req.ar.qos != 0) begin
        failed++;
        $display("FAIL ar: wrong burst attributes");
      end
      line = longint'(axi_req.ar.addr) >> 4;
      @(negedge clk);
      axi_rsp.ar_ready = 1'b0;
      for (int unsigned beat = 0; beat < 4; beat++) begin
        repeat ($urandom_range(0, 2)) @(negedge clk);
        axi_rsp.r_valid = 1'b1;
        axi_rsp.r.id = '0;
        axi_rsp.r.data = memory.exists(line + beat) ? memory[line+beat] : '0;
        axi_rsp.r.resp = error_beat.exists(line + beat) && error_beat[line+beat] ? RESP_SLVERR :
            RESP_OKAY;
        axi_rsp.r.last = (beat == 3);
        if (!axi_req.r_ready) begin
          failed++;
          $display("FAIL r: RREADY low while a read is outstanding");
        end
        while (!axi_req.r_ready) @(negedge clk);
        @(negedge clk);
        axi_rsp.r_valid = 1'b0;
      end
    end
  end

  // COMPLETION SIDE
  task automatic complete_done(int unsigned index, logic ok);
    repeat (2) @(negedge clk);
    cmpl_done.slot = SLOT_W'(index);
    cmpl_done.ok = ok;
    cmpl_done.miss = cmpl_miss;
    cmpl_done_valid = 1'b1;
    @(negedge clk);
    cmpl_done_valid = 1'b0;
  endtask

  task automatic complete(int unsigned index, logic ok);
    @(negedge clk);
    cmpl_start_slot  = SLOT_W'(index);
    cmpl_start_valid = 1'b1;
    @(negedge clk);
    cmpl_start_valid = 1'b0;
    complete_done(index, ok);
  endtask

  // The completion start is raised with PENABLE, so both meet the same clock edge.
  task automatic abort_at_start(int unsigned index, logic [15:0] tag);
    fork
      apb_write(R_ABORT, 32'h8000_0000 | 32'(tag));
      begin
        repeat (2) @(negedge clk);
        cmpl_start_slot  = SLOT_W'(index);
        cmpl_start_valid = 1'b1;
        @(negedge clk);
        cmpl_start_valid = 1'b0;
      end
    join
  endtask

  task automatic wait_validated(int unsigned index);
    int unsigned slot;
    int unsigned limit;
    slot  = slot_of(index);
    limit = 0;
    while (!(job_table[slot].busy && job_table[slot].ready && job_table[slot].idx == 16'(index))) begin
      @(negedge clk);
      limit++;
      if (limit > 5000) begin
        failed++;
        $display("FAIL job %0d: not validated", index);
        return;
      end
    end
  endtask

  task automatic expect_job(int unsigned index, status_e want, logic [15:0] tag);
    wz_job_t entry;
    wait_validated(index);
    entry = job_table[slot_of(index)];
    check($sformatf("job %0d status", index), 64'(entry.status), 64'(want));
    check($sformatf("job %0d accepted", index), 64'(entry.accepted), 64'(want == ST_OK));
    check($sformatf("job %0d tag", index), 64'(entry.desc.tag), 64'(tag));
    check($sformatf("job %0d idx", index), 64'(entry.idx), 64'(index));
  endtask

  // A base graph 1 job with TBS 4000 and CRC24A, for which TS 38.212 gives C 1, K' 4024 and Zc 192.
  function automatic desc_t good(logic [15:0] tag);
    desc_t d;
    d.tag = tag;
    d.crc = 2'd0;
    d.bg2 = 1'b0;
    d.lbrm = 1'b0;
    d.combine = 1'b0;
    d.rv = 2'd0;
    d.qm = 4'd2;
    d.layers = 3'd1;
    d.descr_off = 1'b0;
    d.zc = 9'd192;
    d.max_iter = 6'd8;
    d.et = 2'd1;
    d.offset = 5'd2;
    d.tbs = 32'd4000;
    d.g = 32'd2000;
    d.n_ref = 32'd0;
    d.c_init = 31'h1234;
    d.harq_id = 16'h55;
    d.harq_base = 64'h0000_0010_0000_0000;
    d.out_addr = 64'h0000_0020_0000_0010;
    d.rpt_addr = 64'h0000_0030_0000_0020;
    d.cookie = 64'hC0DE_0000_0000_0000 | 64'(tag);
    d.deadline_valid = 1'b0;
    d.deadline = '0;
    return d;
  endfunction

  // JOB BATCHES
  // Software never places a descriptor more than the ring size ahead of the jobs it retired.
  int unsigned next_index;
  int unsigned ring_size;
  int unsigned done_count;
  status_e want_status[int unsigned];
  logic [15:0] want_tag[int unsigned];

  task automatic post(desc_t d);
    place(next_index, d, ring_size);
    next_index++;
  endtask

  task automatic ring_doorbell();
    apb_write(R_DESC_TAIL, 32'(next_index));
  endtask

  // Checks the oldest job, completes it and consumes its completion.
  task automatic retire_one();
    if (want_status.exists(done_count)) begin
      expect_job(done_count, want_status[done_count], want_tag[done_count]);
    end else begin
      wait_validated(done_count);
    end
    complete(slot_of(done_count), 1'b1);
    done_count++;
    apb_write(R_CMPL_TAIL, 32'(done_count));
  endtask

  task automatic complete_all_until(int unsigned index);
    while (done_count < index) retire_one();
  endtask

  task automatic post_want(desc_t d, status_e want);
    want_status[next_index] = want;
    want_tag[next_index] = d.tag;
    post(d);
  endtask

  // Older accepted jobs in flight on the page of a job, as slot bits.
  function automatic logic [NUM_SLOTS-1:0] older_on_page(int unsigned index);
    logic [NUM_SLOTS-1:0] mask;
    mask = '0;
    for (int unsigned i = done_count; i < index; i++) begin
      if (want_status[i] == ST_OK && job_page(i) == job_page(index)) mask[slot_of(i)] = 1'b1;
    end
    return mask;
  endfunction

  // Once every fetched job is validated, the table must match the ring bookkeeping. Every job
  // in the posted batch needs an entry in want_status.
  task automatic check_table(string what);
    int unsigned last;
    logic [NUM_SLOTS-1:0] busy;
    logic [NUM_SLOTS-1:0] mask;

    last = next_index - done_count < JOB_SLOTS ? next_index : done_count + JOB_SLOTS;
    for (int unsigned i = done_count; i < last; i++) wait_validated(i);
    expect_reg(R_DESC_HEAD, last);
    expect_reg(R_CMPL_HEAD, done_count);
    expect_reg(R_STATUS, {24'd0, 4'(last - done_count), 1'b0, last == done_count, 2'b01});

    busy = '0;
    for (int unsigned i = done_count; i < last; i++) begin
      busy[slot_of(i)] = 1'b1;
      mask = want_status[i] == ST_OK ? older_on_page(i) : '0;
      check($sformatf("%s, job %0d lap", what, i), 64'(slots.lap[slot_of(i)]), 64'(lap_of(i)));
      check($sformatf("%s, job %0d mask", what, i), 64'(dut.u_hmask.mask_q[slot_of(i)]),
            64'(mask));
      check($sformatf("%s, job %0d wait", what, i), 64'(slots.harq_wait[slot_of(i)]),
            64'(|mask));
      ctx_held_slot = SLOT_W'(slot_of(i));
      ctx_hold = 1'b1;
      repeat (3) @(negedge clk);
      check($sformatf("%s, job %0d completion read", what, i), 64'(cmpl_ctx.idx), 64'(16'(i)));
      ctx_hold = 1'b0;
    end
    check($sformatf("%s, busy slots", what), 64'(slots.busy), 64'(busy));
  endtask

  task automatic run_batch(desc_t list[$], status_e want[$]);
    foreach (list[i]) begin
      while (next_index - done_count >= ring_size) retire_one();
      want_status[next_index] = want[i];
      want_tag[next_index] = list[i].tag;
      post(list[i]);
      ring_doorbell();
    end
    complete_all_until(next_index);
  endtask

  // CELL PAGES
  logic cmpl_miss;  // miss bit of the next completion report
  longint unsigned release_cycle;

  function automatic logic [11:0] cell_reg(int unsigned k, logic [11:0] offset);
    return 12'(k) * CELL_PAGE + offset;
  endfunction

  // Pages 1 and up hold only the ring registers of their cell, SLACK and the two counters.
  task automatic cell_page_reset_checks();
    logic [11:0] ring_regs[$] = '{
        R_CTRL,
        R_DESC_BASE_LO,
        R_DESC_BASE_HI,
        R_RING_LOG2,
        R_DESC_TAIL,
        R_DESC_HEAD,
        R_CMPL_BASE_LO,
        R_CMPL_BASE_HI,
        R_CMPL_HEAD,
        R_CMPL_TAIL,
        R_CNT_CMPL,
        R_CNT_MISS
    };
    logic [11:0] shared_regs[$] = '{
        R_ID,
        R_RESTART,
        R_IRQ_STATUS,
        R_IRQ_ENABLE,
        R_FATAL_INDEX,
        R_ABORT_STATUS,
        R_DTX_THRESH,
        R_TIMEOUT,
        R_CNT_DONE,
        R_CNT_REJECTED,
        R_CNT_DROPPED,
        R_CNT_BLK_FAIL,
        R_CNT_HARQ_ERR,
        R_MODE,
        R_TIME,
        R_TIME_DIV,
        R_FATAL_CELL
    };
    logic [31:0] value;

    for (int unsigned k = 0; k < CELLS; k++) begin
      foreach (ring_regs[i]) expect_reg(cell_reg(k, ring_regs[i]), 0);
      expect_reg(cell_reg(k, R_SLACK), SLACK_RESET);
      if (k > 0) begin
        expect_reg(cell_reg(k, R_STATUS), 32'h4);
        foreach (shared_regs[i]) expect_reg(cell_reg(k, shared_regs[i]), 0);
      end
    end
    for (int unsigned k = CELLS; k < 8; k++) begin
      expect_reg(cell_reg(k, R_SLACK), 0);
      expect_reg(cell_reg(k, R_CTRL), 0);
    end
    expect_reg(R_MODE, 32'h100);
    expect_reg(R_TIME_DIV, 0);
    expect_reg(R_FATAL_CELL, 0);
    check("deadline mode after reset", 64'(regs.deadline_mode), 0);
    check("m_llr_req idle after reset", 64'(slots.requested | slots.cancelled | slots.dl_abort), 0);

    // TIME starts at 0 and advances every cycle with TIME_DIV 0. The read data is taken in
    // the setup phase, one cycle before the access phase that returns it.
    apb_read(R_TIME, value);
    check("TIME counts cycles from reset",
          64'((cycle - release_cycle) - 64'(value) inside {[1 : 4]}), 1);
  endtask

  // Every page keeps its own values, and the shared offsets of pages 1 and up ignore writes.
  task automatic cell_page_rw_checks();
    for (int unsigned k = 1; k < CELLS; k++) begin
      apb_write(cell_reg(k, R_DESC_BASE_LO), 32'hFFFF_FFFF - k);
      apb_write(cell_reg(k, R_DESC_BASE_HI), 32'hFFFF_0000 + k);
      apb_write(cell_reg(k, R_CMPL_BASE_LO), 32'h1234_5678 + k);
      apb_write(cell_reg(k, R_CMPL_BASE_HI), 32'h0000_0100 + k);
      apb_write(cell_reg(k, R_RING_LOG2), 32'(k + 4));
      apb_write(cell_reg(k, R_DESC_TAIL), 32'h1_0000 + k);
      apb_write(cell_reg(k, R_CMPL_TAIL), 32'h1_0000);
      apb_write(cell_reg(k, R_SLACK), 32'hFFFF_FFF0 + k);
      apb_write(cell_reg(k, R_CNT_CMPL), 32'hFFFF_FFFF);
      apb_write(cell_reg(k, R_CNT_MISS), 32'hFFFF_FFFF);
      apb_write(cell_reg(k, R_DESC_HEAD), 32'hFFFF_FFFF);
      apb_write(cell_reg(k, R_CMPL_HEAD), 32'hFFFF_FFFF);
      apb_write(cell_reg(k, R_IRQ_ENABLE), 32'hFFFF_FFFF);
      apb_write(cell_reg(k, R_DTX_THRESH), 32'hFFFF_FFFF);
      apb_write(cell_reg(k, R_TIME_DIV), 32'hFFFF_FFFF);
      apb_write(cell_reg(k, R_MODE), 32'hFFFF_FFFF);
      apb_write(cell_reg(k, R_ABORT), 32'h8000_0000);
    end
    for (int unsigned k = 1; k < CELLS; k++) begin
      expect_reg(cell_reg(k, R_DESC_BASE_LO), (32'hFFFF_FFFF - k) & 32'hFFFF_FFC0);
      expect_reg(cell_reg(k, R_DESC_BASE_HI), 32'h0000_0000 + k);
      expect_reg(cell_reg(k, R_CMPL_BASE_LO), (32'h1234_5678 + k) & 32'hFFFF_FFE0);
      expect_reg(cell_reg(k, R_CMPL_BASE_HI), 32'h0000_0100 + k);
      expect_reg(cell_reg(k, R_RING_LOG2), 32'(k + 4));
      expect_reg(cell_reg(k, R_DESC_TAIL), k);
      expect_reg(cell_reg(k, R_CMPL_TAIL), 0);
      expect_reg(cell_reg(k, R_SLACK), (32'hFFFF_FFF0 + k) & 32'h3FFF_FFFF);
      expect_reg(cell_reg(k, R_CNT_CMPL), 0);
      expect_reg(cell_reg(k, R_CNT_MISS), 0);
      expect_reg(cell_reg(k, R_DESC_HEAD), 0);
      expect_reg(cell_reg(k, R_CMPL_HEAD), 0);
      expect_reg(cell_reg(k, R_IRQ_ENABLE), 0);
      check($sformatf("cell %0d rings hidden in in-order mode", k),
            64'({regs.cmpl_base[k], regs.ring_mask[k]}), 0);
      apb_write(R_MODE, 1);
      check($sformatf("cell %0d completion base to the units", k), 64'(regs.cmpl_base[k]),
            {16'd0, 16'h0100 + 16'(k), (32'h1234_5678 + k) & 32'hFFFF_FFE0});
      check($sformatf("cell %0d ring mask to the units", k), 64'(regs.ring_mask[k]),
            64'((1 << (k + 4)) - 1));
      apb_write(R_MODE, 0);
    end
    expect_reg(R_IRQ_ENABLE, 0);
    expect_reg(R_DTX_THRESH, 0);
    expect_reg(R_TIME_DIV, 0);
    expect_reg(R_MODE, 32'h100);
    expect_reg(R_ABORT_STATUS, 0);
    expect_reg(R_DESC_BASE_LO, 0);
    expect_reg(R_SLACK, SLACK_RESET);

    // completion level of a cell above 0, with and without its CMPL_IE
    for (int unsigned k = 1; k < CELLS; k++) begin
      apb_write(cell_reg(k, R_CMPL_TAIL), 5);
      expect_reg(R_IRQ_STATUS, 32'(1) << (IRQ_CELL_LEVEL + k));
      apb_write(R_IRQ_STATUS, 32'hFFFF_FFFF);
      expect_reg(R_IRQ_STATUS, 32'(1) << (IRQ_CELL_LEVEL + k));
      repeat (2) @(negedge clk);
      check($sformatf("cell %0d level without CMPL_IE", k), 64'(irq), 0);
      apb_write(cell_reg(k, R_CTRL), 32'h2);
      repeat (2) @(negedge clk);
      check($sformatf("cell %0d level with CMPL_IE", k), 64'(irq), 1);
      apb_write(cell_reg(k, R_CMPL_TAIL), 0);
      repeat (2) @(negedge clk);
      check($sformatf("cell %0d level cleared", k), 64'(irq), 0);
      apb_write(cell_reg(k, R_CTRL), 0);
      apb_write(cell_reg(k, R_SLACK), SLACK_RESET);
      apb_write(cell_reg(k, R_RING_LOG2), 0);
      apb_write(cell_reg(k, R_DESC_TAIL), 0);
    end
    expect_reg(R_IRQ_STATUS, 0);
  endtask

  // MODE is written only while every cell is disabled and the block holds no job.
  task automatic mode_checks();
    logic [31:0] ctrl;

    apb_read(R_CTRL, ctrl);
    apb_write(R_IRQ_STATUS, 32'hFFFF_FFFF);
    apb_write(R_IRQ_ENABLE, 32'(1) << IRQ_MODE_ERR);
    expect_reg(R_IRQ_ENABLE, 32'(1) << IRQ_MODE_ERR);
    expect_reg(R_MODE, {23'd0, !ctrl[0], 8'd0});
    if (ctrl[0]) begin
      apb_write(R_MODE, 1);
      expect_reg(R_MODE, 0);
      check("mode change while a cell is enabled", 64'(regs.deadline_mode), 0);
      expect_reg(R_IRQ_STATUS, 32'(1) << IRQ_MODE_ERR);
      repeat (2) @(negedge clk);
      check("irq for MODE_ERR", 64'(irq), 1);
      apb_write(R_IRQ_STATUS, 32'(1) << IRQ_MODE_ERR);
      repeat (2) @(negedge clk);
      check("irq after clearing MODE_ERR", 64'(irq), 0);
    end
    for (int unsigned k = 1; k < CELLS; k++) begin
      apb_write(cell_reg(k, R_CTRL), 1);
      expect_reg(R_MODE, 0);
      apb_write(R_MODE, 1);
      check($sformatf("mode change while cell %0d is enabled", k), 64'(regs.deadline_mode), 0);
      expect_reg(R_IRQ_STATUS, 32'(1) << IRQ_MODE_ERR);
      apb_write(R_IRQ_STATUS, 32'(1) << IRQ_MODE_ERR);
      apb_write(cell_reg(k, R_CTRL), 0);
    end
    apb_write(R_CTRL, 0);
    expect_reg(R_MODE, 32'h100);
    apb_write(R_MODE, 32'hFFFF_FFFF);
    expect_reg(R_MODE, 32'h101);
    check("deadline mode to the units", 64'({regs.deadline_mode, slots.deadline_mode}), 3);
    apb_write(R_MODE, 0);
    expect_reg(R_MODE, 32'h100);
    check("in-order mode to the units", 64'({regs.deadline_mode, slots.deadline_mode}), 0);
    expect_reg(R_IRQ_STATUS, 0);
    apb_write(R_IRQ_ENABLE, 0);
    apb_write(R_CTRL, ctrl);
  endtask

  // TIME advances by one every TIME_DIV + 1 cycles, from the value software writes.
  task automatic time_checks();
    int unsigned changes;
    logic [31:0] start;
    logic [31:0] after;

    apb_write(R_TIME_DIV, 32'hFFFF_0003);
    expect_reg(R_TIME_DIV, 32'h0003);
    apb_write(R_TIME, 32'hFFFF_FFF0);
    changes = 0;
    @(negedge clk);
    for (int unsigned i = 0; i < 400; i++) begin
      @(negedge clk);
      changes += 32'(dut.time_change);
    end
    check("TIME changes with TIME_DIV 3", 64'(changes), 100);
    apb_read(R_TIME, after);
    check("TIME wrapped past zero", 64'(after inside {[32'd80 : 32'd90]}), 1);
    check("TIME to the units", 64'((regs.time_now - after) inside {[0 : 1]}), 1);

    apb_write(R_TIME_DIV, 9);
    apb_read(R_TIME, start);
    repeat (200) @(negedge clk);
    apb_read(R_TIME, after);
    check("TIME with TIME_DIV 9", 64'((after - start) inside {[32'd20 : 32'd21]}), 1);

    // a write is a change of TIME even without a tick
    apb_write(R_TIME_DIV, 16'hFFFF);
    changes = 0;
    fork
      apb_write(R_TIME, 32'h7FFF_FFFF);
      repeat (4) begin
        @(negedge clk);
        changes += 32'(dut.time_change);
      end
    join
    check("TIME write is a change", 64'(changes), 1);
    expect_reg(R_TIME, 32'h7FFF_FFFF);
    apb_write(R_TIME_DIV, 0);
  endtask

  // DEADLINE MODE
  // Cell k has its descriptor ring at DL_DESC_BASE + k * DL_CELL_STRIDE and eight entries.
  localparam logic [47:0] DL_DESC_BASE = 48'h0002_0000_0000;
  localparam logic [47:0] DL_CMPL_BASE = 48'h0003_0000_0000;
  localparam longint unsigned DL_CELL_STRIDE = 64'h1_0000;
  localparam int unsigned DL_RING = 8;
  localparam int unsigned STAGING_BOUND = 400;
  localparam int unsigned LATE_BOUND = 16;
  localparam int unsigned CANCEL_LATE_BOUND = 20;
  localparam int unsigned CANCEL_ABORT_BOUND = 8;

  typedef struct {
    logic [15:0] tag;
    int unsigned cell_id;
    int unsigned ring_idx;
    logic [31:0] key;
    logic        no_stream;  // rejected or aborted while staged
    status_e     status;
  } dl_job_t;

  typedef struct {
    logic [15:0] tag;
    logic [1:0]  cell_id;
    logic        cancel;
    longint unsigned cycle;
  } llr_word_t;

  int unsigned cell_next[MAX_CELLS];  // next ring index each cell posts
  int unsigned cell_done[MAX_CELLS];  // completions each cell has consumed
  int unsigned cell_first[MAX_CELLS];  // ring index of the first job in deadline mode
  dl_job_t cell_jobs[MAX_CELLS][$];  // posted, not yet in the table, in ring order
  dl_job_t job_of_seq[int unsigned];
  llr_word_t llr_words[$];
  int unsigned dl_done_seq;
  int unsigned last_move_cell;
  logic order_checked;  // the model checks the choice of every move
  int unsigned order_checks;
  logic hold_streams;  // the source holds the first beat of every requested stream
  logic dl_active;
  bit began_seq[int unsigned];  // the stream of the job began, by job sequence
  bit ended_seq[int unsigned];
  logic [NUM_SLOTS-1:0] dl_busy_seen;
  int unsigned staging_max;
  longint unsigned last_val_cycle;  // validation is one job at a time, so a job waits for it
  int unsigned staging_count;
  longint unsigned last_beat_cycle[int unsigned];
  logic [15:0] ar_cells[$];  // cell of every staging fetch, in order
  int unsigned rr_checks;

  function automatic logic [47:0] cell_desc_base(int unsigned k);
    return DL_DESC_BASE + 48'(k * DL_CELL_STRIDE);
  endfunction

  function automatic logic [47:0] cell_cmpl_base(int unsigned k);
    return DL_CMPL_BASE + 48'(k * DL_CELL_STRIDE);
  endfunction

  // A job good for the cell, tag {cell, ring index}, on HARQ page 0 so that the mask model
  // of the bench needs no page for it.
  function automatic desc_t cell_job(int unsigned k, logic dv, logic [31:0] deadline);
    desc_t d;
    d = good({2'(k), 14'(cell_next[k] + 16'h100)});
    d.harq_base = '0;
    d.deadline_valid = dv;
    d.deadline = deadline;
    return d;
  endfunction

  // Posts one descriptor in a cell, with the key and status the job must get.
  task automatic post_cell(int unsigned k, desc_t d, status_e want, logic [31:0] key,
                           logic ring = 1'b1);
    longint unsigned addr;
    dl_job_t job;
    addr = longint'(cell_desc_base(k)) + 64 * (cell_next[k] % DL_RING);
    for (int unsigned beat = 0; beat < 4; beat++) begin
      memory[(addr>>4)+beat] = desc_beat(d, beat);
      error_beat[(addr>>4)+beat] = 1'b0;
    end
    job = '{tag: d.tag, cell_id: k, ring_idx: cell_next[k], key: key, no_stream: want != ST_OK,
            status: want};
    cell_jobs[k].push_back(job);
    cell_next[k]++;
    if (ring) apb_write(cell_reg(k, R_DESC_TAIL), 32'(cell_next[k]));
  endtask

  // The choice the scheduler must make among the validated heads.
  function automatic int dl_pick(logic blocked);
    int best;
    best = -1;
    for (int unsigned step = 1; step <= CELLS; step++) begin
      int unsigned k;
      logic eligible;
      k = (last_move_cell + step) % CELLS;
      eligible = cell_jobs[k].size() > 0 && (cell_jobs[k][0].no_stream || !blocked);
      if (!eligible) continue;
      if (best < 0) best = int'(k);
      else if (cell_jobs[k][0].no_stream && !cell_jobs[best][0].no_stream) best = int'(k);
      else if (cell_jobs[k][0].no_stream == cell_jobs[best][0].no_stream &&
               !cell_jobs[k][0].no_stream &&
               $signed(cell_jobs[k][0].key - cell_jobs[best][0].key) < 0)
        best = int'(k);
    end
    return best;
  endfunction

  // SLOT FILL MONITOR
  // Every job that takes a slot is the head of its cell, in ring order, with the cell and ring
  // index of its descriptor. With order_checked set it is also the scheduler's choice.
  logic blocked_seen;

  always @(negedge clk) begin
    if (!rst_n || !dl_active) begin
      dl_busy_seen = '0;
    end else begin
      for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
        if (slots.busy[s] && slots.ready[s] && !dl_busy_seen[s]) begin
          int unsigned k;
          int want;
          k = slots.cell_id[s];
          if (cell_jobs[k].size() == 0 || cell_jobs[k][0].tag !== job_table[s].desc.tag) begin
            failed++;
            $display("FAIL slot %0d took tag 0x%0h of cell %0d, not the head of the cell", s,
                     job_table[s].desc.tag, k);
          end else begin
            check($sformatf("ring index of job 0x%0h", job_table[s].desc.tag),
                  64'(dut.slot_ring_idx[s]), 64'(16'(cell_jobs[k][0].ring_idx)));
            check($sformatf("status of job 0x%0h", job_table[s].desc.tag),
                  64'(job_table[s].status), 64'(cell_jobs[k][0].status));
            if (order_checked) begin
              want = dl_pick(blocked_seen);
              order_checks++;
              check($sformatf("cell chosen for sequence %0d", job_table[s].idx), 64'(k),
                    64'(want));
            end
            if (!cell_jobs[k][0].no_stream) last_move_cell = k;
            job_of_seq[job_table[s].idx] = cell_jobs[k].pop_front();
          end
        end
      end
      dl_busy_seen = slots.busy & slots.ready;  // an in-order job is validated after its fetch
      blocked_seen = 1'b0;
      for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
        if (slots.busy[s] && slots.requested[s] && !slots.abort[s] &&
            !began_seq.exists(job_table[s].idx))
          blocked_seen = 1'b1;
      end
    end
  end

  // REQUEST PORT MONITOR
  // At most one requested job waits for its stream when a request leaves.
  always @(posedge clk) begin
    if (rst_n && llr_req.tvalid && llr_rsp.tready) begin
      llr_words.push_back('{tag: llr_req.tdata, cell_id: llr_req.tdest, cancel: llr_req.tuser,
                            cycle: cycle});
      if (!llr_req.tuser) begin
        int unsigned waiting;
        waiting = 0;
        for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
          if (slots.busy[s] && slots.requested[s] && !began_seq.exists(job_table[s].idx) &&
              !slots.cancelled[s] && tags[s] != llr_req.tdata)
            waiting++;
        end
        if (waiting != 0) begin
          failed++;
          $display("FAIL request for 0x%0h with %0d other requested jobs waiting", llr_req.tdata,
                   waiting);
        end
      end
    end
  end

  // STAGING BOUND
  // From the last read beat of a staged descriptor to its validation, which makes it eligible
  // once it is the head of its cell.
  always @(posedge clk) begin
    if (rst_n && slots.deadline_mode) begin
      if (dut.u_stage.beat_valid && dut.u_stage.beat_last) begin
        last_beat_cycle[dut.u_stage.beat_entry] = cycle;
      end
      if (dut.u_stage.val_write && last_beat_cycle.exists(dut.u_stage.val_entry)) begin
        int unsigned took;
        longint unsigned start;
        start = last_beat_cycle[dut.u_stage.val_entry];
        if (last_val_cycle > start) start = last_val_cycle;
        took = int'(cycle - start) + 1;
        last_val_cycle = cycle;
        staging_count++;
        if (took > staging_max) staging_max = took;
        last_beat_cycle.delete(dut.u_stage.val_entry);
      end
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        ar_cells.push_back(16'((longint'(axi_req.ar.addr) - longint'(DL_DESC_BASE)) /
                               DL_CELL_STRIDE));
      end
    end
  end

  // SOURCE AND COMPLETION
  // The source begins a requested stream a few cycles after its request unless held, ends it
  // a few cycles later, and answers a cancel by ending the stream. Completions follow the job
  // sequence once a job's stream has ended or when it takes none.
  task automatic stream_event(int unsigned s, int unsigned seq, logic first, logic last);
    @(negedge clk);
    ing_stream = '{slot: SLOT_W'(s), first: first, last: last};
    ing_stream_valid = 1'b1;
    @(negedge clk);
    ing_stream_valid = 1'b0;
    if (first) began_seq[seq] = 1'b1;
    if (last) ended_seq[seq] = 1'b1;
  endtask

  task automatic source_step();
    for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
      int unsigned seq;
      seq = job_table[s].idx;
      if (slots.busy[s] && slots.requested[s] && dut.u_sched.sent_q[s]) begin
        if (!began_seq.exists(seq) && (!hold_streams || slots.cancelled[s])) begin
          repeat ($urandom_range(2, 6)) @(negedge clk);
          stream_event(s, seq, 1'b1, slots.cancelled[s]);
        end else if (began_seq.exists(seq) && !ended_seq.exists(seq)) begin
          repeat ($urandom_range(2, 6)) @(negedge clk);
          stream_event(s, seq, 1'b0, 1'b1);
        end
      end
    end
  endtask

  logic [NUM_SLOTS-1:0] fail_next;  // the next completion of the slot gets SLVERR

  task automatic completer_step();
    logic ok;
    int unsigned s;
    dl_job_t job;
    s = slot_of(dl_done_seq);
    if (!(slots.busy[s] && slots.ready[s] && job_table[s].idx == 16'(dl_done_seq))) return;
    if (slots.requested[s] && !ended_seq.exists(dl_done_seq)) return;
    if (!job_of_seq.exists(dl_done_seq)) return;
    if (!regs.rings_running) return;
    job = job_of_seq[dl_done_seq];
    ok = !fail_next[s];
    fail_next[s] = 1'b0;
    cmpl_miss = slots.dl_abort[s];
    complete(s, ok);
    cmpl_miss = 1'b0;
    if (!ok) return;
    dl_done_seq++;
    cell_done[job.cell_id]++;
  endtask

  task automatic dl_background();
    fork
      while (dl_active) begin
        @(negedge clk);
        source_step();
      end
      while (dl_active) begin
        @(negedge clk);
        completer_step();
      end
    join_none
  endtask

  task automatic wait_cells_done(int unsigned limit = 20000);
    int unsigned waited;
    waited = 0;
    while (dl_done_seq != 32'(slots.head) || staged_jobs() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        failed++;
        $display("FAIL deadline jobs not completed: sequence %0d of %0d", dl_done_seq,
                 slots.head);
        return;
      end
    end
  endtask

  function automatic int unsigned staged_jobs();
    int unsigned count;
    count = 0;
    for (int unsigned k = 0; k < CELLS; k++) count += cell_jobs[k].size();
    return count;
  endfunction

  function automatic int find_slot(logic [15:0] tag);
    for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
      if (slots.busy[s] && tags[s] == tag) return int'(s);
    end
    return -1;
  endfunction

  task automatic wait_slot(logic [15:0] tag, output int slot);
    int unsigned waited;
    waited = 0;
    slot = find_slot(tag);
    while (slot < 0 && waited < 5000) begin
      @(negedge clk);
      waited++;
      slot = find_slot(tag);
    end
    if (slot < 0) begin
      failed++;
      $display("FAIL job 0x%0h never took a slot", tag);
    end
  endtask

  // Waits until the cell queues of the bench have at most the given number of jobs left.
  task automatic wait_slot_count(int unsigned left);
    int unsigned waited;
    waited = 0;
    while (staged_jobs() > left && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
  endtask

  function automatic int find_word(logic [15:0] tag, logic cancel);
    foreach (llr_words[i]) begin
      if (llr_words[i].tag == tag && llr_words[i].cancel == cancel) return i;
    end
    return -1;
  endfunction

  // Cycles from now until the slot has its abort bit, at most limit.
  task automatic cycles_to_abort(int slot, int unsigned limit, output int unsigned took);
    took = 0;
    while (!slots.abort[slot] && took <= limit) begin
      @(posedge clk);
      #0.1ns;
      took++;
    end
  endtask

  // Cycles from now until a word for the tag leaves on m_llr_req.
  task automatic cycles_to_word(logic [15:0] tag, logic cancel, int unsigned limit,
                                output int unsigned took);
    took = 0;
    while (find_word(tag, cancel) < 0 && took <= limit) begin
      @(posedge clk);
      #0.1ns;
      took++;
    end
  endtask

  // Waits until the jobs posted are fetched and every staged job is validated.
  task automatic wait_all_staged(int unsigned jobs);
    int unsigned waited;
    logic settled;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      settled = ar_cells.size() >= jobs;
      for (int unsigned e = 0; e < $size(dut.u_stage.entries_q); e++) begin
        if (dut.u_stage.entries_q[e].busy && !dut.u_stage.entries_q[e].ready) settled = 1'b0;
      end
    end while (!settled && waited < 20000);
    check("staged jobs validated", 64'(settled), 1);
  endtask

  task automatic deadline_setup();
    logic [31:0] head;
    apb_write(R_CTRL, 0);
    apb_write(R_MODE, 1);
    expect_reg(R_MODE, 32'h101);
    apb_write(R_TIME_DIV, 32'hFFFF);
    apb_write(R_TIME, 1000);
    for (int unsigned k = 0; k < CELLS; k++) begin
      apb_read(cell_reg(k, R_DESC_HEAD), head);
      cell_next[k] = head;
      cell_first[k] = head;
      cell_done[k] = 0;
      apb_write(cell_reg(k, R_DESC_BASE_LO), cell_desc_base(k)[31:0]);
      apb_write(cell_reg(k, R_DESC_BASE_HI), 32'(cell_desc_base(k)[47:32]));
      apb_write(cell_reg(k, R_CMPL_BASE_LO), cell_cmpl_base(k)[31:0]);
      apb_write(cell_reg(k, R_CMPL_BASE_HI), 32'(cell_cmpl_base(k)[47:32]));
      apb_write(cell_reg(k, R_RING_LOG2), 3);
      apb_write(cell_reg(k, R_DESC_TAIL), head);
      apb_write(cell_reg(k, R_CMPL_TAIL), head);
      apb_write(cell_reg(k, R_SLACK), SLACK_RESET);
      apb_write(cell_reg(k, R_CTRL), 1);
    end
    dl_done_seq = slots.head;
    last_move_cell = CELLS - 1;  // no move since reset
    order_checked = 1'b0;
    hold_streams = 1'b0;
    fail_next = '0;
    dl_active = 1'b1;
    dl_background();
  endtask

  // Fetch order, validation in staging and the scheduler's choices over four cells. The
  // first requested job is held at its first beat, so that every other job is staged and
  // validated before the choices that the model checks.
  task automatic deadline_order_checks();
    longint unsigned rung;
    int slot;
    logic [31:0] far;

    hold_streams = 1'b1;
    ar_cells.delete();
    apb_write(cell_reg(1, R_SLACK), 150);
    far = 32'd1000 + (32'd1 << DEADLINE_WINDOW_LOG2) + 32'd5;
    post_cell(0, cell_job(0, 1'b1, 5000), ST_OK, 5000, 1'b0);
    post_cell(0, cell_job(0, 1'b1, 1200), ST_OK, 1200, 1'b0);
    post_cell(1, cell_job(1, 1'b0, 0), ST_OK, 1150, 1'b0);
    post_cell(1, good(16'h8000 | 16'(cell_next[1])), ST_BAD_CELL, 0, 1'b0);
    post_cell(2, cell_job(2, 1'b1, 3000), ST_OK, 3000, 1'b0);
    begin
      desc_t d;
      d = cell_job(2, 1'b1, 3100);
      d.tag = cell_jobs[2][$].tag;
      post_cell(2, d, ST_DUP_TAG, 3100, 1'b0);
    end
    post_cell(3, cell_job(3, 1'b1, far), ST_BAD_DEADLINE, far, 1'b0);
    post_cell(3, cell_job(3, 1'b1, 3000), ST_OK, 3000, 1'b0);
    for (int unsigned k = 0; k < CELLS; k++) begin
      apb_write(cell_reg(k, R_DESC_TAIL), 32'(cell_next[k]));
    end
    rung = cycle;
    wait_all_staged(8);

    // round robin once every cell has its doorbell
    check("staging fetches", 64'(ar_cells.size()), 8);
    for (int unsigned i = 1; i < ar_cells.size(); i++) begin
      int unsigned left[MAX_CELLS];
      int unsigned want;
      for (int unsigned k = 0; k < CELLS; k++) left[k] = 2;
      for (int unsigned j = 0; j < i; j++) left[ar_cells[j]]--;
      want = ar_cells[i-1];
      for (int unsigned step = 1; step <= CELLS; step++) begin
        if (left[(ar_cells[i-1] + step) % CELLS] != 0) begin
          want = (ar_cells[i-1] + step) % CELLS;
          break;
        end
      end
      if (i >= CELLS) begin
        rr_checks++;
        check($sformatf("fetch %0d round robin", i), 64'(ar_cells[i]), 64'(want));
      end
    end

    // Every remaining job is staged and validated, and the waiting request holds the others.
    check("one request while the first stream is held", 64'($countones(
          slots.requested & slots.busy)), 1);
    order_checked = 1'b1;
    hold_streams = 1'b0;
    wait_cells_done();
    order_checked = 1'b0;
    check("requests and cancels", 64'(llr_words.size()), 5);
    foreach (llr_words[i]) begin
      check($sformatf("request %0d is no cancel", i), 64'(llr_words[i].cancel), 0);
      check($sformatf("request %0d cell", i), 64'(llr_words[i].cell_id), 64'(llr_words[i].tag[15:14]));
    end
  endtask

  // A job that becomes late in its slot, by a write of TIME, and one by a tick.
  task automatic deadline_late_checks();
    logic [31:0] value;
    int slot;
    int unsigned took;
    logic [15:0] tag;
    int word;

    hold_streams = 1'b1;
    llr_words.delete();
    tag = cell_job(1, 1'b1, 1500).tag;
    post_cell(1, cell_job(1, 1'b1, 1500), ST_OK, 1500);
    wait_slot(tag, slot);
    repeat (20) @(negedge clk);
    check("late job requested", 64'(find_word(tag, 1'b0) >= 0), 1);
    check("late job not aborted yet", 64'(slots.abort[slot]), 0);
    apb_write(R_TIME, 1500);
    // the write lands at the edge before the last negedge of apb_write
    cycles_to_abort(slot, LATE_BOUND, took);
    took += 1;
    check($sformatf("late scan took %0d cycles", took), 64'(took <= LATE_BOUND), 1);
    check("deadline abort cause", 64'({slots.abort[slot], slots.dl_abort[slot]}), 3);
    cycles_to_word(tag, 1'b1, CANCEL_LATE_BOUND, took);
    check("cancel after the TIME change", 64'(took + 1 + LATE_BOUND <= CANCEL_LATE_BOUND + LATE_BOUND), 1);
    word = find_word(tag, 1'b1);
    check("cancel issued", 64'(word >= 0), 1);
    if (word >= 0) check("cancel cell", 64'(llr_words[word].cell_id), 1);
    repeat (4) @(negedge clk);
    check("cancelled bit", 64'(slots.cancelled[slot]), 1);
    hold_streams = 1'b0;
    wait_cells_done();
    expect_reg(cell_reg(1, R_CNT_MISS), 1);
    apb_read(R_IRQ_STATUS, value);
    check("miss cause of cell 1", 64'(value[IRQ_MISS+:4]), 64'(4'b0010));
    apb_write(R_IRQ_STATUS, 32'(1) << (IRQ_MISS + 1));

    // a job late before it moves enters its slot aborted, with no request
    apb_write(R_TIME, 2000);
    tag = cell_job(2, 1'b1, 1990).tag;
    post_cell(2, cell_job(2, 1'b1, 1990), ST_OK, 1990);
    cell_jobs[2][$].no_stream = 1'b1;
    wait_slot(tag, slot);
    check("late at entry aborted", 64'({slots.abort[slot], slots.dl_abort[slot],
                                        slots.requested[slot]}), 64'(3'b110));
    wait_cells_done();
    check("no request for a job late at entry", 64'(find_word(tag, 1'b0)), 64'(-1));
  endtask

  // Software aborts: of a requested job, of a staged job, and beside the late scan.
  task automatic deadline_abort_checks();
    int slot;
    int unsigned took;
    logic [15:0] tag;
    logic [15:0] staged_tag;
    logic [31:0] value;
    int unsigned scan_slot;

    hold_streams = 1'b1;
    llr_words.delete();
    tag = cell_job(3, 1'b1, 9000).tag;
    post_cell(3, cell_job(3, 1'b1, 9000), ST_OK, 9000);
    wait_slot(tag, slot);
    repeat (10) @(negedge clk);

    // a tag held by a job in the table
    begin
      desc_t d;
      d = cell_job(3, 1'b1, 9100);
      d.tag = tag;
      post_cell(3, d, ST_DUP_TAG, 9100);
    end
    wait_slot_count(1);

    // a staged job behind the waiting request
    staged_tag = cell_job(0, 1'b1, 8000).tag;
    post_cell(0, cell_job(0, 1'b1, 8000), ST_OK, 8000);
    repeat (STAGING_BOUND) @(negedge clk);
    check("staged job held by the waiting request", 64'(find_slot(staged_tag)), 64'(-1));
    apb_write(R_ABORT, 32'h8000_0000 | 32'(staged_tag));
    expect_reg(R_ABORT_STATUS, 1);
    cell_jobs[0][$].no_stream = 1'b1;
    wait_slot(staged_tag, slot);
    check("staged job enters aborted", 64'({slots.abort[slot], slots.dl_abort[slot],
                                            slots.requested[slot]}), 64'(3'b100));

    // abort of the requested job, cancel within the bound
    slot = find_slot(tag);
    apb_write(R_ABORT, 32'h8000_0000 | 32'(tag));
    cycles_to_word(tag, 1'b1, CANCEL_ABORT_BOUND + 2, took);
    took += 1;
    check($sformatf("cancel %0d cycles after the ABORT write", took),
          64'(took <= CANCEL_ABORT_BOUND), 1);
    check("software abort cause", 64'({slots.abort[slot], slots.dl_abort[slot]}), 64'(2'b10));
    hold_streams = 1'b0;
    wait_cells_done();

    // Tie: the ABORT write lands at the edge where the scan finds the job late. TIME stands
    // still, and its write makes the job late three cycles before the ABORT write.
    hold_streams = 1'b1;
    apb_write(R_TIME, 3000);
    tag = cell_job(1, 1'b1, 3010).tag;
    post_cell(1, cell_job(1, 1'b1, 3010), ST_OK, 3010);
    wait_slot(tag, slot);
    repeat (10) @(negedge clk);
    while (32'(dut.u_sched.scan_q) != ((32'(slot) + JOB_SLOTS - 5) % JOB_SLOTS)) @(negedge clk);
    apb_write(R_TIME, 3010);
    apb_write(R_ABORT, 32'h8000_0000 | 32'(tag));
    check("tie abort bit", 64'(slots.abort[slot]), 1);
    check("software abort wins the tie", 64'(slots.dl_abort[slot]), 0);
    hold_streams = 1'b0;
    wait_cells_done();
    apb_read(R_IRQ_STATUS, value);
  endtask

  // Completion counts and a completion write error of cell 2, which halts every cell.
  task automatic deadline_cmpl_checks();
    int slot;
    logic [15:0] tag;
    int unsigned ring_idx;

    for (int unsigned k = 0; k < CELLS; k++) begin
      expect_reg(cell_reg(k, R_CMPL_HEAD), cell_first[k] + cell_done[k]);
      apb_write(cell_reg(k, R_CMPL_TAIL), cell_first[k] + cell_done[k]);
      if (k > 0) expect_reg(cell_reg(k, R_CNT_CMPL), cell_done[k]);
    end
    ring_idx = cell_next[2];
    tag = cell_job(2, 1'b0, 0).tag;
    post_cell(2, cell_job(2, 1'b0, 0), ST_OK, 0);
    wait_slot(tag, slot);
    fail_next[slot] = 1'b1;
    repeat (60) @(negedge clk);
    expect_reg(R_FATAL_CELL, 2);
    expect_reg(R_FATAL_INDEX, ring_idx);
    for (int unsigned k = 0; k < CELLS; k++) expect_reg(cell_reg(k, R_STATUS), k == 2 ? 32'h2 : 32'h6);
    tag = cell_job(3, 1'b0, 0).tag;
    post_cell(3, cell_job(3, 1'b0, 0), ST_OK, 0);
    repeat (100) @(negedge clk);
    check("no fetch while halted", 64'(find_slot(tag)), 64'(-1));
    expect_reg(cell_reg(3, R_DESC_HEAD), cell_next[3] - 1);
    fail_next = '0;
    apb_write(R_RESTART, 1);
    wait_cells_done();
    expect_reg(cell_reg(2, R_CNT_CMPL), cell_done[2]);
    expect_reg(cell_reg(3, R_CNT_CMPL), cell_done[3]);
    apb_write(R_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  // Back to in-order mode: cell 0 alone, its jobs taking slots at once in the running job
  // sequence, with their ring indices in the completions.
  task automatic inorder_return_checks();
    int unsigned first_seq;
    for (int unsigned k = 0; k < CELLS; k++) apb_write(cell_reg(k, R_CTRL), 0);
    expect_reg(R_MODE, 32'h101);
    apb_write(R_MODE, 0);
    expect_reg(R_MODE, 32'h100);
    first_seq = slots.head;
    apb_write(R_CTRL, 1);
    for (int unsigned i = 0; i < 6; i++) post_cell(0, cell_job(0, 1'b1, 10), ST_OK, 0);
    wait_cells_done();
    check("in-order jobs after deadline mode", 64'(32'(slots.head) - first_seq), 6);
    expect_reg(R_CMPL_HEAD, cell_first[0] + cell_done[0]);
    check("no request in in-order mode", 64'(llr_words.size() == 0 || !llr_req.tvalid), 1);
    check("no deadline abort in in-order mode", 64'(slots.dl_abort), 0);
  endtask

  task automatic deadline_checks();
    deadline_setup();
    deadline_order_checks();
    deadline_late_checks();
    deadline_abort_checks();
    deadline_cmpl_checks();
    llr_words.delete();
    inorder_return_checks();
    check("no request word in in-order mode", 64'(llr_words.size()), 0);
    dl_active = 1'b0;
    check("scheduler choices checked", 64'(order_checks >= 4), 1);
    check("round robin fetches checked", 64'(rr_checks >= 4), 1);
    check("staged jobs measured", 64'(staging_count >= 10), 1);
    $display("staging bound: %0d cycles from the last descriptor beat to validation (limit %0d)",
             staging_max, STAGING_BOUND);
    check("staging bound", 64'(staging_max <= STAGING_BOUND), 1);
  endtask

  // SEQUENCE
  logic [31:0] value;

  initial begin
    desc_t d;
    desc_t list[$];
    status_e want[$];
    int unsigned base_index;
    int unsigned in_flight;
    int unsigned rejected;
    int unsigned total;
    int unsigned step;
    int unsigned position;
    int unsigned dl_posted;
    logic [11:0] zero_regs[$] = '{
        R_DESC_BASE_LO,
        R_DESC_BASE_HI,
        R_RING_LOG2,
        R_DESC_TAIL,
        R_DESC_HEAD,
        R_CMPL_BASE_LO,
        R_CMPL_BASE_HI,
        R_CMPL_HEAD,
        R_CMPL_TAIL,
        R_IRQ_STATUS,
        R_IRQ_ENABLE,
        R_FATAL_INDEX,
        R_ABORT_STATUS,
        R_DTX_THRESH,
        R_TIMEOUT,
        R_CNT_DONE,
        R_CNT_REJECTED,
        R_CNT_DROPPED,
        R_CNT_BLK_FAIL,
        R_CNT_HARQ_ERR
    };
    logic [11:0] read_only_regs[$] = '{
        R_ID,
        R_STATUS,
        R_DESC_HEAD,
        R_CMPL_HEAD,
        R_FATAL_INDEX,
        R_ABORT_STATUS,
        R_CNT_DONE,
        R_CNT_REJECTED
    };

    apb_req = '0;
    ing_flags = '0;
    ing_flags_valid = 1'b0;
    events = '0;
    cmpl_start_slot = '0;
    cmpl_start_valid = 1'b0;
    cmpl_done = '0;
    cmpl_done_valid = 1'b0;
    stray_with_access = 1'b0;
    cmpl_miss = 1'b0;
    llr_rsp = '{tready: 1'b1};
    ing_stream = '0;
    ing_stream_valid = 1'b0;
    dl_active = 1'b0;
    order_checked = 1'b0;
    order_checks = 0;
    rr_checks = 0;
    staging_max = 0;
    staging_count = 0;
    hold_streams = 1'b0;
    fail_next = '0;
    passed = 0;
    failed = 0;
    seg_requests = 0;
    next_index = 0;
    done_count = 0;
    ring_size = 8;

    // reset
    #100ps rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check("reset pready", 64'(apb_rsp.pready), 0);
    check("reset ar_valid", 64'(axi_req.ar_valid), 0);
    check("reset r_ready", 64'(axi_req.r_ready), 0);
    check("reset aw and w", 64'({axi_req.aw_valid, axi_req.w_valid, axi_req.b_ready}), 0);
    check("reset seg valid", 64'({seg_req_valid, seg_rsp_ready}), 0);
    check("reset irq", 64'(irq), 0);

    // The first access starts in the cycle after reset release.
    apb_req.psel = 1'b1;
    apb_req.paddr = R_ID;
    rst_n = 1'b1;
    release_cycle = cycle;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #0.5ns;
    check("first access pready", 64'(apb_rsp.pready), 1);
    check("first access data", 64'(apb_rsp.prdata), 64'h575A_0100);
    @(negedge clk);
    apb_req = '0;

    // REGISTER RESET VALUES
    expect_reg(R_ID, 32'h575A_0100);
    expect_reg(R_CTRL, 0);
    expect_reg(R_STATUS, 32'h4);
    foreach (zero_regs[i]) expect_reg(zero_regs[i], 0);
    expect_reg(12'h034, 0);
    expect_reg(12'h0FC, 0);
    expect_reg(12'hFFC, 0);
    cell_page_reset_checks();
    cell_page_rw_checks();

    // RW FIELDS
    apb_write(R_DESC_BASE_LO, 32'hFFFF_FFFF);
    expect_reg(R_DESC_BASE_LO, 32'hFFFF_FFC0);
    apb_write(R_DESC_BASE_HI, 32'hFFFF_FFFF);
    expect_reg(R_DESC_BASE_HI, 32'h0000_FFFF);
    apb_write(R_CMPL_BASE_LO, 32'hFFFF_FFFF);
    expect_reg(R_CMPL_BASE_LO, 32'hFFFF_FFE0);
    apb_write(R_CMPL_BASE_HI, 32'h0000_ABCD);
    check("regs cmpl_base", 64'(regs.cmpl_base), 64'h0000_ABCD_FFFF_FFE0);
    apb_write(R_RING_LOG2, 32'hFFFF_FFFD);
    expect_reg(R_RING_LOG2, 32'hD);
    check("ring_mask for log2 13", 64'(regs.ring_mask), 64'h1);
    apb_write(R_RING_LOG2, 32'd12);
    check("ring_mask for log2 12", 64'(regs.ring_mask), 64'hFFF);
    apb_write(R_IRQ_ENABLE, 32'hFFFF_FFFF);
    // MODE_ERR and the miss causes of the cells are enabled above REJECT.
    expect_reg(R_IRQ_ENABLE, 32'hFFE);
    apb_write(R_DTX_THRESH, 32'hFFFF_FFFF);
    expect_reg(R_DTX_THRESH, 32'h7F);
    apb_write(R_TIMEOUT, 32'hFFFF_FFFF);
    expect_reg(R_TIMEOUT, 32'hFF_FFFF);
    check("regs dtx and timeout", 64'({regs.dtx_thresh, regs.timeout}), 64'h7F_FFFFFF);
    apb_write(R_CTRL, 32'hFFFF_FFFC);
    expect_reg(R_CTRL, 0);
    apb_write(R_CMPL_TAIL, 32'h1_2345);
    expect_reg(R_CMPL_TAIL, 32'h2345);
    expect_reg(R_IRQ_STATUS, 32'h1);
    apb_write(R_CMPL_TAIL, 0);
    // read-only registers keep their values
    foreach (read_only_regs[i]) apb_write(read_only_regs[i], 32'hFFFF_FFFF);
    expect_reg(R_ID, 32'h575A_0100);
    expect_reg(R_STATUS, 32'h4);
    expect_reg(R_DESC_HEAD, 0);
    expect_reg(R_CMPL_HEAD, 0);
    expect_reg(R_CNT_DONE, 0);
    apb_write(R_IRQ_ENABLE, 0);
    apb_write(R_DTX_THRESH, 0);
    apb_write(R_TIMEOUT, 0);

    // RING SETUP
    apb_write(R_DESC_BASE_LO, DESC_BASE[31:0]);
    apb_write(R_DESC_BASE_HI, 32'(DESC_BASE[47:32]));
    apb_write(R_CMPL_BASE_LO, CMPL_BASE[31:0]);
    apb_write(R_CMPL_BASE_HI, 32'(CMPL_BASE[47:32]));
    apb_write(R_RING_LOG2, 3);
    check("regs ring_mask", 64'(regs.ring_mask), 7);
    check("regs cmpl_base", 64'(regs.cmpl_base), 64'(CMPL_BASE));
    check("regs rings_running", 64'(regs.rings_running), 1);

    // No fetch happens while RING_EN is clear.
    post(good(16'h0100));
    ring_doorbell();
    repeat (40) @(negedge clk);
    expect_reg(R_DESC_HEAD, 0);
    check("no read while disabled", 64'(ar_seen.size()), 0);

    // DOORBELL AND FETCH
    apb_write(R_CTRL, 32'h3);
    expect_job(0, ST_OK, 16'h0100);
    begin
      wz_job_t entry;
      entry = job_table[0];
      check("job 0 zc from segmentation", 64'(entry.seg.zc), 192);
      check("job 0 code blocks", 64'(entry.seg.c), 1);
      check("job 0 block CRC", 64'(entry.cb_crc_sel), 64'(CRC_SEL_24A));
      check("job 0 offset", 64'(entry.offset), 2);
      check("job 0 et", 64'(entry.et_mode), 64'(ET_SYNDROME));
      check("job 0 cookie", 64'(entry.desc.cookie), 64'hC0DE_0000_0000_0100);
      check("job 0 harq base", 64'(entry.desc.harq_base), 64'h0000_0010_0000_0000);
      check("job 0 read address", 64'(ar_seen[0]), 64'(DESC_BASE));
    end

    // context of job 0 on every read port, BG1 with Zc 192 from iLS 1, K 4224,
    // F 200, N and Ncb 12672, and G 2000 in one block of E 2000
    ctx_held_slot = '0;
    ctx_hold = 1'b1;
    repeat (3) @(negedge clk);
    check("ingress ctx idx", 64'(ing_ctx.idx), 0);
    check("ingress ctx g", 64'(ing_ctx.g), 2000);
    check("ingress ctx c_init", 64'(ing_ctx.c_init), 64'h1234);
    check("ingress ctx descr_off", 64'(ing_ctx.descr_off), 0);
    check("ingress ctx c", 64'(ing_ctx.c), 1);
    check("ingress ctx n_e0", 64'(ing_ctx.n_e0), 1);
    check("ingress ctx e0", 64'(ing_ctx.e0), 2000);
    check("ingress ctx e1", 64'(ing_ctx.e1), 2000);
    check("packer ctx", 64'(pack_ctx == ing_ctx), 1);
    check("rate recovery ctx bg2", 64'(rr_ctx.bg2), 0);
    check("rate recovery ctx qm", 64'(rr_ctx.qm), 2);
    check("rate recovery ctx zc", 64'(rr_ctx.zc), 192);
    check("rate recovery ctx kp", 64'(rr_ctx.kp), 4024);
    check("rate recovery ctx k", 64'(rr_ctx.k), 4224);
    check("rate recovery ctx f", 64'(rr_ctx.f), 200);
    check("rate recovery ctx ncb", 64'(rr_ctx.ncb), 12672);
    check("rate recovery ctx e0", 64'(rr_ctx.e0), 2000);
    check("rate recovery ctx e1", 64'(rr_ctx.e1), 2000);
    check("rate recovery ctx n_e0", 64'(rr_ctx.n_e0), 1);
    check("dispatch ctx c", 64'(disp_ctx.c), 1);
    check("harq ctx page", 64'(harq_ctx.page), 64'h100_0000);
    check("harq ctx id", 64'(harq_ctx.harq_id), 64'h55);
    check("harq ctx combine", 64'(harq_ctx.combine), 0);
    check("harq ctx bg2", 64'(harq_ctx.bg2), 0);
    check("harq ctx zc", 64'(harq_ctx.zc), 192);
    check("harq ctx ncb", 64'(harq_ctx.ncb), 12672);
    check("harq ctx kp", 64'(harq_ctx.kp), 4024);
    for (int unsigned e = 0; e < CFG.engines; e++) begin
      check($sformatf("engine %0d ctx bg2", e), 64'(eng_ctx[e].bg2), 0);
      check($sformatf("engine %0d ctx zc", e), 64'(eng_ctx[e].zc), 192);
      check($sformatf("engine %0d ctx ils", e), 64'(eng_ctx[e].ils), 1);
      check($sformatf("engine %0d ctx kp", e), 64'(eng_ctx[e].kp), 4024);
      check($sformatf("engine %0d ctx k", e), 64'(eng_ctx[e].k), 4224);
      check($sformatf("engine %0d ctx ncb", e), 64'(eng_ctx[e].ncb), 12672);
      check($sformatf("engine %0d ctx max_iter", e), 64'(eng_ctx[e].max_iter), 8);
      check($sformatf("engine %0d ctx offset", e), 64'(eng_ctx[e].offset), 2);
      check($sformatf("engine %0d ctx et_mode", e), 64'(eng_ctx[e].et_mode), 64'(ET_SYNDROME));
      check($sformatf("engine %0d ctx crc_en", e), 64'(eng_ctx[e].crc_en), 1);
      check($sformatf("engine %0d ctx cb_crc_sel", e), 64'(eng_ctx[e].cb_crc_sel),
            64'(CRC_SEL_24A));
    end
    check("output ctx c", 64'(out_ctx.c), 1);
    check("output ctx crc_none", 64'(out_ctx.crc_none), 0);
    check("output ctx kp", 64'(out_ctx.kp), 4024);
    check("output ctx l_cb", 64'(out_ctx.l_cb), 0);
    check("output ctx zc", 64'(out_ctx.zc), 192);
    check("output ctx b_bits", 64'(out_ctx.b_bits), 4024);
    check("output ctx out_addr", 64'(out_ctx.out_addr), 64'h0000_0020_0000_0010);
    check("output ctx rpt_addr", 64'(out_ctx.rpt_addr), 64'h0000_0030_0000_0020);
    check("completion ctx idx", 64'(cmpl_ctx.idx), 0);
    check("completion ctx status", 64'(cmpl_ctx.status), 64'(ST_OK));
    check("completion ctx flags", 64'({
          cmpl_ctx.ing_truncated, cmpl_ctx.ing_overrun, cmpl_ctx.ing_timeout}), 0);
    check("completion ctx c", 64'(cmpl_ctx.c), 1);
    check("completion ctx tag", 64'(cmpl_ctx.tag), 64'h0100);
    check("completion ctx cookie", 64'(cmpl_ctx.cookie), 64'hC0DE_0000_0000_0100);
    check("slot 0 vectors", 64'({
          slots.busy[0],
          slots.ready[0],
          slots.accepted[0],
          slots.takes_beats[0],
          slots.abort[0],
          slots.closing[0],
          slots.lap[0],
          slots.harq_wait[0]
          }), 64'b1111_0000);
    check("slot 0 tag", 64'(tags[0]), 64'h0100);
    ctx_hold = 1'b0;
    expect_reg(R_DESC_HEAD, 1);
    expect_reg(R_STATUS, {24'd0, 4'd1, 4'b0001});

    // stream flags are ORed into the entry, and a completion read at the edge of the write
    // already carries them
    ctx_hold = 1'b1;
    @(negedge clk);
    ing_flags = '{slot: 3'd0, idx: 16'd0, truncated: 1'b1, overrun: 1'b0, timeout: 1'b0};
    ing_flags_valid = 1'b1;
    @(negedge clk);
    check("completion read at the edge of a flag write", 64'(cmpl_ctx.ing_truncated), 1);
    ctx_hold  = 1'b0;
    ing_flags = '{slot: 3'd0, idx: 16'd0, truncated: 1'b0, overrun: 1'b0, timeout: 1'b1};
    @(negedge clk);
    // a late flag of the job one lap before, which has left the slot, is dropped
    ing_flags = '{slot: 3'd0, idx: 16'(32'h1_0000 - JOB_SLOTS), truncated: 1'b0, overrun: 1'b1,
                  timeout: 1'b0};
    @(negedge clk);
    ing_flags_valid = 1'b0;
    check("ingress flags", 64'({
          job_table[0].ing_truncated, job_table[0].ing_overrun, job_table[0].ing_timeout}),
          64'b101);

    // completion raises CMPL
    complete(0, 1'b1);
    done_count = 1;
    expect_reg(R_CMPL_HEAD, 1);
    expect_reg(R_CNT_DONE, 1);
    expect_reg(R_IRQ_STATUS, 1);
    expect_reg(R_STATUS, 32'h5);
    check("irq on completion", 64'(irq), 1);
    apb_write(R_CMPL_TAIL, 1);
    repeat (2) @(negedge clk);
    check("irq after consumption", 64'(irq), 0);
    expect_reg(R_IRQ_STATUS, 0);

    // Several descriptors back to back, a second base graph 2 job with RV 3 and LBRM.
    list.delete();
    want.delete();
    for (int unsigned i = 0; i < 5; i++) begin
      d = good(16'h0200 + 16'(i));
      d.rv = 2'(i);
      d.descr_off = i[0];
      list.push_back(d);
      want.push_back(ST_OK);
    end
    // BG2, TBS 1000 with CRC16: B 1016, Kb 10, K' 1016 and Zc 104, N 5200.
    d = good(16'h0210);
    d.bg2 = 1'b1;
    d.crc = 2'd1;
    d.tbs = 32'd1000;
    d.zc = 9'd104;
    d.rv = 2'd3;
    d.lbrm = 1'b1;
    d.n_ref = 32'd1040;
    d.qm = 4'd8;
    d.layers = 3'd4;
    d.g = 32'd3200;
    list.push_back(d);
    want.push_back(ST_OK);
    base_index = next_index;
    foreach (list[i]) post_want(list[i], want[i]);
    ring_doorbell();
    in_flight = list.size() < JOB_SLOTS ? list.size() : JOB_SLOTS;
    // The later descriptors are read while the first job is still in segmentation, up to a
    // full table. Past that the fetch waits for the slot of the oldest job.
    wait_validated(base_index);
    check("fetch runs ahead of validation", 64'(ar_seen.size()), 64'(1 + in_flight));
    for (int unsigned i = 1; i < in_flight; i++) wait_validated(base_index + i);
    expect_reg(R_DESC_HEAD, base_index + in_flight);
    expect_reg(R_STATUS, {24'd0, 4'(in_flight), 4'b0001});
    foreach (list[i]) begin
      if (i >= in_flight) retire_one();
      expect_job(base_index + i, want[i], list[i].tag);
      check($sformatf("read address %0d", i), 64'(ar_seen[1+i]),
            64'(DESC_BASE) + 64 * ((base_index + i) % ring_size));
      check($sformatf("descr_off %0d", i), 64'(job_table[slot_of(base_index + i)].desc.descr_off),
            64'(list[i].descr_off));
    end
    check("BG2 block CRC", 64'(job_table[slot_of(base_index + 5)].cb_crc_sel), 64'(CRC_SEL_16));
    complete_all_until(next_index);

    // VALIDATION RULES
    list.delete();
    want.delete();
    d = good(16'h0300);
    d.crc = 2'd3;
    list.push_back(d);
    want.push_back(ST_BAD_CRC_TYPE);
    d = good(16'h0301);
    d.tbs = 32'd3824;
    list.push_back(d);
    want.push_back(ST_BAD_CRC_TYPE);
    d = good(16'h0302);
    d.crc = 2'd1;
    list.push_back(d);
    want.push_back(ST_BAD_CRC_TYPE);
    d = good(16'h0303);
    d.crc = 2'd1;
    d.tbs = 32'd0;
    list.push_back(d);
    want.push_back(ST_BAD_TBS);
    d = good(16'h0304);
    d.tbs = 32'd4004;
    list.push_back(d);
    want.push_back(ST_BAD_TBS);
    d = good(16'h0305);
    d.tbs = 32'd1_278_000;
    list.push_back(d);
    want.push_back(ST_BAD_TBS);
    d = good(16'h0306);
    d.crc = 2'd2;
    d.tbs = 32'd8456;
    list.push_back(d);
    want.push_back(ST_BAD_TBS);
    d = good(16'h0307);
    d.zc = 9'd176;
    list.push_back(d);
    want.push_back(ST_BAD_ZC);
    // BG1, TBS 8000: K' 8024 needs Zc 384, above a reduced lane count.
    d = good(16'h0308);
    d.tbs = 32'd8000;
    d.zc = 9'd384;
    list.push_back(d);
    want.push_back(LANES < 384 ? ST_BAD_ZC : ST_OK);
    // BG1, TBS 10000: C 2 and 10024 is not a multiple of 16. K' 5036 gives Zc 240.
    d = good(16'h0309);
    d.tbs = 32'd10000;
    d.zc = 9'd240;
    list.push_back(d);
    want.push_back(ST_BAD_SEG_ALIGN);
    // BG2, TBS 1275656: C 335, 1275680 = 2680 * 476, K' 3832 and Zc 384.
    d = good(16'h030A);
    d.bg2 = 1'b1;
    d.tbs = 32'd1_275_656;
    d.zc = 9'd384;
    list.push_back(d);
    want.push_back(LANES < 384 ? ST_BAD_ZC : ST_TOO_MANY_CB);
    d = good(16'h030B);
    d.qm = 4'd3;
    d.offset = 5'd16;
    list.push_back(d);
    want.push_back(ST_BAD_QM);
    d = good(16'h030C);
    d.layers = 3'd5;
    list.push_back(d);
    want.push_back(ST_BAD_LAYERS);
    d = good(16'h030D);
    d.layers = 3'd0;
    list.push_back(d);
    want.push_back(ST_BAD_LAYERS);
    d   = good(16'h030E);
    d.g = 32'd0;
    list.push_back(d);
    want.push_back(ST_BAD_G);
    d   = good(16'h030F);
    d.g = 32'd2001;
    list.push_back(d);
    want.push_back(ST_BAD_G);
    d   = good(16'h0310);
    d.g = 32'd16_777_216;
    list.push_back(d);
    want.push_back(ST_BAD_G);
    // BG1, TBS 10008: C 2 and aligned, K' 5040 and Zc 240. G' 1 is below C.
    d = good(16'h0311);
    d.tbs = 32'd10008;
    d.zc = 9'd240;
    d.g = 32'd2;
    list.push_back(d);
    want.push_back(ST_BAD_G);
    d = good(16'h0312);
    d.tbs = 32'd10008;
    d.zc = 9'd240;
    d.g = 32'd4;
    list.push_back(d);
    want.push_back(ST_OK);
    d = good(16'h0313);
    d.lbrm = 1'b1;
    d.n_ref = 32'd4000;
    list.push_back(d);
    want.push_back(ST_BAD_NCB);
    d = good(16'h0314);
    d.lbrm = 1'b1;
    d.n_ref = 32'd4224;
    list.push_back(d);
    want.push_back(ST_OK);
    d = good(16'h0315);
    d.max_iter = 6'd0;
    list.push_back(d);
    want.push_back(ST_BAD_ITER);
    d = good(16'h0316);
    d.max_iter = 6'd33;
    list.push_back(d);
    want.push_back(ST_BAD_ITER);
    d = good(16'h0317);
    d.et = 2'd3;
    list.push_back(d);
    want.push_back(ST_BAD_ET);
    d = good(16'h0318);
    d.crc = 2'd2;
    d.et = 2'd2;
    list.push_back(d);
    want.push_back(ST_BAD_ET);
    d = good(16'h0319);
    d.offset = 5'd16;
    list.push_back(d);
    want.push_back(ST_BAD_OFFSET);
    d = good(16'h031A);
    d.harq_base[11] = 1'b1;
    list.push_back(d);
    want.push_back(ST_BAD_ALIGN);
    d = good(16'h031B);
    d.out_addr[3] = 1'b1;
    list.push_back(d);
    want.push_back(ST_BAD_ALIGN);
    d = good(16'h031C);
    d.rpt_addr[2] = 1'b1;
    list.push_back(d);
    want.push_back(ST_BAD_ALIGN);
    d = good(16'h031D);
    d.harq_base[63:48] = 16'hFFFF;
    d.crc = 2'd2;
    d.et = 2'd1;
    list.push_back(d);
    want.push_back(ST_OK);

    base_index = next_index;
    run_batch(list, want);
    rejected = 0;
    foreach (want[i]) if (want[i] != ST_OK) rejected++;
    expect_reg(R_CNT_REJECTED, rejected);
    expect_reg(R_IRQ_STATUS, 32'h40);
    apb_write(R_IRQ_STATUS, 32'h40);
    expect_reg(R_IRQ_STATUS, 0);

    // DUPLICATE TAG
    post(good(16'h0400));
    post(good(16'h0400));
    post(good(16'h0401));
    ring_doorbell();
    expect_job(next_index - 3, ST_OK, 16'h0400);
    expect_job(next_index - 2, ST_DUP_TAG, 16'h0400);
    check("duplicate tag takes no beats", 64'({
          slots.ready[slot_of(next_index - 2)],
          slots.accepted[slot_of(next_index - 2)],
          slots.takes_beats[slot_of(next_index - 2)]
          }), 64'b100);
    expect_job(next_index - 1, ST_OK, 16'h0401);
    complete_all_until(next_index);
    rejected++;
    expect_reg(R_IRQ_STATUS, 32'h40);
    apb_write(R_IRQ_STATUS, 32'h40);

    // DESCRIPTOR READ ERROR
    base_index = next_index;
    post(good(16'h0500));
    error_beat[((longint'(DESC_BASE)+64*(base_index%ring_size))>>4)+2] = 1'b1;
    post(good(16'h0501));
    begin
      int unsigned requests_before;
      requests_before = seg_requests;
      ring_doorbell();
      expect_job(base_index, ST_DESC_ERR, 16'h0000);
      check("read error takes no beats", 64'({
            slots.ready[slot_of(base_index)],
            slots.accepted[slot_of(base_index)],
            slots.takes_beats[slot_of(base_index)]
            }), 64'b100);
      expect_job(base_index + 1, ST_OK, 16'h0501);
      check("no segmentation for a read error", 64'(seg_requests - requests_before), 1);
    end
    rejected++;
    expect_reg(R_CNT_REJECTED, rejected);
    expect_reg(R_IRQ_STATUS, 32'h2);
    apb_write(R_IRQ_ENABLE, 32'h2);
    repeat (2) @(negedge clk);
    check("irq for an enabled cause", 64'(irq), 1);
    apb_write(R_IRQ_STATUS, 32'h2);
    repeat (2) @(negedge clk);
    check("irq after clearing", 64'(irq), 0);
    complete_all_until(next_index);

    // ABORT
    base_index = next_index;
    post(good(16'h0600));
    post(good(16'h0601));
    ring_doorbell();
    expect_job(base_index + 1, ST_OK, 16'h0601);
    apb_write(R_ABORT, 32'h8000_0601);
    expect_reg(R_ABORT_STATUS, 1);
    check("abort bit set", 64'(job_table[slot_of(base_index + 1)].abort), 1);
    check("other job untouched", 64'(job_table[slot_of(base_index)].abort), 0);
    apb_write(R_ABORT, 32'h8000_0601);
    expect_reg(R_ABORT_STATUS, 1);
    apb_write(R_ABORT, 32'h8000_0999);
    expect_reg(R_ABORT_STATUS, 2);
    apb_write(R_ABORT, 32'h0000_0600);
    expect_reg(R_ABORT_STATUS, 2);
    check("abort without go", 64'(job_table[slot_of(base_index)].abort), 0);
    // once the completion write has started the abort is ignored
    @(negedge clk);
    cmpl_start_slot  = SLOT_W'(slot_of(base_index));
    cmpl_start_valid = 1'b1;
    @(negedge clk);
    cmpl_start_valid = 1'b0;
    apb_write(R_ABORT, 32'h8000_0600);
    expect_reg(R_ABORT_STATUS, 2);
    check("abort while closing", 64'(job_table[slot_of(base_index)].abort), 0);
    complete_all_until(next_index);

    // ABORT AND COMPLETION START TOGETHER
    base_index = next_index;
    post(good(16'h0610));
    post(good(16'h0611));
    post(good(16'h0612));
    ring_doorbell();
    expect_job(base_index + 2, ST_OK, 16'h0612);
    abort_at_start(slot_of(base_index), 16'h0610);
    expect_reg(R_ABORT_STATUS, 2);
    check("abort at its own completion start", 64'(job_table[slot_of(base_index)].abort), 0);
    complete_done(slot_of(base_index), 1'b1);
    abort_at_start(slot_of(base_index + 1), 16'h0612);
    expect_reg(R_ABORT_STATUS, 1);
    check("abort beside a completion start", 64'(job_table[slot_of(base_index + 2)].abort), 1);
    check("job at completion start untouched", 64'(job_table[slot_of(base_index + 1)].abort), 0);
    complete_done(slot_of(base_index + 1), 1'b1);
    done_count += 2;
    apb_write(R_CMPL_TAIL, done_count);
    complete_all_until(next_index);
    expect_reg(R_CMPL_HEAD, next_index);

    // COMPLETION WRITE ERROR, HALT AND RESTART
    base_index = next_index;
    post(good(16'h0700));
    ring_doorbell();
    expect_job(base_index, ST_OK, 16'h0700);
    complete(slot_of(base_index), 1'b0);
    expect_reg(R_STATUS, {24'd0, 4'd1, 4'b0010});
    expect_reg(R_FATAL_INDEX, base_index);
    expect_reg(R_CMPL_HEAD, base_index);
    expect_reg(R_IRQ_STATUS, 32'h4);
    expect_reg(R_FATAL_CELL, 0);
    for (int unsigned k = 1; k < CELLS; k++) expect_reg(cell_reg(k, R_STATUS), 32'h6);
    check("slot stays busy", 64'(job_table[slot_of(base_index)].busy), 1);
    check("rings_running while halted", 64'(regs.rings_running), 0);
    post(good(16'h0701));
    ring_doorbell();
    repeat (40) @(negedge clk);
    expect_reg(R_DESC_HEAD, base_index + 1);
    apb_write(R_RESTART, 1);
    expect_job(base_index + 1, ST_OK, 16'h0701);
    expect_reg(R_STATUS, {24'd0, 4'd2, 4'b0001});
    for (int unsigned k = 1; k < CELLS; k++) expect_reg(cell_reg(k, R_STATUS), 32'h4);
    complete(slot_of(base_index), 1'b1);
    done_count++;
    expect_reg(R_CMPL_HEAD, base_index + 1);
    complete_all_until(next_index);
    apb_write(R_IRQ_STATUS, 32'h4);

    // SAME-PAGE WAIT
    // Jobs 0 to 2 of the batch share a HARQ page, job 3 is on the next page.
    base_index = next_index;
    post(good(16'h0900));
    post(good(16'h0901));
    post(good(16'h0902));
    d = good(16'h0903);
    d.harq_base = 64'h0000_0010_0000_1000;
    post(d);
    ring_doorbell();
    expect_job(base_index + 3, ST_OK, 16'h0903);
    begin
      logic [NUM_SLOTS-1:0] first;
      logic [NUM_SLOTS-1:0] second;
      logic [NUM_SLOTS-1:0] third;
      logic [NUM_SLOTS-1:0] fourth;
      first  = NUM_SLOTS'(1) << slot_of(base_index);
      second = NUM_SLOTS'(1) << slot_of(base_index + 1);
      third  = NUM_SLOTS'(1) << slot_of(base_index + 2);
      fourth = NUM_SLOTS'(1) << slot_of(base_index + 3);
      check("wait with three jobs on a page",
            64'(slots.harq_wait & (first | second | third | fourth)), 64'(second | third));
      check("mask of the second job", 64'(dut.u_hmask.mask_q[slot_of(base_index + 1)]), 64'(first));
      check("mask of the third job", 64'(dut.u_hmask.mask_q[slot_of(base_index + 2)]),
            64'(first | second));
      check("mask on another page", 64'(dut.u_hmask.mask_q[slot_of(base_index + 3)]), 0);
      retire_one();
      check("column cleared by completion", 64'(dut.u_hmask.mask_q[slot_of(base_index + 2)]),
            64'(second));
      check("wait after the first completion", 64'(slots.harq_wait & (second | third | fourth)),
            64'(third));
      retire_one();
      check("wait after the second completion", 64'(slots.harq_wait & (third | fourth)), 0);
    end

    // A job validated in the cycle that the older job on its page completes gets no bit for it.
    post(good(16'h0904));
    @(negedge clk);
    cmpl_start_slot  = SLOT_W'(slot_of(base_index + 2));
    cmpl_start_valid = 1'b1;
    @(negedge clk);
    cmpl_start_valid = 1'b0;
    ring_doorbell();
    begin
      int unsigned limit;
      limit = 0;
      // state 6 is V_WRITE, whose table write happens at the next rising edge
      while (!(dut.val_state_q == 3'd6 && dut.val_slot == SLOT_W'(slot_of(base_index + 4)))) begin
        @(negedge clk);
        limit++;
        if (limit > 5000) break;
      end
      check("validation write of the last job seen", 64'(limit <= 5000), 1);
    end
    cmpl_done.slot = SLOT_W'(slot_of(base_index + 2));
    cmpl_done.ok = 1'b1;
    cmpl_done_valid = 1'b1;
    @(negedge clk);
    cmpl_done_valid = 1'b0;
    check("older job completed", 64'(slots.busy[slot_of(base_index + 2)]), 0);
    check("last job validated", 64'(slots.ready[slot_of(base_index + 4)]), 1);
    check("no bit for a job completing at validation",
          64'(dut.u_hmask.mask_q[slot_of(base_index + 4)]), 0);
    check("no wait for a job completing at validation",
          64'(slots.harq_wait[slot_of(base_index + 4)]), 0);
    done_count++;
    apb_write(R_CMPL_TAIL, done_count);
    complete_all_until(next_index);

    // A rejected job and a descriptor-error job on the page of a later job take no mask and
    // are not waited on.
    base_index = next_index;
    d = good(16'h0910);
    d.qm = 4'd3;
    post(d);
    post(good(16'h0911));
    error_beat[((longint'(DESC_BASE)+64*((base_index+1)%ring_size))>>4)+2] = 1'b1;
    post(good(16'h0912));
    ring_doorbell();
    expect_job(base_index, ST_BAD_QM, 16'h0910);
    expect_job(base_index + 1, ST_DESC_ERR, 16'h0000);
    expect_job(base_index + 2, ST_OK, 16'h0912);
    check("no mask for a rejected job", 64'(dut.u_hmask.mask_q[slot_of(base_index)]), 0);
    check("no mask for a descriptor-error job",
          64'(dut.u_hmask.mask_q[slot_of(base_index + 1)]), 0);
    check("no bit for rejected jobs on the page",
          64'(dut.u_hmask.mask_q[slot_of(base_index + 2)]), 0);
    check("no wait behind rejected jobs", 64'(slots.harq_wait[slot_of(base_index + 2)]), 0);
    rejected += 2;
    complete_all_until(next_index);

    // FULL TABLE
    // With a ring of two laps the fetch stops at a busy slot, not at the completion ring.
    apb_write(R_RING_LOG2, LAP_BIT + 1);
    ring_size  = 2 * JOB_SLOTS;
    base_index = next_index;
    for (int unsigned i = 0; i < JOB_SLOTS; i++) post_want(good(16'h0A00 + 16'(i)), ST_OK);
    post_want(good(16'h0A00), ST_OK);
    post_want(good(16'h0A00 + 16'(JOB_SLOTS - 1)), ST_DUP_TAG);
    ring_doorbell();
    check_table("full table");
    repeat (60) @(negedge clk);
    expect_reg(R_DESC_HEAD, base_index + JOB_SLOTS);
    check("full table accepted", 64'(slots.accepted), 64'(CONFIGURED));

    // the tag of the job that left the slot is free again, the tag of a job in flight is not
    retire_one();
    expect_job(base_index + JOB_SLOTS, ST_OK, 16'h0A00);
    check_table("tag of a departed job");
    retire_one();
    expect_job(base_index + JOB_SLOTS + 1, ST_DUP_TAG, 16'h0A00 + 16'(JOB_SLOTS - 1));
    check("duplicate in a full table takes no beats", 64'({
          slots.ready[slot_of(base_index + 1)],
          slots.accepted[slot_of(base_index + 1)],
          slots.takes_beats[slot_of(base_index + 1)]
          }), 64'b100);
    check_table("duplicate tag in a full table");
    complete_all_until(next_index);
    rejected++;

    // ABORT ACROSS A LAP
    // The aborted job completes before the next job of its slot is rung in, to show that the
    // abort bit stays until that fetch.
    base_index = next_index;
    for (int unsigned i = 0; i < JOB_SLOTS; i++) post_want(good(16'h0B00 + 16'(i)), ST_OK);
    ring_doorbell();
    check_table("table before the abort");
    apb_write(R_ABORT, 32'h8000_0B00);
    expect_reg(R_ABORT_STATUS, 1);
    check("abort of the oldest job", 64'(slots.abort), 64'(NUM_SLOTS'(1) << slot_of(base_index)));
    retire_one();
    check("abort kept after the completion", 64'({
          slots.busy[slot_of(base_index)], slots.abort[slot_of(base_index)]}), 64'b01);
    post_want(good(16'h0B00 + 16'(JOB_SLOTS)), ST_OK);
    ring_doorbell();
    expect_job(base_index + JOB_SLOTS, ST_OK, 16'h0B00 + 16'(JOB_SLOTS));
    check("abort cleared by the next fetch", 64'(slots.abort), 0);
    check("lap of the reused slot", 64'(slots.lap[slot_of(base_index)]),
          64'(lap_of(base_index + JOB_SLOTS)));
    apb_write(R_ABORT, 32'h8000_0B00);
    expect_reg(R_ABORT_STATUS, 2);
    check("abort of a departed job", 64'(slots.abort), 0);
    apb_write(R_ABORT, 32'h8000_0000 | 32'(16'h0B00 + 16'(JOB_SLOTS)));
    expect_reg(R_ABORT_STATUS, 1);
    check("abort in the reused slot", 64'(slots.abort), 64'(NUM_SLOTS'(1) << slot_of(base_index)));
    check_table("table after the abort");
    complete_all_until(next_index);

    // SAME-PAGE CHAIN ACROSS A SLOT REUSE
    // Every job is on one page, so the job in a reused slot waits on every other slot and no
    // older job waits on it.
    base_index = next_index;
    for (int unsigned i = 0; i < JOB_SLOTS + 2; i++) post_want(good(16'h0D00 + 16'(i)), ST_OK);
    ring_doorbell();
    check_table("chain in a full table");
    for (int unsigned i = 0; i < 2; i++) begin
      retire_one();
      check_table($sformatf("chain after slot reuse %0d", i + 1));
      check($sformatf("chain, mask of reused slot %0d", i + 1),
            64'(dut.u_hmask.mask_q[slot_of(base_index + i)]),
            64'(CONFIGURED & ~(NUM_SLOTS'(1) << slot_of(base_index + i))));
      check($sformatf("chain, oldest job free %0d", i + 1), 64'(slots.harq_wait),
            64'(CONFIGURED & ~(NUM_SLOTS'(1) << slot_of(done_count))));
    end
    complete_all_until(next_index);

    // LAPS
    // More than two laps from a first slot other than 0, so the completions wrap the slot
    // numbers. The batch mixes two pages and rejects every fifth job.
    if (slot_of(next_index) == 0) begin
      list.delete();
      want.delete();
      list.push_back(good(16'h0E00));
      want.push_back(ST_OK);
      run_batch(list, want);
    end
    base_index = next_index;
    total = 3 * JOB_SLOTS + 2;
    step = 0;
    while (done_count < base_index + total) begin
      for (int unsigned k = 0; k <= step % 3; k++) begin
        if (next_index == base_index + total || next_index - done_count == ring_size) break;
        position = next_index - base_index;
        d = good(16'h0E10 + 16'(position));
        if (position % 3 == 0) d.harq_base = 64'h0000_0010_0000_2000;
        if (position % 5 == 4) begin
          d.qm = 4'd3;
          rejected++;
        end
        post_want(d, position % 5 == 4 ? ST_BAD_QM : ST_OK);
      end
      ring_doorbell();
      check_table($sformatf("lap step %0d", step));
      retire_one();
      step++;
    end
    expect_reg(R_CMPL_HEAD, next_index);
    expect_reg(R_CNT_DONE, next_index);
    expect_reg(R_CNT_REJECTED, rejected);

    standalone_mask_checks();

    // RING SIZE GATES THE FETCH
    // DESC_TAIL is moved beyond the ring on purpose, only the completion ring stops the fetch.
    apb_write(R_CTRL, 0);
    apb_write(R_RING_LOG2, 1);
    ring_size  = 2;
    base_index = next_index;
    post(good(16'h0800));
    post(good(16'h0801));
    apb_write(R_DESC_TAIL, base_index + 4);
    apb_write(R_CTRL, 3);
    expect_job(base_index, ST_OK, 16'h0800);
    expect_job(base_index + 1, ST_OK, 16'h0801);
    repeat (60) @(negedge clk);
    expect_reg(R_DESC_HEAD, base_index + 2);
    post(good(16'h0802));
    post(good(16'h0803));
    complete(slot_of(base_index), 1'b1);
    done_count++;
    repeat (60) @(negedge clk);
    expect_reg(R_DESC_HEAD, base_index + 2);
    expect_reg(R_CMPL_HEAD, base_index + 1);
    apb_write(R_CMPL_TAIL, base_index + 1);
    expect_job(base_index + 2, ST_OK, 16'h0802);
    repeat (60) @(negedge clk);
    expect_reg(R_DESC_HEAD, base_index + 3);
    complete_all_until(next_index);
    expect_reg(R_DESC_HEAD, next_index);

    // EVENTS AND CAUSES
    apb_write(R_IRQ_STATUS, 32'h7E);
    @(negedge clk);
    events = '{stray_beat: 1'b1, harq_err: 1'b1, out_err: 1'b1, blk_fail: 1'b1};
    @(negedge clk);
    events = '{stray_beat: 1'b1, harq_err: 1'b0, out_err: 1'b0, blk_fail: 1'b1};
    @(negedge clk);
    events = '0;
    expect_reg(R_CNT_DROPPED, 2);
    expect_reg(R_CNT_BLK_FAIL, 2);
    expect_reg(R_CNT_HARQ_ERR, 1);
    expect_reg(R_IRQ_STATUS, 32'h38);
    apb_write(R_IRQ_STATUS, 32'h38);
    expect_reg(R_IRQ_STATUS, 0);
    // a cause raised in the cycle of its clear stays set
    apb_write(R_IRQ_STATUS, 0);
    stray_with_access = 1'b1;
    apb_write(R_IRQ_STATUS, 32'h8);
    stray_with_access = 1'b0;
    expect_reg(R_IRQ_STATUS, 32'h8);
    expect_reg(R_CNT_DROPPED, 3);
    apb_write(R_IRQ_ENABLE, 32'h8);
    repeat (2) @(negedge clk);
    check("irq for stray", 64'(irq), 1);
    apb_write(R_IRQ_STATUS, 32'h8);
    repeat (2) @(negedge clk);
    check("irq cleared", 64'(irq), 0);
    expect_reg(R_STATUS, 32'h5);

    // COMPLETION COUNTS AND MISSES
    expect_reg(R_CNT_CMPL, done_count);
    expect_reg(R_CNT_DONE, done_count);
    expect_reg(R_CNT_MISS, 0);
    apb_write(R_IRQ_ENABLE, 32'(1) << IRQ_MISS);
    base_index = next_index;
    post(good(16'h0B00));
    ring_doorbell();
    wait_validated(base_index);
    cmpl_miss = 1'b1;
    complete(slot_of(base_index), 1'b1);
    cmpl_miss = 1'b0;
    done_count++;
    apb_write(R_CMPL_TAIL, 32'(done_count));
    expect_reg(R_CNT_CMPL, done_count);
    expect_reg(R_CNT_MISS, 1);
    for (int unsigned k = 1; k < CELLS; k++) begin
      expect_reg(cell_reg(k, R_CNT_CMPL), 0);
      expect_reg(cell_reg(k, R_CNT_MISS), 0);
    end
    expect_reg(R_IRQ_STATUS, 32'(1) << IRQ_MISS);
    check("irq for a miss", 64'(irq), 1);
    apb_write(R_IRQ_STATUS, 32'(1) << IRQ_MISS);
    repeat (2) @(negedge clk);
    check("irq after clearing the miss", 64'(irq), 0);
    apb_write(R_IRQ_ENABLE, 0);

    // MODE AND TIME
    mode_checks();
    time_checks();

    // DEADLINE MODE
    deadline_checks();

    // COVERAGE OF THE PER-CYCLE CHECKS
    check("context reads compared", 64'(ctx_reads > 10000), 1);
    check("cycles with a same-page wait", 64'(wait_cycles > 100), 1);
    dl_posted = 0;
    for (int unsigned k = 0; k < CELLS; k++) dl_posted += cell_next[k] - cell_first[k];
    check("jobs fetched", 64'(fetch_count), 64'(next_index + dl_posted));
    if (JOB_SLOTS < NUM_SLOTS) begin
      check("cycles with unused slots checked", 64'(idle_cycles > 10000), 1);
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
