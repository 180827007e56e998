// Unit testbench of wz_rr against rate-recovery vector files.
module tb_rr;
  timeprecision 100fs;  // room for the reset edge before the first clock edge at 1 ps
  import wz_pkg::*;

  localparam wz_cfg_t CFG = WZ_CFG_DEFAULT;
  localparam int unsigned BANKS = MAX_BANKS;
  localparam int unsigned SB_W = MAX_LANES * LLR_W;
  localparam int unsigned MAX_E = 1 << 22;  // E_r up to the 24-bit field, within one job's G

  // CLOCK, RESET, WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge
  longint unsigned cycle = 0;
  longint unsigned deadline = 1000;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > deadline) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("0 passed, 1 failed");
      $fatal(1, "tb_rr: watchdog");
    end
  end

  // DEVICE UNDER TEST
  wz_job_t [NUM_SLOTS-1:0] job_table;
  wz_slot_state_t slots;
  logic [SLOT_W-1:0] ctx_slot;
  wz_rr_ctx_t ctx;
  wz_beat_t beat;
  logic beat_valid;
  logic beat_ready;
  wz_blk_alloc_t blk;
  logic blk_valid;
  logic blk_ready;
  logic sb_rd_valid;
  wz_sb_addr_t sb_rd_addr;
  logic [BANK_W-1:0] sb_rd_data;
  logic sb_wr_valid;
  wz_sb_addr_t sb_wr_addr;
  logic [BANK_W-1:0] sb_wr_data;
  wz_blk_info_t done;
  logic done_valid;
  logic done_ready;

  wz_rr #(
      .CFG(CFG)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .slots_i      (slots),
      .ctx_slot_o   (ctx_slot),
      .ctx_i        (ctx),
      .beat_i       (beat),
      .beat_valid_i (beat_valid),
      .beat_ready_o (beat_ready),
      .blk_i        (blk),
      .blk_valid_i  (blk_valid),
      .blk_ready_o  (blk_ready),
      .sb_rd_valid_o(sb_rd_valid),
      .sb_rd_addr_o (sb_rd_addr),
      .sb_rd_data_i (sb_rd_data),
      .sb_wr_valid_o(sb_wr_valid),
      .sb_wr_addr_o (sb_wr_addr),
      .sb_wr_data_o (sb_wr_data),
      .done_o       (done),
      .done_valid_o (done_valid),
      .done_ready_i (done_ready)
  );

  // JOB TABLE MODEL
  // Slot state follows the table in the same cycle, and a context read is
  // answered from a register one cycle after its slot.
  always_comb begin
    slots = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slots.busy[slot] = job_table[slot].busy;
      slots.ready[slot] = job_table[slot].ready;
      slots.accepted[slot] = job_table[slot].accepted;
      slots.abort[slot] = job_table[slot].abort;
      slots.closing[slot] = job_table[slot].closing;
      slots.lap[slot] = job_table[slot].idx[SLOT_W];
      slots.takes_beats[slot] = job_table[slot].ready &&
          !(job_table[slot].status inside {ST_DESC_ERR, ST_DUP_TAG});
    end
  end

  always @(posedge clk) begin
    wz_job_t job;
    job = job_table[ctx_slot];
    ctx.bg2 <= job.desc.bg2;
    ctx.qm <= job.desc.qm;
    ctx.zc <= job.seg.zc;
    ctx.kp <= job.seg.kp;
    ctx.k <= job.seg.k;
    ctx.f <= job.seg.f;
    ctx.ncb <= job.seg.ncb;
    ctx.e0 <= job.seg.e0;
    ctx.e1 <= job.seg.e1;
    ctx.n_e0 <= job.seg.n_e0;
    ctx.row_start <= job.seg.row_start;
  end

  // SOFT BUFFER MODEL
  // One buffer with a valid bit per bank word. Reads see writes of earlier
  // cycles only and return zero for an invalid word.
  logic [BANK_W-1:0] sb_mem[SB_COLS][BANKS];
  logic sb_valid[SB_COLS][BANKS];
  logic [SB_COLS-1:0] sb_touched;
  logic [SB_RD_LAT-1:0][BANK_W-1:0] rd_pipe;
  int unsigned write_count;

  always @(posedge clk) begin
    logic [BANK_W-1:0] word;
    word = '0;
    if (sb_rd_valid) begin
      if (sb_rd_addr.col >= COL_W'(SB_COLS) || sb_rd_addr.bank >= BANK_IDX_W'(BANKS)) begin
        $fatal(1, "tb_rr: read outside the buffer");
      end
      if (sb_valid[sb_rd_addr.col][sb_rd_addr.bank]) begin
        word = sb_mem[sb_rd_addr.col][sb_rd_addr.bank];
      end
    end
    rd_pipe <= {rd_pipe[SB_RD_LAT-2:0], word};
    if (sb_wr_valid) begin
      if (sb_wr_addr.col >= COL_W'(SB_COLS) || sb_wr_addr.bank >= BANK_IDX_W'(BANKS)) begin
        $fatal(1, "tb_rr: write outside the buffer");
      end
      sb_mem[sb_wr_addr.col][sb_wr_addr.bank] <= sb_wr_data;
      sb_valid[sb_wr_addr.col][sb_wr_addr.bank] <= 1'b1;
      sb_touched[sb_wr_addr.col] <= 1'b1;
      write_count <= write_count + 1;
    end
  end

  assign sb_rd_data = rd_pipe[SB_RD_LAT-1];

  // CASE DATA
  typedef struct {
    int index;
    bit bg2;
    int zc;
    int kp;
    int k;
    int f;
    int ncb;
    int k0;
    int qm;
    int e;
    bit prior;
  } rr_case_t;

  rr_case_t cur;
  logic [LLR_W-1:0] llr[MAX_E];
  logic [SB_W-1:0] prior_img[SB_COLS];
  logic [SB_W-1:0] exp_img[SB_COLS];
  logic [SB_COLS-1:0] exp_touched;
  int f_case;
  int f_llr;
  int f_prior;
  int f_exp;
  int gap_pct;
  real min_rate;
  real min_repeat_rate;
  int ready_pct;
  int passed = 0;
  int failed = 0;

  function automatic bit read_case(output rr_case_t c);
    string line;
    int bg2;
    int prior;
    while (!$feof(
        f_case
    )) begin
      line = "";
      void'($fgets(line, f_case));
      if (line.len() == 0 || line.getc(0) == "#") continue;
      if ($sscanf(
              line,
              "%d %d %d %d %d %d %d %d %d %d %d",
              c.index,
              bg2,
              c.zc,
              c.kp,
              c.k,
              c.f,
              c.ncb,
              c.k0,
              c.qm,
              c.e,
              prior
          ) != 11) begin
        continue;
      end
      c.bg2   = bit'(bg2);
      c.prior = bit'(prior);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic read_data();
    int code;
    if (cur.e > MAX_E) $fatal(1, "tb_rr: case E %0d above the bench limit", cur.e);
    for (int n = 0; n < cur.e; n++) begin
      code = $fscanf(f_llr, "%h\n", llr[n]);
      if (code != 1) $fatal(1, "tb_rr: LLR file ends early");
    end
    for (int col = 0; col < SB_COLS; col++) begin
      code = $fscanf(f_prior, "%h\n", prior_img[col]);
      if (code != 1) $fatal(1, "tb_rr: prior file ends early");
    end
    for (int col = 0; col < SB_COLS; col++) begin
      code = $fscanf(f_exp, "%h\n", exp_img[col]);
      if (code != 1) $fatal(1, "tb_rr: expected file ends early");
    end
    code = $fscanf(f_exp, "%h\n", exp_touched);
    if (code != 1) $fatal(1, "tb_rr: touched mask missing");
  endtask

  // Position of element j of the rate-matched sequence, walked from k0.
  function automatic int element_pos(int j);
    int kept;
    int pos;
    int seen;
    kept = cur.ncb - cur.f;
    j = j % kept;
    pos = cur.k0;
    seen = 0;
    forever begin
      if (!(pos >= cur.kp - 2 * cur.zc && pos < cur.k - 2 * cur.zc)) begin
        if (seen == j) return pos;
        seen++;
      end
      pos = (pos + 1 == cur.ncb) ? 0 : pos + 1;
    end
  endfunction

  function automatic wz_cb_pos_t to_cb_pos(int pos);
    wz_cb_pos_t cb;
    cb.col  = COL_W'(2 + pos / cur.zc);
    cb.lane = ZC_W'(pos % cur.zc);
    return cb;
  endfunction

  // JOB TABLE ENTRY
  // The case E goes to e0 or e1 at random, with the other entry set to values
  // that would place every LLR wrongly.
  task automatic setup_job(input int slot, input int seq, output wz_blk_tag_t tag);
    wz_job_t job;
    int use_e1;
    int n_e0;
    int blk_index;
    job = '0;
    use_e1 = $urandom_range(0, 1);
    if (use_e1 != 0) begin
      n_e0 = $urandom_range(0, 100);
      blk_index = n_e0 + $urandom_range(0, 50);
    end else begin
      n_e0 = $urandom_range(1, 150);
      blk_index = $urandom_range(0, n_e0 - 1);
    end
    job.busy = 1'b1;
    job.ready = 1'b1;
    job.accepted = 1'b1;
    job.idx = RING_IDX_W'(seq);
    job.status = ST_OK;
    job.desc.bg2 = cur.bg2;
    job.desc.qm = QM_W'(cur.qm);
    job.seg.slot = SLOT_W'(slot);
    job.seg.seg_ok = 1'b1;
    job.seg.zc = ZC_W'(cur.zc);
    job.seg.kp = KP_W'(cur.kp);
    job.seg.k = K_W'(cur.k);
    job.seg.f = KP_W'(cur.f);
    job.seg.ncb = NCB_W'(cur.ncb);
    job.seg.n = NCB_W'((cur.bg2 ? 50 : 66) * cur.zc);
    job.seg.k0 = NCB_W'(cur.k0);
    job.seg.n_e0 = CB_W'(n_e0);
    job.seg.fill_pos = to_cb_pos(cur.kp - 2 * cur.zc);
    job.seg.e0 = E_W'(use_e1 != 0 ? cur.e - cur.qm : cur.e);
    job.seg.e1 = E_W'(use_e1 != 0 ? cur.e : cur.e + cur.qm);
    for (int row = 0; row < ROW_STREAMS; row++) begin
      job.seg.row_start[1-use_e1][row].col  = COL_W'($urandom_range(2, 67));
      job.seg.row_start[1-use_e1][row].lane = ZC_W'($urandom_range(0, cur.zc - 1));
      if (row < cur.qm) begin
        job.seg.row_start[use_e1][row] = to_cb_pos(element_pos(row * (cur.e / cur.qm)));
      end
    end
    job_table[slot] = job;
    tag.slot = SLOT_W'(slot);
    tag.idx = RING_IDX_W'(seq);
    tag.blk = CB_W'(blk_index);
    tag.last = 1'($urandom_range(0, 1));
  endtask

  // Valid words hold the prior. Invalid words hold noise that must never
  // be read back.
  task automatic preload(input bit with_prior);
    for (int col = 0; col < SB_COLS; col++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        logic [BANK_W-1:0] word;
        word = prior_img[col][bank*BANK_W+:BANK_W];
        if (with_prior && word != '0) begin
          sb_mem[col][bank]   = word;
          sb_valid[col][bank] = 1'b1;
        end else begin
          for (int part = 0; part < BANK_W / 32; part++) begin
            sb_mem[col][bank][part*32+:32] = $urandom();
          end
          sb_valid[col][bank] = 1'b0;
        end
      end
    end
    sb_touched = '0;
  endtask

  // DRIVERS
  // Inputs change at the falling edge, and a handshake is judged from the
  // ready seen then, so no driver races the DUT flops.
  task automatic send_block(input wz_blk_tag_t tag);
    while ($urandom_range(0, 99) < gap_pct) @(negedge clk);
    blk = '{tag: tag, rob: ROB_W'($urandom()), buf_idx: BUF_IDX_W'($urandom())};
    blk_valid = 1'b1;
    forever begin
      logic fire;
      fire = blk_ready;
      @(negedge clk);
      if (fire) break;
    end
    blk_valid = 1'b0;
  endtask

  task automatic send_beats(input wz_blk_tag_t tag, input int total, input wz_blk_info_t info,
                            output longint unsigned first_cycle,
                            output longint unsigned last_cycle);
    int base;
    base = 0;
    first_cycle = 0;
    last_cycle = 0;
    forever begin
      wz_beat_t next;
      int count;
      while ($urandom_range(0, 99) < gap_pct) @(negedge clk);
      count = (total - base > int'(BEAT_LLRS)) ? int'(BEAT_LLRS) : total - base;
      next = '0;
      next.tag = tag;
      next.count = 5'(count);
      next.first = (base == 0);
      next.last = (base + count == total);
      next.info = info;
      for (int lane = 0; lane < BEAT_LLRS; lane++) begin
        next.data[lane*LLR_W+:LLR_W] = (lane < count) ? llr[base+lane] : LLR_W'($urandom());
      end
      beat = next;
      beat_valid = 1'b1;
      forever begin
        logic fire;
        fire = beat_ready;
        if (fire && base == 0) first_cycle = cycle;
        if (fire) last_cycle = cycle;
        @(negedge clk);
        if (fire) break;
      end
      beat_valid = 1'b0;
      base += count;
      if (base >= total) break;
    end
  endtask

  task automatic wait_done(output wz_blk_info_t info, output longint unsigned at);
    forever begin
      logic ready;
      @(negedge clk);
      ready = ($urandom_range(0, 99) < ready_pct);
      done_ready = ready;
      if (ready && done_valid) break;
    end
    info = done;
    at   = cycle;
    @(negedge clk);
    done_ready = 1'b0;
  endtask

  // CHECKS
  function automatic int compare_image();
    int errors;
    errors = 0;
    for (int col = 0; col < SB_COLS; col++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        logic [BANK_W-1:0] got;
        logic [BANK_W-1:0] want;
        got  = sb_valid[col][bank] ? sb_mem[col][bank] : '0;
        want = exp_img[col][bank*BANK_W+:BANK_W];
        if (got !== want) begin
          if (errors < 4) begin
            for (int lane = 0; lane < BANK_LANES; lane++) begin
              if (got[lane*LLR_W+:LLR_W] !== want[lane*LLR_W+:LLR_W]) begin
                $display("  column %0d lane %0d: got %0d, expected %0d", col,
                         bank * BANK_LANES + lane, $signed(got[lane*LLR_W+:LLR_W]),
                         $signed(want[lane*LLR_W+:LLR_W]));
                break;
              end
            end
          end
          errors++;
        end
      end
    end
    return errors;
  endfunction

  task automatic run_case(input int seq);
    wz_blk_tag_t tag;
    wz_blk_info_t info;
    wz_blk_info_t got;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned done_cycle;
    int errors;
    bit repeated;
    real rate;
    read_data();
    setup_job(seq % NUM_SLOTS, seq, tag);
    preload(cur.prior);
    info = '0;
    info.tag = tag;
    info.e = E_W'(cur.e);
    info.flags = BLK_FLAGS_W'($urandom());
    info.sat_cnt = SAT_CNT_W'($urandom());
    info.mag_sum = $urandom();
    deadline = cycle + 64 * longint'(cur.e) + 4000;
    fork
      send_block(tag);
      send_beats(tag, cur.e, info, first_cycle, last_cycle);
      wait_done(got, done_cycle);
    join
    errors = compare_image();
    if (sb_touched !== exp_touched) begin
      $display("  touched %h, expected %h", sb_touched, exp_touched);
      errors++;
    end
    if (got !== info) begin
      $display("  done info differs from the last beat");
      errors++;
    end
    // At Zc 384 the stream must run near 16 LLRs per cycle, apart from the
    // few cycles lost at column, filler and Ncb crossings.
    repeated = cur.qm > 1 && cur.e > cur.ncb - cur.f;
    rate = real'(cur.e) / real'(last_cycle - first_cycle + 1);
    if (cur.zc == int'(MAX_LANES) && cur.e >= 1000 &&
        rate < (repeated ? min_repeat_rate : min_rate)) begin
      $display("  %0d LLRs took %0d stream cycles", cur.e, last_cycle - first_cycle + 1);
      errors++;
    end
    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL case %0d (bg2 %0d zc %0d qm %0d e %0d ncb %0d f %0d k0 %0d)", cur.index,
               cur.bg2, cur.zc, cur.qm, cur.e, cur.ncb, cur.f, cur.k0);
    end
    $display(
        "case %0d zc %0d qm %0d e %0d repeat %0d: %0d stream cycles, %0d to done, %0.2f LLRs per cycle",
        cur.index, cur.zc, cur.qm, cur.e, repeated, last_cycle - first_cycle + 1,
        done_cycle - first_cycle + 1, rate);
  endtask

  // An empty block marker passes to done without touching the buffer.
  task automatic run_marker(input int seq);
    wz_blk_tag_t tag;
    wz_blk_info_t info;
    wz_blk_info_t got;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned done_cycle;
    int writes_before;
    cur.e = 0;
    setup_job(seq % NUM_SLOTS, seq, tag);
    info = '0;
    info.tag = tag;
    info.flags = BLK_FLAGS_W'(1 << BF_ABORTED);
    writes_before = write_count;
    deadline = cycle + 2000;
    fork
      send_block(tag);
      send_beats(tag, 0, info, first_cycle, last_cycle);
      wait_done(got, done_cycle);
    join
    if (got === info && write_count == writes_before) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL empty marker %0d", seq);
    end
  endtask

  // MAIN
  initial begin
    string dir;
    int seed;
    int seq;
    if (!$value$plusargs("vec=%s", dir)) $fatal(1, "tb_rr: +vec=DIR missing");
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("min_rate=%f", min_rate)) min_rate = 0.0;
    if (!$value$plusargs("min_repeat_rate=%f", min_repeat_rate)) min_repeat_rate = 0.0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    f_case  = $fopen({dir, "/rr_cases.txt"}, "r");
    f_llr   = $fopen({dir, "/rr_llr.txt"}, "r");
    f_prior = $fopen({dir, "/rr_prior.txt"}, "r");
    f_exp   = $fopen({dir, "/rr_exp.txt"}, "r");
    if (f_case == 0 || f_llr == 0 || f_prior == 0 || f_exp == 0) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_rr: vector files missing in %s", dir);
    end

    job_table = '0;
    beat = '0;
    beat_valid = 1'b0;
    blk = '0;
    blk_valid = 1'b0;
    done_ready = 1'b0;
    write_count = 0;
    #100fs rst_n = 1'b0;
    repeat (5) @(posedge clk);
    if (beat_ready || blk_ready || done_valid || sb_rd_valid || sb_wr_valid) begin
      $display("FAIL handshake output high during reset");
      failed++;
    end
    rst_n <= 1'b1;

    seq = 0;
    while (read_case(
        cur
    )) begin
      run_case(seq);
      seq++;
      if (seq % 16 == 5) begin
        run_marker(seq);
        seq++;
      end
    end
    if (passed + failed == 0) failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
