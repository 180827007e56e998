// Directed bench for wz_out with emulated job table, dispatch, engines and HARQ.
module tb_out;
  import wz_pkg::*;

  localparam wz_cfg_t CFG = WZ_CFG_DEFAULT;
  localparam int unsigned ENGINES = CFG.engines;
  localparam int unsigned LANES = CFG.lanes;
  localparam longint WATCHDOG = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge

  always #5 clk = ~clk;

  // DUT
  wz_slot_state_t               slots;
  logic           [ SLOT_W-1:0] out_ctx_slot;
  wz_out_ctx_t                  out_ctx;
  logic           [ SLOT_W-1:0] cmpl_ctx_slot;
  wz_cmpl_ctx_t                 cmpl_ctx;
  wz_regs_t                     regs;
  wz_blk_alloc_t                rob_alloc;
  logic                         rob_alloc_valid;
  logic                         rob_release;
  wz_hd_word_t    [ENGINES-1:0] hd;
  logic           [ENGINES-1:0] hd_valid;
  logic           [ENGINES-1:0] hd_ready;
  wz_eng_result_t [ENGINES-1:0] res;
  logic           [ENGINES-1:0] res_valid;
  logic           [ENGINES-1:0] res_ready;
  wz_harq_done_t                harq_done;
  logic                         harq_done_valid;
  logic                         harq_done_ready;
  axi_sys_req_t                 axi_req;
  axi_sys_rsp_t                 axi_rsp;
  logic           [ SLOT_W-1:0] cmpl_start_slot;
  logic                         cmpl_start_valid;
  wz_cmpl_done_t                cmpl_done;
  logic                         cmpl_done_valid;
  logic                         out_err;
  logic                         blk_fail;

  wz_out #(
      .CFG      (CFG),
      .axi_req_t(axi_sys_req_t),
      .axi_rsp_t(axi_sys_rsp_t)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .slots_i           (slots),
      .ctx_slot_o        (out_ctx_slot),
      .ctx_i             (out_ctx),
      .cmpl_ctx_slot_o   (cmpl_ctx_slot),
      .cmpl_ctx_i        (cmpl_ctx),
      .regs_i            (regs),
      .rob_alloc_i       (rob_alloc),
      .rob_alloc_valid_i (rob_alloc_valid),
      .rob_release_o     (rob_release),
      .hd_i              (hd),
      .hd_valid_i        (hd_valid),
      .hd_ready_o        (hd_ready),
      .res_i             (res),
      .res_valid_i       (res_valid),
      .res_ready_o       (res_ready),
      .harq_done_i       (harq_done),
      .harq_done_valid_i (harq_done_valid),
      .harq_done_ready_o (harq_done_ready),
      .axi_req_o         (axi_req),
      .axi_rsp_i         (axi_rsp),
      .cmpl_start_slot_o (cmpl_start_slot),
      .cmpl_start_valid_o(cmpl_start_valid),
      .cmpl_done_o       (cmpl_done),
      .cmpl_done_valid_o (cmpl_done_valid),
      .out_err_o         (out_err),
      .blk_fail_o        (blk_fail)
  );

  tb_out_mem u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(axi_req),
      .rsp_o(axi_rsp)
  );

  // CASES
  typedef struct {
    int unsigned idx;
    status_e     status;
    bit          accepted;
    bit          abort;
    int unsigned c;
    int unsigned kp;
    int unsigned l_cb;
    int unsigned zc;
    int unsigned b_bits;
    crc_type_e   crc_type;
    logic [15:0] tag;
    addr_t       out_addr;
    addr_t       rpt_addr;
    logic [63:0] cookie;
    bit [2:0]    ing;
    bit          cmpl_fault;
    bit          fast;
    int unsigned first_block;
  } job_t;

  typedef struct {
    int unsigned    job;
    int unsigned    blk;
    wz_eng_result_t result;
    wz_harq_flags_t harq;
    int unsigned    engine;
    int unsigned    first_word;
    int unsigned    num_words;
  } block_t;

  typedef struct {
    addr_t      addr;
    logic [7:0] value;
  } byte_t;

  typedef struct {
    addr_t       addr;
    int unsigned len;
  } range_t;

  job_t                    jobs            [$];
  block_t                  blocks          [$];
  logic        [LANES-1:0] words           [$];
  byte_t                   expect_bytes    [$];
  range_t                  untouched       [$];
  int unsigned             exp_fail = 0;
  int unsigned             exp_out_err = 0;
  int unsigned             ring_mask;
  addr_t                   cmpl_base;
  bit                      fast = 1'b0;

  int                      passed = 0;
  int                      failed = 0;
  longint                  cycle = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endtask

  task automatic load_cases(input string path);
    int fd;
    string kind;
    int unsigned a[20];
    logic [63:0] w[4];
    logic [LANES-1:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, " %s", kind
    ) == 1) begin
      if (kind == "R") begin
        void'($fscanf(fd, " %d %h", ring_mask, cmpl_base));
      end else if (kind == "J") begin
        job_t j;
        void'($fscanf(
            fd,
            " %d %h %d %d %d %d %d %d %d %d %h %h %h %h %d %d %d %d %d",
            a[0],
            a[1],
            a[2],
            a[3],
            a[4],
            a[5],
            a[6],
            a[7],
            a[8],
            a[9],
            a[10],
            w[0],
            w[1],
            w[2],
            a[11],
            a[12],
            a[13],
            a[14],
            a[15]
        ));
        j.idx = a[0];
        j.status = status_e'(a[1]);
        j.accepted = a[2][0];
        j.abort = a[3][0];
        j.c = a[4];
        j.kp = a[5];
        j.l_cb = a[6];
        j.zc = a[7];
        j.b_bits = a[8];
        j.crc_type = crc_type_e'(a[9]);
        j.tag = 16'(a[10]);
        j.out_addr = addr_t'(w[0]);
        j.rpt_addr = addr_t'(w[1]);
        j.cookie = w[2];
        j.ing = {a[13][0], a[12][0], a[11][0]};
        j.cmpl_fault = a[14][0];
        j.fast = a[15][0];
        j.first_block = blocks.size();
        jobs.push_back(j);
      end else if (kind == "B") begin
        block_t b;
        void'($fscanf(
            fd,
            " %d %d %d %d %d %d %h %d %h %h %h %d %d",
            a[0],
            a[1],
            a[2],
            a[3],
            a[4],
            a[5],
            a[6],
            a[7],
            a[8],
            a[9],
            a[10],
            a[11],
            a[12]
        ));
        b.job = jobs.size() - 1;
        b.blk = a[0];
        b.result = '0;
        b.result.decoded = a[1][0];
        b.result.iterations = ITER_W'(a[2]);
        b.result.syn_ok = a[3][0];
        b.result.crc_ok = a[4][0];
        b.result.no_data = a[5][0];
        b.result.info.flags = BLK_FLAGS_W'(a[6]);
        b.result.info.sat_cnt = SAT_CNT_W'(a[8]);
        b.result.info.mag_sum = MAG_SUM_W'(a[9]);
        b.result.info.e = E_W'(a[10]);
        b.harq = '{prior_absent: a[7][0], integrity: a[7][1], wr_err: a[7][2]};
        b.engine = a[11] % ENGINES;
        b.first_word = words.size();
        b.num_words = a[12];
        blocks.push_back(b);
      end else if (kind == "H") begin
        void'($fscanf(fd, " %d %h", a[0], word));
        words.push_back(word);
      end else if (kind == "F") begin
        void'($fscanf(fd, " %h", w[0]));
        u_mem.faults.push_back(addr_t'(w[0]));
      end else if (kind == "E") begin
        byte_t e;
        void'($fscanf(fd, " %h %h", w[0], a[0]));
        e.addr  = addr_t'(w[0]);
        e.value = 8'(a[0]);
        expect_bytes.push_back(e);
      end else if (kind == "N") begin
        range_t r;
        void'($fscanf(fd, " %h %d", w[0], a[0]));
        r.addr = addr_t'(w[0]);
        r.len  = a[0];
        untouched.push_back(r);
      end else if (kind == "T") begin
        void'($fscanf(fd, " %d %d", exp_fail, exp_out_err));
      end else begin
        $fatal(1, "bad line kind %s", kind);
      end
    end
    $fclose(fd);
  endtask

  function automatic int unsigned delay(int unsigned slow_max);
    return fast ? 0 : $urandom_range(slow_max);
  endfunction

  // JOB TABLE
  // A slot takes the next job once the completion of its previous job was OKAY.
  // A freed slot gets a random context, so a late read of it shows up in the
  // records. Context reads are answered one cycle later with the table as it
  // stood at the request.
  typedef struct packed {
    logic                  busy;
    logic                  ready;
    logic                  accepted;
    logic                  abort;
    logic [RING_IDX_W-1:0] idx;
    wz_out_ctx_t           out;
    wz_cmpl_ctx_t          cmpl;
  } table_entry_t;

  table_entry_t job_table[NUM_SLOTS];

  localparam int unsigned ENTRY_WORDS = ($bits(table_entry_t) + 31) / 32;

  function automatic table_entry_t noise_entry();
    logic [ENTRY_WORDS*32-1:0] bits;
    table_entry_t entry;
    for (int unsigned word = 0; word < ENTRY_WORDS; word++) begin
      bits[word*32+:32] = $urandom;
    end
    entry = table_entry_t'(bits[$bits(table_entry_t)-1:0]);
    entry.busy = 1'b0;
    entry.ready = 1'b0;
    entry.accepted = 1'b0;
    entry.abort = 1'b0;
    return entry;
  endfunction

  always_comb begin
    slots = '0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      slots.busy[s]     = job_table[s].busy;
      slots.ready[s]    = job_table[s].ready;
      slots.accepted[s] = job_table[s].accepted;
      slots.abort[s]    = job_table[s].abort;
      slots.lap[s]      = job_table[s].idx[SLOT_W];
    end
  end

  always @(posedge clk) begin
    out_ctx  <= job_table[out_ctx_slot].out;
    cmpl_ctx <= job_table[cmpl_ctx_slot].cmpl;
  end

  int unsigned next_job = 0;
  int unsigned jobs_done = 0;
  int unsigned cmpl_fails = 0;
  int unsigned cmpl_starts = 0;
  bit          slot_busy       [NUM_SLOTS];

  task automatic fill_slots();
    while (next_job < jobs.size() && !slot_busy[next_job%NUM_SLOTS]) begin
      job_t j;
      table_entry_t entry;
      j = jobs[next_job];
      entry = '0;
      entry.busy = 1'b1;
      entry.ready = 1'b1;
      entry.accepted = j.accepted;
      entry.abort = j.abort;
      entry.idx = RING_IDX_W'(j.idx);
      entry.out.c = 10'(j.c);
      entry.out.crc_none = (j.crc_type == CRC_TYPE_NONE);
      entry.out.kp = KP_W'(j.kp);
      entry.out.l_cb = 5'(j.l_cb);
      entry.out.zc = ZC_W'(j.zc);
      entry.out.b_bits = 26'(j.b_bits);
      entry.out.out_addr = j.out_addr;
      entry.out.rpt_addr = j.rpt_addr;
      entry.cmpl.idx = RING_IDX_W'(j.idx);
      entry.cmpl.status = j.status;
      entry.cmpl.ing_truncated = j.ing[0];
      entry.cmpl.ing_overrun = j.ing[1];
      entry.cmpl.ing_timeout = j.ing[2];
      entry.cmpl.c = 10'(j.c);
      entry.cmpl.tag = j.tag;
      entry.cmpl.cookie = j.cookie;
      job_table[next_job%NUM_SLOTS] <= entry;
      slot_busy[next_job%NUM_SLOTS] = 1'b1;
      next_job++;
    end
  endtask

  int unsigned halt_count = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d, %0d of %0d jobs done", cycle, jobs_done, jobs.size());
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
    if (rst_n) fill_slots();
    if (rst_n && cmpl_start_valid) cmpl_starts++;
    if (rst_n && cmpl_done_valid) begin
      if (cmpl_done.ok) begin
        job_table[cmpl_done.slot] <= noise_entry();
        slot_busy[cmpl_done.slot] = 1'b0;
        jobs_done++;
      end else begin
        cmpl_fails++;
        halt_count = 40;
      end
    end
    // A failed completion halts the rings until software restarts them.
    if (halt_count != 0) halt_count--;
    regs.rings_running <= rst_n && halt_count == 0;
  end

  // DISPATCH
  // Reorder entries go round-robin in global block order, one per free entry.
  typedef struct {
    int unsigned block;
    longint      cycle;
  } handoff_t;

  handoff_t    engine_q        [    ENGINES] [$];
  handoff_t    harq_pending    [          $];
  bit          entry_busy      [ROB_ENTRIES];
  int unsigned release_ptr = 0;
  int unsigned alloc_next = 0;

  always @(posedge clk) begin
    if (rst_n && rob_release) begin
      entry_busy[release_ptr] = 1'b0;
      release_ptr = (release_ptr + 1) % ROB_ENTRIES;
    end
    rob_alloc_valid <= 1'b0;
    if (rst_n && alloc_next < blocks.size() && !entry_busy[alloc_next%ROB_ENTRIES] &&
        next_job > blocks[alloc_next].job && (fast || $urandom_range(
            99
        ) < 40)) begin
      block_t   blk;
      job_t     j;
      handoff_t h;
      blk = blocks[alloc_next];
      j   = jobs[blk.job];
      rob_alloc.tag.slot <= SLOT_W'(j.idx % NUM_SLOTS);
      rob_alloc.tag.idx <= RING_IDX_W'(j.idx);
      rob_alloc.tag.blk <= CB_W'(blk.blk);
      rob_alloc.tag.last <= (blk.blk == j.c - 1);
      rob_alloc.rob <= ROB_W'(alloc_next % ROB_ENTRIES);
      rob_alloc.buf_idx <= '0;
      rob_alloc_valid <= 1'b1;
      entry_busy[alloc_next%ROB_ENTRIES] = 1'b1;
      h.block = alloc_next;
      h.cycle = cycle;
      engine_q[blk.engine].push_back(h);
      harq_pending.push_back(h);
      alloc_next++;
    end
  end

  // ENGINES
  // Each engine sends the columns of one block in random order, then its result.
  int          eng_block[ENGINES];
  int unsigned eng_order[ENGINES] [$];
  int unsigned eng_wait [ENGINES];

  always @(posedge clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      if (!rst_n) begin
        eng_block[e] = -1;
      end else if (hd_valid[e] && !hd_ready[e] || res_valid[e] && !res_ready[e]) begin
        // held
      end else begin
        hd_valid[e]  <= 1'b0;
        res_valid[e] <= 1'b0;
        if (res_valid[e]) eng_block[e] = -1;
        if (eng_block[e] < 0 && engine_q[e].size() != 0 && engine_q[e][0].cycle < cycle) begin
          block_t blk;
          eng_block[e] = int'(engine_q[e].pop_front().block);
          blk = blocks[eng_block[e]];
          eng_order[e].delete();
          if (blk.result.decoded) begin
            for (int unsigned i = 0; i < blk.num_words; i++) eng_order[e].push_back(i);
            if (!fast) eng_order[e].shuffle();
          end
          eng_wait[e] = delay(40);
        end else if (eng_block[e] >= 0 && eng_wait[e] != 0) begin
          eng_wait[e]--;
        end else if (eng_block[e] >= 0 && !res_valid[e]) begin
          block_t blk;
          blk = blocks[eng_block[e]];
          if (eng_order[e].size() != 0) begin
            int unsigned col;
            col = eng_order[e].pop_front();
            hd[e].rob   <= ROB_W'(eng_block[e] % ROB_ENTRIES);
            hd[e].col   <= 5'(col);
            hd[e].bits  <= MAX_LANES'(words[blk.first_word+col]);
            hd_valid[e] <= 1'b1;
            eng_wait[e] = delay(2);
          end else begin
            wz_eng_result_t r;
            r = blk.result;
            r.rob = ROB_W'(eng_block[e] % ROB_ENTRIES);
            r.info.tag.blk = CB_W'(blk.blk);
            res[e] <= r;
            res_valid[e] <= 1'b1;
          end
        end
      end
    end
  end

  // HARQ OUTCOMES
  always @(posedge clk) begin
    if (rst_n && !(harq_done_valid && !harq_done_ready)) begin
      harq_done_valid <= 1'b0;
      if (harq_pending.size() != 0 && (fast || $urandom_range(99) < 20)) begin
        int unsigned pick;
        pick = $urandom_range(harq_pending.size() - 1);
        if (harq_pending[pick].cycle < cycle) begin
          harq_done.rob   <= ROB_W'(harq_pending[pick].block % ROB_ENTRIES);
          harq_done.flags <= blocks[harq_pending[pick].block].harq;
          harq_done_valid <= 1'b1;
          harq_pending.delete(pick);
        end
      end
    end
  end

  // EVENT COUNTS AND THROUGHPUT
  int unsigned blk_fails = 0;
  int unsigned out_errs = 0;
  longint      fast_first = -1;
  longint      fast_last = -1;
  int unsigned fast_beats = 0;
  int unsigned data_beats_left = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (blk_fail) blk_fails++;
      if (out_err) out_errs++;
    end
  end

  // The big job's hard bits are timed from its first AW to its last W beat.
  always @(posedge clk) begin
    if (rst_n && fast) begin
      foreach (jobs[i]) begin
        if (jobs[i].fast && axi_req.aw_valid && axi_rsp.aw_ready &&
            axi_req.aw.addr >= jobs[i].out_addr &&
            axi_req.aw.addr < jobs[i].out_addr + addr_t'(jobs[i].b_bits / 8)) begin
          if (fast_first < 0) fast_first = cycle;
          data_beats_left += int'(axi_req.aw.len) + 1;
        end
      end
      if (fast_first >= 0 && axi_req.w_valid && axi_rsp.w_ready && data_beats_left != 0) begin
        fast_beats++;
        fast_last = cycle;
      end
    end
  end

  // FINAL CHECKS
  task automatic final_checks();
    int unsigned bad;
    bad = 0;
    foreach (expect_bytes[i]) begin
      if (!u_mem.written.exists(
              expect_bytes[i].addr
          ) || u_mem.peek(
              expect_bytes[i].addr
          ) != expect_bytes[i].value) begin
        if (bad < 10) begin
          $display("byte 0x%012h: read %02h written %0d, expected %02h", expect_bytes[i].addr,
                   u_mem.peek(expect_bytes[i].addr), u_mem.written.exists(expect_bytes[i].addr),
                   expect_bytes[i].value);
        end
        bad++;
      end
    end
    check(bad == 0, $sformatf("%0d of %0d expected bytes differ", bad, expect_bytes.size()));

    bad = 0;
    foreach (untouched[i]) begin
      for (int unsigned k = 0; k < untouched[i].len; k++) begin
        if (u_mem.written.exists(untouched[i].addr + addr_t'(k))) bad++;
      end
    end
    check(bad == 0, $sformatf("%0d bytes written outside the TBs and reports", bad));

    check(blk_fails == exp_fail, $sformatf("%0d block failures, expected %0d", blk_fails, exp_fail
          ));
    check(out_errs == exp_out_err, $sformatf(
          "%0d output errors, expected %0d", out_errs, exp_out_err));
    check(cmpl_starts == jobs.size(), $sformatf(
          "%0d completion starts for %0d jobs", cmpl_starts, jobs.size()));
    check(cmpl_fails == 1, $sformatf("%0d failed completions, expected 1", cmpl_fails));
    check(u_mem.errors == 0, $sformatf("%0d protocol errors in the memory model", u_mem.errors));

    // Completion after every hard-bit and report response of its job
    bad = 0;
    foreach (jobs[i]) begin
      addr_t  cmpl_addr;
      longint cmpl_aw;
      cmpl_addr = cmpl_base + addr_t'((jobs[i].idx & ring_mask) * 32);
      cmpl_aw   = -1;
      foreach (u_mem.write_log[k]) begin
        if (u_mem.write_log[k].addr == cmpl_addr && u_mem.write_log[k].resp == RESP_OKAY)
          cmpl_aw = u_mem.write_log[k].aw_cycle;
      end
      foreach (u_mem.write_log[k]) begin
        addr_t a;
        a = u_mem.write_log[k].addr;
        if ((a >= jobs[i].out_addr && a < jobs[i].out_addr + addr_t'(jobs[i].b_bits / 8)) ||
            (a >= jobs[i].rpt_addr && a < jobs[i].rpt_addr + addr_t'(16 * jobs[i].c))) begin
          if (cmpl_aw < 0 || u_mem.write_log[k].b_cycle >= cmpl_aw) bad++;
        end
      end
    end
    check(bad == 0, $sformatf("%0d writes answered after their completion started", bad));

    if (fast) begin
      $display("big TB: %0d beats in %0d cycles", fast_beats, fast_last - fast_first + 1);
      check(fast_beats * 100 >= 92 * (fast_last - fast_first + 1), $sformatf(
            "big TB took %0d cycles for %0d beats", fast_last - fast_first + 1, fast_beats));
    end
  endtask

  initial begin
    string path;
    fast = $test$plusargs("fast");
    foreach (job_table[i]) job_table[i] = noise_entry();
    regs = '0;
    rob_alloc = '0;
    rob_alloc_valid = 1'b0;
    hd = '0;
    hd_valid = '0;
    res = '0;
    res_valid = '0;
    harq_done = '0;
    harq_done_valid = 1'b0;
    foreach (slot_busy[i]) slot_busy[i] = 1'b0;
    foreach (entry_busy[i]) entry_busy[i] = 1'b0;
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "no +cases file");
    load_cases(path);
    if (jobs.size() == 0) $fatal(1, "no jobs in %s", path);
    if (fast) u_mem.configure(4, 4, 100);
    else u_mem.configure(1, 30, 70);
    regs.cmpl_base = cmpl_base;
    regs.ring_mask = RING_IDX_W'(ring_mask);
    regs.rings_running = 1'b1;

    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    while (jobs_done < jobs.size()) @(posedge clk);
    repeat (50) @(posedge clk);
    final_checks();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
