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
    // Deadline scheduling
    int unsigned cell_id;
    logic [15:0] ring_idx;
    bit          dl_valid;
    logic [31:0] deadline;
    bit          dl_abort;
    int unsigned time_kind;
    logic [31:0] time_value;
    logic [31:0] time_halt;    // TIME written while the rings are halted
    int unsigned late_exp;
    bit          miss_exp;
    addr_t       first_addr;   // completion address of the first attempt
    addr_t       final_addr;
    addr_t       late_addr;    // flags byte whose LATE bit the bench decides
    logic [7:0]  late_byte;
    bit          aw_seen;
    logic [31:0] aw_time;      // TIME in the first cycle of the completion's AWVALID
  } job_t;

  localparam int unsigned TIME_SET = 0;
  localparam int unsigned TIME_TICK = 1;
  localparam int unsigned LATE_OBSERVE = 2;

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

  job_t                    jobs                 [        $];
  block_t                  blocks               [        $];
  logic        [LANES-1:0] words                [        $];
  byte_t                   expect_bytes         [        $];
  range_t                  untouched            [        $];
  int unsigned             exp_fail = 0;
  int unsigned             exp_out_err = 0;
  int unsigned             exp_cmpl_fails = 0;
  int unsigned             ring_mask            [MAX_CELLS];
  addr_t                   cmpl_base            [MAX_CELLS];
  bit                      deadline_mode = 1'b0;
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
    int unsigned a[32];
    logic [63:0] w[5];
    logic [LANES-1:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, " %s", kind
    ) == 1) begin
      if (kind == "M") begin
        void'($fscanf(fd, " %d", a[0]));
        deadline_mode = a[0][0];
      end else if (kind == "R") begin
        void'($fscanf(fd, " %d %d %h", a[0], a[1], w[0]));
        ring_mask[a[0]] = a[1];
        cmpl_base[a[0]] = addr_t'(w[0]);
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
        void'($fscanf(
            fd,
            " %d %h %d %h %d %d %h %h %d %d %h %h",
            a[16],
            a[17],
            a[18],
            a[19],
            a[20],
            a[21],
            a[22],
            a[23],
            a[24],
            a[25],
            w[3],
            w[4]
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
        j.cell_id = a[16];
        j.ring_idx = 16'(a[17]);
        j.dl_valid = a[18][0];
        j.deadline = a[19];
        j.dl_abort = a[20][0];
        j.time_kind = a[21];
        j.time_value = a[22];
        j.time_halt = a[23];
        j.late_exp = a[24];
        j.miss_exp = a[25][0];
        j.first_addr = addr_t'(w[3]);
        j.final_addr = addr_t'(w[4]);
        j.late_addr = '0;
        j.late_byte = '0;
        j.aw_seen = 1'b0;
        j.aw_time = '0;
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
      end else if (kind == "L") begin
        void'($fscanf(fd, " %h %h", w[0], a[0]));
        jobs[$].late_addr = addr_t'(w[0]);
        jobs[$].late_byte = 8'(a[0]);
      end else if (kind == "T") begin
        void'($fscanf(fd, " %d %d %d", exp_fail, exp_out_err, exp_cmpl_fails));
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
    logic                  dl_abort;
    logic [CELL_W-1:0]     cell_id;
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
      slots.dl_abort[s] = job_table[s].dl_abort;
      slots.cell_id[s]  = job_table[s].cell_id;
      slots.lap[s]      = job_table[s].idx[SLOT_W];
    end
    slots.deadline_mode = deadline_mode;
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
      entry.dl_abort = j.dl_abort;
      entry.cell_id = CELL_W'(j.cell_id);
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
      entry.cmpl.cell_id = CELL_W'(j.cell_id);
      entry.cmpl.ring_idx = j.ring_idx;
      entry.cmpl.deadline_valid = j.dl_valid;
      entry.cmpl.deadline = j.deadline;
      job_table[next_job%NUM_SLOTS] <= entry;
      slot_busy[next_job%NUM_SLOTS] = 1'b1;
      next_job++;
    end
  endtask

  int unsigned halt_count = 0;
  int unsigned miss_errors = 0;
  bit          ticking = 1'b0;

  // TIME minus the deadline, as a signed 32-bit number, is zero or positive.
  function automatic bit observed_late(job_t j);
    return j.aw_seen && (j.aw_time - j.deadline) < 32'h8000_0000;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d, %0d of %0d jobs done", cycle, jobs_done, jobs.size());
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
    if (rst_n) fill_slots();

    // TIME in the first cycle of the completion's AWVALID
    if (rst_n && jobs_done < jobs.size() && axi_req.aw_valid &&
        axi_req.aw.addr == jobs[jobs_done].first_addr && !jobs[jobs_done].aw_seen) begin
      jobs[jobs_done].aw_seen = 1'b1;
      jobs[jobs_done].aw_time = regs.time_now;
    end

    // A job's TIME is written once the job before it has completed. A ticking
    // TIME starts at the job's completion start and advances every cycle.
    if (ticking) regs.time_now <= regs.time_now + 1'b1;
    if (rst_n && cmpl_start_valid) begin
      cmpl_starts++;
      if (cmpl_start_slot != SLOT_W'(jobs[jobs_done].idx % NUM_SLOTS)) begin
        $display("FAIL: completion of slot %0d started, job %0d expected", cmpl_start_slot,
                 jobs[jobs_done].idx);
        failed++;
      end
      if (jobs[jobs_done].time_kind == TIME_TICK) begin
        regs.time_now <= jobs[jobs_done].time_value;
        ticking = 1'b1;
      end
    end

    if (rst_n && cmpl_done_valid) begin
      job_t j;
      bit   miss;
      j = jobs[jobs_done];
      miss = (j.late_exp == LATE_OBSERVE) ? observed_late(j) : j.miss_exp;
      if (cmpl_done.miss != miss) begin
        if (miss_errors < 10) begin
          $display("job %0d: miss %0d, expected %0d", j.idx, cmpl_done.miss, miss);
        end
        miss_errors++;
      end
      if (cmpl_done.ok) begin
        job_table[cmpl_done.slot] <= noise_entry();
        slot_busy[cmpl_done.slot] = 1'b0;
        jobs_done++;
        ticking = 1'b0;
        if (jobs_done < jobs.size() && jobs[jobs_done].time_kind == TIME_SET) begin
          regs.time_now <= jobs[jobs_done].time_value;
        end
      end else begin
        // Software moves the ring and writes TIME while the rings are halted.
        cmpl_fails++;
        halt_count = 40;
        ticking = 1'b0;
        regs.cmpl_base[j.cell_id] <= regs.cmpl_base[j.cell_id] + (j.final_addr - j.first_addr);
        regs.time_now <= j.time_halt;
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
    bit          big;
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
    check(cmpl_fails == exp_cmpl_fails, $sformatf(
          "%0d failed completions, expected %0d", cmpl_fails, exp_cmpl_fails));
    check(miss_errors == 0, $sformatf("%0d completions with the wrong miss bit", miss_errors));

    // LATE decided from TIME in the first cycle of the completion's address
    bad = 0;
    begin
      int unsigned ticked = 0;
      int unsigned late = 0;
      string       diffs = "";
      foreach (jobs[i]) begin
        if (jobs[i].late_exp == LATE_OBSERVE) begin
          logic [7:0] value;
          value = jobs[i].late_byte | (8'(observed_late(jobs[i])) << 2);
          ticked++;
          late += observed_late(jobs[i]);
          diffs = {diffs, $sformatf(" %0d", $signed(jobs[i].aw_time - jobs[i].deadline))};
          if (!jobs[i].aw_seen || u_mem.peek(jobs[i].late_addr) != value) begin
            $display("job %0d: flags byte %02h, expected %02h with TIME %08h at the address",
                     jobs[i].idx, u_mem.peek(jobs[i].late_addr), value, jobs[i].aw_time);
            bad++;
          end
        end
      end
      if (ticked != 0) begin
        $display("ticking TIME: %0d of %0d jobs late, TIME minus deadline at the address:%s", late,
                 ticked, diffs);
      end
    end
    check(bad == 0, $sformatf("%0d completions with the wrong late flag under ticking TIME", bad));

    // Every write starts in a TB, a report or a completion of some job
    bad = 0;
    foreach (u_mem.write_log[k]) begin
      addr_t a;
      bit    known;
      a = u_mem.write_log[k].addr;
      known = 1'b0;
      foreach (jobs[i]) begin
        if ((jobs[i].accepted && a >= jobs[i].out_addr &&
             a < jobs[i].out_addr + addr_t'((jobs[i].b_bits + 7) / 8)) ||
            (jobs[i].accepted && a >= jobs[i].rpt_addr &&
             a < jobs[i].rpt_addr + addr_t'(16 * jobs[i].c)) ||
            a == jobs[i].first_addr || a == jobs[i].final_addr) begin
          known = 1'b1;
        end
      end
      if (!known) begin
        if (bad < 10) $display("stray write at 0x%012h", a);
        bad++;
      end
    end
    check(bad == 0, $sformatf("%0d writes outside every TB, report and completion", bad));
    check(u_mem.errors == 0, $sformatf("%0d protocol errors in the memory model", u_mem.errors));

    // Completion after every hard-bit and report response of its job
    bad = 0;
    foreach (jobs[i]) begin
      addr_t  cmpl_addr;
      longint cmpl_aw;
      cmpl_addr = jobs[i].final_addr;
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

    big = 1'b0;
    foreach (jobs[i]) big |= jobs[i].fast;
    if (fast && big) begin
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
    for (int unsigned k = 0; k < MAX_CELLS; k++) begin
      regs.cmpl_base[k] = cmpl_base[k];
      regs.ring_mask[k] = RING_IDX_W'(ring_mask[k]);
    end
    regs.deadline_mode = deadline_mode;
    regs.time_now = (jobs[0].time_kind == TIME_SET) ? jobs[0].time_value : '0;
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
