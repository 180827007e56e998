// Testbench of the downlink job queue behind the APB page split and a real segmentation engine.
module tb_dlq;
  import wz_pkg::*;
  import wz_tb_pkg::*;

`ifdef LANES
  localparam int unsigned LANES = `LANES;
`else
  localparam int unsigned LANES = 384;
`endif
  localparam wz_cfg_t CFG = '{
      lanes: LANES,
      engines: 2,
      job_slots: NUM_SLOTS,
      max_cb: MAX_CB,
      tag_w: TAG_W,
      sys_id_w: SYS_ID_W,
      harq_id_w: HARQ_ID_W,
      harq_stride: HARQ_STRIDE,
      uci_slots: 4,
      pol_list: 8,
      cells: WZ_CFG_DEFAULT.cells
  };
  localparam longint unsigned WATCHDOG = 3_000_000;

  // DOWNLINK REGISTERS
  localparam logic [11:0] R_ID = 12'h800;
  localparam logic [11:0] R_CTRL = 12'h804;
  localparam logic [11:0] R_STATUS = 12'h808;
  localparam logic [11:0] R_RESTART = 12'h80C;
  localparam logic [11:0] R_DESC_BASE_LO = 12'h810;
  localparam logic [11:0] R_DESC_BASE_HI = 12'h814;
  localparam logic [11:0] R_RING_LOG2 = 12'h818;
  localparam logic [11:0] R_DESC_TAIL = 12'h81C;
  localparam logic [11:0] R_DESC_HEAD = 12'h820;
  localparam logic [11:0] R_CMPL_BASE_LO = 12'h824;
  localparam logic [11:0] R_CMPL_BASE_HI = 12'h828;
  localparam logic [11:0] R_CMPL_HEAD = 12'h82C;
  localparam logic [11:0] R_CMPL_TAIL = 12'h830;
  localparam logic [11:0] R_IRQ_STATUS = 12'h840;
  localparam logic [11:0] R_IRQ_ENABLE = 12'h844;
  localparam logic [11:0] R_FATAL_INDEX = 12'h848;
  localparam logic [11:0] R_ABORT = 12'h850;
  localparam logic [11:0] R_ABORT_STATUS = 12'h854;
  localparam logic [11:0] R_CNT_DONE = 12'h870;
  localparam logic [11:0] R_CNT_REJECTED = 12'h874;
  localparam logic [11:0] R_CNT_BLOCKS = 12'h878;
  localparam logic [11:0] R_UL_ID = 12'h000;

  localparam addr_t DESC_BASE = 48'h0012_3456_7000;
  localparam addr_t CMPL_BASE = 48'h0000_8800_0F60;  // only 32-byte aligned
  // Every second halt moves the completion ring here before the restart, and
  // the failed position at the old base keeps failing, so the record written
  // again must go to the new base.
  localparam addr_t CMPL_BASE_MOVED = 48'h0000_8804_2FA0;

  localparam int unsigned ABORT_FOUND = 1;
  localparam int unsigned ABORT_CLOSING = 2;

  // CASES
  typedef struct {
    int unsigned idx;
    logic [7:0]  desc[64];
    bit          desc_err;
    bit          accepted;
    int unsigned gate;
    int unsigned abort_plan;
    bit          cmpl_fail;
    dl_end_e     cause;
    int unsigned blocks;
    bit          out_err;
    logic [7:0]  record[32];
    int unsigned ctx[10];     // c, kp, k, zc, ils, ncb, k0, e0, e1, n_e0
  } job_case_t;

  typedef struct {
    int unsigned log2;
    int          reset_after;
    int unsigned first;         // position in the case list
    int unsigned count;
    longint      cnt_done;
    longint      cnt_rejected;
    longint      cnt_blocks;
    logic [5:0]  irq;
  } group_case_t;

  job_case_t cases[$];
  group_case_t groups[$];

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge

  always #1ns clk = ~clk;

  // DUT AND NEIGHBOURS
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  apb_req_t up_apb_req;
  apb_rsp_t up_apb_rsp;
  apb_req_t dl_apb_req;
  apb_rsp_t dl_apb_rsp;
  axi_sys_req_t axi_req;
  axi_sys_rsp_t axi_rsp;
  wz_seg_req_t [1:0] arb_req;
  logic [1:0] arb_req_valid;
  logic [1:0] arb_req_ready;
  wz_seg_rsp_t [1:0] arb_rsp;
  logic [1:0] arb_rsp_valid;
  logic [1:0] arb_rsp_ready;
  wz_seg_req_t seg_req;
  logic seg_req_valid;
  logic seg_req_ready;
  wz_seg_rsp_t seg_rsp;
  logic seg_rsp_valid;
  logic seg_rsp_ready;
  wz_dl_slot_state_t slots;
  wz_dl_job_tag_t job;
  logic job_valid;
  logic job_ready;
  logic [DL_SLOT_W-1:0] src_ctx_slot;
  wz_dl_src_ctx_t src_ctx;
  logic [DL_SLOT_W-1:0] enc_ctx_slot;
  wz_dl_enc_ctx_t enc_ctx;
  logic [DL_SLOT_W-1:0] rm_ctx_slot;
  wz_dl_rm_ctx_t rm_ctx;
  wz_dl_done_t done;
  logic done_valid;
  logic done_ready;
  logic irq;

  wz_apb_master u_apb (
      .clk  (clk),
      .rst_n(rst_n),
      .req_o(apb_req),
      .rsp_i(apb_rsp)
  );

  wz_apb_page u_page (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .up_req_o (up_apb_req),
      .up_rsp_i (up_apb_rsp),
      .dl_req_o (dl_apb_req),
      .dl_rsp_i (dl_apb_rsp),
      // The bench never addresses the UCI page.
      .uci_req_o(),
      .uci_rsp_i('0)
  );

  // Uplink page, its register file alone with idle job inputs
  wz_jobq_regs u_up_regs (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .apb_req_i      (up_apb_req),
      .apb_rsp_o      (up_apb_rsp),
      .running_o      (),
      .desc_base_o    (),
      .ring_mask_o    (),
      .desc_head_o    (),
      .desc_tail_o    (),
      .cmpl_tail_o    (),
      .fetch_i        (1'b0),
      .cmpl_ok_i      (1'b0),
      .cmpl_fail_i    (1'b0),
      .cmpl_fail_idx_i('0),
      .reject_i       (1'b0),
      .desc_err_i     (1'b0),
      .events_i       ('0),
      .busy_count_i   ('0),
      .abort_valid_o  (),
      .abort_tag_o    (),
      .abort_found_i  (1'b0),
      .regs_o         (),
      .irq_o          ()
  );

  wz_dlq #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .apb_req_i      (dl_apb_req),
      .apb_rsp_o      (dl_apb_rsp),
      .axi_req_o      (axi_req),
      .axi_rsp_i      (axi_rsp),
      .seg_req_o      (arb_req[1]),
      .seg_req_valid_o(arb_req_valid[1]),
      .seg_req_ready_i(arb_req_ready[1]),
      .seg_rsp_i      (arb_rsp[1]),
      .seg_rsp_valid_i(arb_rsp_valid[1]),
      .seg_rsp_ready_o(arb_rsp_ready[1]),
      .slots_o        (slots),
      .job_o          (job),
      .job_valid_o    (job_valid),
      .job_ready_i    (job_ready),
      .src_ctx_slot_i (src_ctx_slot),
      .src_ctx_o      (src_ctx),
      .enc_ctx_slot_i (enc_ctx_slot),
      .enc_ctx_o      (enc_ctx),
      .rm_ctx_slot_i  (rm_ctx_slot),
      .rm_ctx_o       (rm_ctx),
      .done_i         (done),
      .done_valid_i   (done_valid),
      .done_ready_o   (done_ready),
      .irq_o          (irq)
  );

  wz_seg_arb u_arb (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_i          (arb_req),
      .req_valid_i    (arb_req_valid),
      .req_ready_o    (arb_req_ready),
      .rsp_o          (arb_rsp),
      .rsp_valid_o    (arb_rsp_valid),
      .rsp_ready_i    (arb_rsp_ready),
      .seg_req_o      (seg_req),
      .seg_req_valid_o(seg_req_valid),
      .seg_req_ready_i(seg_req_ready),
      .seg_rsp_i      (seg_rsp),
      .seg_rsp_valid_i(seg_rsp_valid),
      .seg_rsp_ready_o(seg_rsp_ready)
  );

  wz_seg #(
      .CFG(CFG)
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

  wz_axi_mem #(
      .NAME("sys")
  ) u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(axi_req),
      .rsp_o(axi_rsp)
  );

  // UPLINK COMPETITOR
  // Requester 0 of the arbiter asks for a fixed segmentation now and then, so
  // that downlink requests wait behind it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_req[0] <= '0;
      arb_req_valid[0] <= 1'b0;
      arb_rsp_ready[0] <= 1'b0;
    end else begin
      arb_rsp_ready[0] <= 1'b1;
      if (arb_req_valid[0] && arb_req_ready[0]) begin
        arb_req_valid[0] <= 1'b0;
      end else if (!arb_req_valid[0] && $urandom_range(0, 99) < 3) begin
        arb_req[0] <= '{
            slot: 3'd5,
            bg2: 1'b0,
            crc_type: CRC_TYPE_24A,
            tbs: 21'd40000,
            g: 24'd60000,
            qm: 4'd2,
            layers: 3'd1,
            rv: 2'd0,
            lbrm: 1'b0,
            n_ref: 32'd0
        };
        arb_req_valid[0] <= 1'b1;
      end
    end
  end

  // RESULTS
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(string what, logic [63:0] got, logic [63:0] want);
    if (got === want) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: got 0x%0h, expected 0x%0h", what, got, want);
    end
  endtask

  task automatic fail(string what);
    failed++;
    $display("FAIL %s at cycle %0d", what, cycle);
  endtask

  initial begin
    wait (cycle == WATCHDOG);
    $display("watchdog: test still running after %0d cycles", WATCHDOG);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  // CASE FILE
  function automatic void hex_bytes(string text, ref logic [7:0] data[], input int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      data[i] = 8'(hex_nibble(text[2*i]) * 16 + hex_nibble(text[2*i+1]));
    end
  endfunction

  task automatic load_cases(string path);
    int fd;
    string line;
    string kind;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("case file %s missing", path));
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (skip_line(line)) continue;
      void'($sscanf(line, "%s", kind));
      if (kind == "group") begin
        group_case_t g;
        void'($sscanf(line, "group %d %d %d", g.log2, g.reset_after, g.count));
        g.first = cases.size();
        groups.push_back(g);
      end else if (kind == "end") begin
        void'($sscanf(
            line,
            "end %d %d %d %h",
            groups[$].cnt_done,
            groups[$].cnt_rejected,
            groups[$].cnt_blocks,
            groups[$].irq
        ));
      end else begin
        job_case_t c;
        string desc_text;
        string record_text;
        int unsigned flags[9];
        logic [7:0] bytes[];
        int n;
        n = $sscanf(
            line,
            "job %d %s %d %d %d %d %d %d %d %d %s %d %d %d %d %d %d %d %d %d %d",
            c.idx,
            desc_text,
            flags[0],
            flags[1],
            flags[2],
            flags[3],
            flags[4],
            flags[5],
            flags[6],
            flags[7],
            record_text,
            c.ctx[0],
            c.ctx[1],
            c.ctx[2],
            c.ctx[3],
            c.ctx[4],
            c.ctx[5],
            c.ctx[6],
            c.ctx[7],
            c.ctx[8],
            c.ctx[9]
        );
        if (n != 21) fail($sformatf("malformed case line '%s'", line));
        c.desc_err = flags[0][0];
        c.accepted = flags[1][0];
        c.gate = flags[2];
        c.abort_plan = flags[3];
        c.cmpl_fail = flags[4][0];
        c.cause = dl_end_e'(flags[5]);
        c.blocks = flags[6];
        c.out_err = flags[7][0];
        bytes = new[64];
        hex_bytes(desc_text, bytes, 64);
        foreach (c.desc[i]) c.desc[i] = bytes[i];
        hex_bytes(record_text, bytes, 32);
        foreach (c.record[i]) c.record[i] = bytes[i];
        cases.push_back(c);
      end
    end
    $fclose(fd);
  endtask

  // RUN STATE
  // Jobs of the running group by ring index, and what the monitors saw of them.
  job_case_t run_jobs[int unsigned];
  int unsigned ring_size = 2;
  int unsigned fetch_count = 0;
  int unsigned cmpl_count = 0;  // completions written with OKAY
  int unsigned issue_next = 0;
  int unsigned occupant[DL_SLOTS];
  bit validated[int unsigned];
  bit accepted_of[int unsigned];  // every job since reset, for the issue order
  bit abort_done[int unsigned];
  bit cmpl_failed[int unsigned];
  bit halt_seen = 0;
  int unsigned halt_index = 0;
  addr_t cmpl_base = CMPL_BASE;  // completion ring base programmed now
  bit move_base = 0;  // the next halt moves the completion ring
  int unsigned aw_count = 0;
  addr_t aw_addr_q[$];
  int unsigned issued[$];
  int unsigned ctx_queue[$];
  logic [DL_SLOTS-1:0] busy_seen = '0;
  logic [DL_SLOTS-1:0] ready_seen = '0;

  function automatic bit known(int unsigned index);
    return run_jobs.exists(index);
  endfunction

  // SLOT, ISSUE AND COMPLETION MONITOR
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_count = 0;
      cmpl_count  = 0;
      issue_next  = 0;
      busy_seen   = '0;
      ready_seen  = '0;
      halt_seen   = 0;
      validated.delete();
      accepted_of.delete();
      abort_done.delete();
      cmpl_failed.delete();
      aw_addr_q.delete();
      issued.delete();
    end else begin
      for (int unsigned s = 0; s < DL_SLOTS; s++) begin
        if (slots.busy[s] && !busy_seen[s]) begin
          if (fetch_count % DL_SLOTS != s)
            fail($sformatf("job %0d fetched into slot %0d", fetch_count, s));
          if (!known(fetch_count)) fail($sformatf("job %0d fetched but never posted", fetch_count));
          occupant[s] = fetch_count;
          fetch_count++;
        end
        if (slots.ready[s] && !ready_seen[s]) begin
          validated[occupant[s]] = 1;
          if (known(occupant[s]))
            check($sformatf("job %0d accepted", occupant[s]), 64'(slots.accepted[s]),
                  64'(run_jobs[occupant[s]].accepted));
        end
      end
      busy_seen  = slots.busy;
      ready_seen = slots.ready;

      // accepted jobs only, in ring order
      if (job_valid && job_ready) begin
        while (accepted_of.exists(issue_next) && !accepted_of[issue_next]) issue_next++;
        check("job tag index", 64'(job.idx), 64'(issue_next & 16'hFFFF));
        check("job tag slot", 64'(job.slot), 64'(issue_next % DL_SLOTS));
        issued.push_back(issue_next);
        ctx_queue.push_back(issue_next);
        issue_next++;
      end

      // completion writes
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        aw_addr_q.push_back(axi_req.aw.addr);
        aw_count++;
        check("completion burst length", 64'(axi_req.aw.len), 64'd1);
      end
      if (axi_req.b_ready && axi_rsp.b_valid) begin
        addr_t addr;
        int unsigned index;
        addr  = aw_addr_q.pop_front();
        index = cmpl_count;
        if (!known(index)) begin
          fail($sformatf("completion at 0x%012h with no job %0d", addr, index));
        end else begin
          check($sformatf("job %0d completion address", index), 64'(addr),
                64'(cmpl_base + addr_t'(32 * (index % ring_size))));
          for (int unsigned i = 0; i < 32; i++) begin
            logic [7:0] got;
            got = u_mem.peek(addr + addr_t'(i));
            if (got !== run_jobs[index].record[i]) begin
              fail($sformatf(
                   "job %0d completion byte %0d: got 0x%02h, expected 0x%02h",
                   index,
                   i,
                   got,
                   run_jobs[index].record[i]
                   ));
            end else begin
              passed++;
            end
          end
          if (axi_rsp.b.resp == RESP_OKAY) begin
            if (run_jobs[index].cmpl_fail && !cmpl_failed.exists(index))
              fail($sformatf("job %0d completion written though its write failed", index));
            cmpl_count++;
          end else begin
            if (!run_jobs[index].cmpl_fail || cmpl_failed.exists(index))
              fail($sformatf("job %0d completion write error not planned", index));
            cmpl_failed[index] = 1;
            halt_seen = 1;
            halt_index = index;
          end
        end
      end
    end
  end

  // WZ_ENC_SRC SIDE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_ready <= 1'b0;
    else job_ready <= ($urandom_range(0, 2) != 0);
  end

  // Context reads of each issued job, one cycle from slot to context
  int ctx_pending = -1;

  task automatic check_ctx(int unsigned index);
    job_case_t c;
    logic [47:0] payload_addr;
    logic [47:0] out_addr;
    logic [31:0] word0;
    c = run_jobs[index];
    word0 = {c.desc[3], c.desc[2], c.desc[1], c.desc[0]};
    for (int i = 0; i < 6; i++) begin
      payload_addr[8*i+:8] = c.desc[32+i];
      out_addr[8*i+:8] = c.desc[40+i];
    end
    check($sformatf("job %0d src payload_addr", index), 64'(src_ctx.payload_addr),
          64'(payload_addr));
    check($sformatf("job %0d src tbs", index), 64'(src_ctx.tbs), 64'({
          c.desc[11], c.desc[10], c.desc[9], c.desc[8]}));
    check($sformatf("job %0d src crc", index), 64'(src_ctx.crc_type), 64'(word0[17:16]));
    check($sformatf("job %0d src bg2", index), 64'(src_ctx.bg2), 64'(word0[18]));
    check($sformatf("job %0d src c kp k zc", index), {
          16'(src_ctx.c), 16'(src_ctx.kp), 16'(src_ctx.k), 16'(src_ctx.zc)}, {
          16'(c.ctx[0]), 16'(c.ctx[1]), 16'(c.ctx[2]), 16'(c.ctx[3])});
    check($sformatf("job %0d src l_cb", index), 64'(src_ctx.l_cb), c.ctx[0] > 1 ? 64'd24 : 64'd0);
    check($sformatf("job %0d enc ils ncb k0", index), {
          16'(enc_ctx.ils), 16'(enc_ctx.ncb), 16'(enc_ctx.k0)}, {
          16'(c.ctx[4]), 16'(c.ctx[5]), 16'(c.ctx[6])});
    check($sformatf("job %0d enc e0 e1 n_e0", index), {
          24'(enc_ctx.e0), 24'(enc_ctx.e1), 16'(enc_ctx.n_e0)}, {
          24'(c.ctx[7]), 24'(c.ctx[8]), 16'(c.ctx[9])});
    check($sformatf("job %0d enc bg2 zc kp k", index), {
          16'(enc_ctx.bg2), 16'(enc_ctx.zc), 16'(enc_ctx.kp), 16'(enc_ctx.k)}, {
          16'(word0[18]), 16'(c.ctx[3]), 16'(c.ctx[1]), 16'(c.ctx[2])});
    check($sformatf("job %0d rm qm g", index), {32'(rm_ctx.qm), 32'(rm_ctx.g)}, {
          32'(word0[27:24]), {c.desc[15], c.desc[14], c.desc[13], c.desc[12]}});
    check($sformatf("job %0d rm out_addr", index), 64'(rm_ctx.out_addr), 64'(out_addr));
    check($sformatf("job %0d rm e0 e1 n_e0 ncb", index), {
          16'(rm_ctx.e0), 16'(rm_ctx.e1), 16'(rm_ctx.n_e0), 16'(rm_ctx.ncb)}, {
          16'(c.ctx[7]), 16'(c.ctx[8]), 16'(c.ctx[9]), 16'(c.ctx[5])});
  endtask

  initial begin
    src_ctx_slot = '0;
    enc_ctx_slot = '0;
    rm_ctx_slot  = '0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        ctx_queue.delete();
        ctx_pending = -1;
        continue;
      end
      if (ctx_pending >= 0) begin
        check_ctx(ctx_pending);
        ctx_pending = -1;
      end
      if (ctx_queue.size() > 0) begin
        ctx_pending  = ctx_queue.pop_front();
        src_ctx_slot = DL_SLOT_W'(ctx_pending);
        enc_ctx_slot = DL_SLOT_W'(ctx_pending);
        rm_ctx_slot  = DL_SLOT_W'(ctx_pending);
      end else begin
        src_ctx_slot = DL_SLOT_W'($urandom);
        enc_ctx_slot = DL_SLOT_W'($urandom);
        rm_ctx_slot  = DL_SLOT_W'($urandom);
      end
    end
  end

  // WZ_RM SIDE
  // One done report per issued job, after a random delay and after its gate
  // job is validated and aborted as planned.
  typedef enum {
    D_IDLE,
    D_WAIT,
    D_DRIVE
  } done_state_e;

  done_state_e done_state = D_IDLE;
  longint done_time;
  int unsigned done_index;

  function automatic bit gate_open(int unsigned index);
    int unsigned gate;
    gate = run_jobs[index].gate;
    if (!validated.exists(gate)) return 0;
    if (known(gate) && run_jobs[gate].abort_plan == ABORT_FOUND && !abort_done.exists(gate))
      return 0;
    if (run_jobs[index].abort_plan == ABORT_CLOSING && cmpl_count != index) return 0;
    return 1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done <= '0;
      done_state = D_IDLE;
    end else begin
      case (done_state)
        D_IDLE: begin
          if (issued.size() > 0) begin
            done_index = issued.pop_front();
            done_time  = cycle + longint'($urandom_range(0, 40));
            done_state = D_WAIT;
          end
        end
        D_WAIT: begin
          if (cycle >= done_time && gate_open(done_index)) begin
            if (run_jobs[done_index].abort_plan == ABORT_CLOSING) u_mem.hold_writes = 1;
            done_valid <= 1'b1;
            done <= '{
                slot: DL_SLOT_W'(done_index),
                blocks: CB_W'(run_jobs[done_index].blocks),
                cause: run_jobs[done_index].cause,
                out_err: run_jobs[done_index].out_err
            };
            done_state = D_DRIVE;
          end
        end
        default: begin
          if (done_ready) begin
            done_valid <= 1'b0;
            done_state = D_IDLE;
          end
        end
      endcase
    end
  end

  // SOFTWARE
  logic [31:0] value;

  task automatic expect_reg(logic [11:0] addr, logic [31:0] want, string what = "");
    u_apb.apb_read(addr, value);
    check($sformatf("register 0x%03h %s", addr, what), 64'(value), 64'(want));
  endtask

  task automatic place(int unsigned index);
    addr_t addr;
    addr = DESC_BASE + addr_t'(64 * (index % ring_size));
    for (int unsigned i = 0; i < 64; i++) u_mem.mem[addr+addr_t'(i)] = run_jobs[index].desc[i];
    if (run_jobs[index].desc_err) u_mem.faults.push_back(addr + addr_t'(16 * $urandom_range(0, 3)));
    if (run_jobs[index].cmpl_fail)
      u_mem.faults.push_back(cmpl_base + addr_t'(32 * (index % ring_size)));
  endtask

  task automatic program_rings();
    u_apb.apb_write(R_DESC_BASE_LO, DESC_BASE[31:0] | 32'h3F);
    u_apb.apb_write(R_DESC_BASE_HI, 32'(DESC_BASE[47:32]) | 32'hABCD_0000);
    u_apb.apb_write(R_CMPL_BASE_LO, CMPL_BASE[31:0] | 32'h1F);
    u_apb.apb_write(R_CMPL_BASE_HI, 32'(CMPL_BASE[47:32]));
    cmpl_base = CMPL_BASE;
    u_apb.apb_write(R_CTRL, 32'h1);
    expect_reg(R_DESC_BASE_LO, DESC_BASE[31:0]);
    expect_reg(R_DESC_BASE_HI, 32'(DESC_BASE[47:32]));
    expect_reg(R_CMPL_BASE_LO, CMPL_BASE[31:0]);
  endtask

  // Halt on a failed completion write, checks while halted and the restart.
  task automatic handle_halt();
    logic [31:0] head_before;
    int unsigned aw_before;
    addr_t stale;
    halt_seen = 0;
    u_apb.apb_read(R_DESC_HEAD, head_before);
    aw_before = aw_count;
    repeat (200) @(negedge clk);
    u_apb.apb_read(R_STATUS, value);
    check("RUNNING and HALTED while halted", 64'(value[1:0]), 64'b10);
    expect_reg(R_FATAL_INDEX, halt_index);
    u_apb.apb_read(R_IRQ_STATUS, value);
    check("FATAL cause", 64'(value[2]), 64'd1);
    expect_reg(R_DESC_HEAD, head_before, "no fetch while halted");
    check("no completion while halted", 64'(aw_count), 64'(aw_before));
    stale = '0;
    if (move_base) begin
      addr_t old_base;
      addr_t new_base;
      old_base = cmpl_base;
      new_base = (old_base == CMPL_BASE) ? CMPL_BASE_MOVED : CMPL_BASE;
      // planned failures of later completions follow the ring
      foreach (u_mem.faults[i]) begin
        if (u_mem.faults[i] >= old_base && u_mem.faults[i] < old_base + addr_t'(32 * ring_size))
          u_mem.faults[i] = u_mem.faults[i] - old_base + new_base;
      end
      stale = old_base + addr_t'(32 * (halt_index % ring_size));
      u_mem.faults.push_back(stale);
      u_apb.apb_write(R_CMPL_BASE_LO, new_base[31:0]);
      u_apb.apb_write(R_CMPL_BASE_HI, 32'(new_base[47:32]));
      cmpl_base = new_base;
    end
    move_base = !move_base;
    u_apb.apb_write(R_RESTART, 32'h1);
    // Once the record is written again (or fails again, which the monitor
    // reports), the failing position at the old base is taken away.
    if (stale != '0) begin
      int found[$];
      for (int unsigned waited = 0; waited < 5000; waited++) begin
        if (cmpl_count > halt_index || halt_seen) break;
        @(negedge clk);
      end
      found = u_mem.faults.find_first_index(a) with (a == stale);
      if (found.size() != 0) u_mem.faults.delete(found[0]);
    end
  endtask

  task automatic post_and_retire(int unsigned first, int unsigned count, int reset_after);
    int unsigned posted;
    int unsigned consumed;
    posted   = first;
    consumed = first;
    while (consumed != first + count) begin
      if (reset_after >= 0 && cmpl_count >= first + reset_after) return;
      if (halt_seen) handle_halt();
      while (posted < first + count && posted - consumed < ring_size) begin
        place(posted);
        posted++;
        u_apb.apb_write(R_DESC_TAIL, 32'(posted & 16'hFFFF));
      end
      u_apb.apb_read(R_CMPL_HEAD, value);
      if (value[15:0] != 16'(consumed)) begin
        consumed = consumed + 32'(16'(value[15:0] - 16'(consumed)));
        u_apb.apb_write(R_CMPL_TAIL, value);
      end
      repeat ($urandom_range(0, 20)) @(negedge clk);
    end
  endtask

  // Abort requests in ring order, each once its job is validated
  task automatic run_aborts(int unsigned first, int unsigned count);
    for (int unsigned index = first; index < first + count; index++) begin
      job_case_t c;
      c = run_jobs[index];
      if (c.abort_plan == ABORT_FOUND) begin
        while (!validated.exists(index)) @(negedge clk);
        repeat ($urandom_range(0, 5)) @(negedge clk);
        u_apb.apb_write(R_ABORT, 32'h8000_0000 | {16'h0, c.desc[1], c.desc[0]});
        expect_reg(R_ABORT_STATUS, 32'h1, $sformatf("abort of job %0d found", index));
        u_apb.apb_write(R_ABORT, 32'h8000_FFFF);
        expect_reg(R_ABORT_STATUS, 32'h2, "abort of an unknown tag");
        u_apb.apb_write(R_ABORT, {16'h0, c.desc[1], c.desc[0]});
        expect_reg(R_ABORT_STATUS, 32'h2, "write without go bit");
        abort_done[index] = 1;
      end else if (c.abort_plan == ABORT_CLOSING) begin
        while (!(slots.closing[index%DL_SLOTS] && occupant[index%DL_SLOTS] == index && u_mem.hold_writes))
        @(negedge clk);
        u_apb.apb_write(R_ABORT, 32'h8000_0000 | {16'h0, c.desc[1], c.desc[0]});
        expect_reg(R_ABORT_STATUS, 32'h2, $sformatf("abort of closing job %0d ignored", index));
        u_mem.hold_writes = 0;
      end
    end
  endtask

  // Registers, causes and irq at the end of a group
  task automatic end_checks(group_case_t g, int unsigned end_index);
    int unsigned limit;
    limit = 0;
    do begin
      u_apb.apb_read(R_STATUS, value);
      limit++;
    end while (value != 32'h5 && limit < 200);
    check("status at group end", 64'(value), 64'h5);
    expect_reg(R_DESC_HEAD, end_index & 16'hFFFF);
    expect_reg(R_CMPL_HEAD, end_index & 16'hFFFF);
    expect_reg(R_CNT_DONE, 32'(g.cnt_done));
    expect_reg(R_CNT_REJECTED, 32'(g.cnt_rejected));
    expect_reg(R_CNT_BLOCKS, 32'(g.cnt_blocks));
    expect_reg(R_IRQ_STATUS, {26'd0, g.irq[5:1], 1'b0});
    check("irq with causes disabled", 64'(irq), 64'd0);

    u_apb.apb_write(R_IRQ_ENABLE, 32'h3F);
    expect_reg(R_IRQ_ENABLE, 32'h3E);
    repeat (2) @(negedge clk);
    check("irq with causes enabled", 64'(irq), 64'(g.irq[5:1] != 0));
    u_apb.apb_write(R_IRQ_STATUS, 32'h3F);
    expect_reg(R_IRQ_STATUS, 32'h0, "after write-one-to-clear");
    repeat (2) @(negedge clk);
    check("irq after clearing", 64'(irq), 64'd0);
    u_apb.apb_write(R_IRQ_ENABLE, 32'h0);

    // completion level
    u_apb.apb_write(R_CTRL, 32'h3);
    u_apb.apb_write(R_CMPL_TAIL, 32'((end_index - 1) & 16'hFFFF));
    expect_reg(R_IRQ_STATUS, 32'h1, "CMPL level");
    repeat (2) @(negedge clk);
    check("irq on CMPL with CMPL_IE", 64'(irq), 64'd1);
    u_apb.apb_write(R_CMPL_TAIL, 32'(end_index & 16'hFFFF));
    repeat (2) @(negedge clk);
    check("irq after the tail catches up", 64'(irq), 64'd0);
    u_apb.apb_write(R_CTRL, 32'h1);
    expect_reg(R_UL_ID, 32'h575A_0100, "uplink page");
  endtask

  task automatic reset_checks();
    logic [11:0] zero_regs[$] = '{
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
        R_IRQ_STATUS,
        R_IRQ_ENABLE,
        R_FATAL_INDEX,
        R_ABORT_STATUS,
        R_CNT_DONE,
        R_CNT_REJECTED,
        R_CNT_BLOCKS,
        12'h87C,
        12'h7FC
    };
    expect_reg(R_STATUS, 32'h4, "after reset");
    foreach (zero_regs[i]) expect_reg(zero_regs[i], 32'h0, "after reset");
    check("irq after reset", 64'(irq), 64'd0);
  endtask

  // Reset while jobs are in flight. It is released just after a clock edge so
  // that the next APB setup phase falls in the first cycle out of reset.
  task automatic mid_traffic_reset();
    @(negedge clk);
    rst_n = 1'b0;
    u_mem.hold_writes = 0;
    u_mem.faults.delete();
    repeat (3) @(negedge clk);
    check("pready in reset", 64'(apb_rsp.pready), 64'd0);
    check("AXI valid and ready in reset", 64'({
          axi_req.ar_valid, axi_req.r_ready, axi_req.aw_valid, axi_req.w_valid, axi_req.b_ready}),
          64'd0);
    check("job, done and segmentation handshakes in reset", 64'({
          job_valid, done_ready, arb_req_valid[1], arb_rsp_ready[1]}), 64'd0);
    check("irq in reset", 64'(irq), 64'd0);
    @(posedge clk);
    #0.2ns rst_n = 1'b1;
    fork
      begin
        u_apb.apb_read(R_ID, value);
        check("DL_ID read in the first cycle out of reset", 64'(value), 64'h575A_D100);
      end
      begin
        @(posedge clk);
        #0.1ns;
        check("setup phase in the first cycle out of reset", 64'({apb_req.psel, apb_req.penable}),
              64'b10);
        @(posedge clk);
        #0.1ns;
        check("PREADY in the access phase after it", 64'({apb_req.penable, apb_rsp.pready}),
              64'b11);
      end
    join
    reset_checks();
  endtask

  // SEQUENCE
  initial begin
    string path;
    int unsigned index;
    done_valid = 1'b0;
    done = '0;
    arb_req[1] = '0;
    if (!$value$plusargs("cases=%s", path)) path = "cases.txt";
    load_cases(path);

    #100ps rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check("reset pready", 64'(apb_rsp.pready), 0);
    check("reset AXI", 64'({axi_req.ar_valid, axi_req.aw_valid, axi_req.w_valid}), 0);
    @(posedge clk);
    #0.2ns rst_n = 1'b1;
    expect_reg(R_ID, 32'h575A_D100, "in the first cycle out of reset");
    reset_checks();
    expect_reg(R_UL_ID, 32'h575A_0100, "uplink page");
    u_mem.configure(5, 100, 80);
    u_mem.id_map.push_back('{base: '0, limit: '1, read_id: SYS_ID_DLQ, write_id: SYS_ID_DLQ});
    program_rings();

    index = 0;
    foreach (groups[n]) begin
      group_case_t g;
      g = groups[n];
      run_jobs.delete();
      for (int unsigned i = 0; i < g.count; i++) begin
        run_jobs[cases[g.first+i].idx] = cases[g.first+i];
        accepted_of[cases[g.first+i].idx] = cases[g.first+i].accepted;
      end
      index = cases[g.first].idx;
      ring_size = (g.log2 == 0 || g.log2 > 12) ? 2 : (1 << g.log2);
      u_apb.apb_write(R_RING_LOG2, g.log2);
      $display("group %0d: %0d jobs from index %0d, ring of %0d", n, g.count, index, ring_size);
      if (g.reset_after >= 0) begin
        fork
          run_aborts(index, g.count);
        join_none
        post_and_retire(index, g.count, g.reset_after);
        disable fork;
        mid_traffic_reset();
        run_jobs.delete();
        program_rings();
        continue;
      end
      fork
        run_aborts(index, g.count);
        post_and_retire(index, g.count, -1);
      join
      end_checks(g, index + g.count);
    end

    repeat (20) @(negedge clk);
    failed += u_apb.errors + u_mem.errors;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
