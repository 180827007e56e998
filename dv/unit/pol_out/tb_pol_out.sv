// Unit bench of wz_pol_out against payload bytes and done records computed by gen_cases.py.
module tb_pol_out;
  import wz_pkg::*;
  import wz_uci_pkg::*;

  localparam longint CYCLE_LIMIT = 4_000_000;

  logic         clk = 1'b0;
  logic         rst_n = 1'b1;  // the asynchronous resets need a falling edge
  wz_pol_dout_t dout;
  logic         dout_valid = 1'b0;
  logic         dout_ready;
  axi_sys_req_t axi_req;
  axi_sys_rsp_t axi_rsp;
  wz_uci_done_t done;
  logic         done_valid;
  logic         done_ready = 1'b0;

  always #5 clk = ~clk;

  wz_pol_out #(
      .axi_req_t(axi_sys_req_t),
      .axi_rsp_t(axi_sys_rsp_t)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .dout_i      (dout),
      .dout_valid_i(dout_valid),
      .dout_ready_o(dout_ready),
      .axi_req_o   (axi_req),
      .axi_rsp_i   (axi_rsp),
      .done_o      (done),
      .done_valid_o(done_valid),
      .done_ready_i(done_ready)
  );

  tb_pol_out_mem mem (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(axi_req),
      .rsp_o(axi_rsp)
  );

  // CASES
  typedef struct {
    longint unsigned value;
    int              count;
    int              last;
  } word_rec_t;

  typedef struct {
    int              seg;
    int              last;
    int              dtx;
    int              llr_err;
    int              aborted;
    int              decoded;
    int              crc_ok;
    int              metric;
    longint unsigned mag;
    int              first_word;
    int              words;
  } blk_rec_t;

  typedef struct {
    int              slot;
    int              idx;
    int              a;
    int              two_seg;
    int              filler;
    longint unsigned addr;
    int              first_blk;
    int              blks;
    int              bits;
    int              crc_fail;
    int              dtx;
    int              llr_err;
    int              aborted;
    int              out_err;
    int              metric0;
    int              metric1;
    longint unsigned mag0;
    longint unsigned mag1;
    int              first_byte;
    int              bytes;
  } job_rec_t;

  job_rec_t  jobs          [$];
  blk_rec_t  blks          [$];
  word_rec_t words         [$];
  byte       exp_bytes     [$];
  int        passed = 0;
  int        failed = 0;
  int        done_seen = 0;
  int        gap_pct = 30;
  int        done_pct = 70;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  function automatic void expect_token(int fd, string want);
    string got;
    if ($fscanf(fd, "%s", got) != 1 || got != want)
      $fatal(1, "cases: expected %s, got %s", want, got);
  endfunction

  task automatic read_cases(string path);
    int fd;
    int n_jobs;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cases: cannot open %s", path);
    expect_token(fd, "jobs");
    void'($fscanf(fd, "%d", n_jobs));
    for (int j = 0; j < n_jobs; j++) begin
      job_rec_t job;
      int n_faults;
      string hex;
      expect_token(fd, "job");
      if ($fscanf(
              fd,
              "%d %d %d %d %d %h %d %d",
              job.slot,
              job.idx,
              job.a,
              job.two_seg,
              job.filler,
              job.addr,
              job.blks,
              n_faults
          ) != 8)
        $fatal(1, "cases: job line %0d", j);
      for (int f = 0; f < n_faults; f++) begin
        longint unsigned addr;
        int resp;
        expect_token(fd, "fault");
        void'($fscanf(fd, "%h %d", addr, resp));
        mem.add_fault(addr_t'(addr), 2'(resp));
      end
      job.first_blk = blks.size();
      for (int b = 0; b < job.blks; b++) begin
        blk_rec_t blk;
        expect_token(fd, "blk");
        if ($fscanf(
                fd,
                "%d %d %d %d %d %d %d %d %h %d",
                blk.seg,
                blk.last,
                blk.dtx,
                blk.llr_err,
                blk.aborted,
                blk.decoded,
                blk.crc_ok,
                blk.metric,
                blk.mag,
                blk.words
            ) != 10)
          $fatal(1, "cases: block line of job %0d", j);
        blk.first_word = words.size();
        for (int w = 0; w < blk.words; w++) begin
          word_rec_t word;
          expect_token(fd, "word");
          if ($fscanf(fd, "%h %d %d", word.value, word.count, word.last) != 3)
            $fatal(1, "cases: word line of job %0d", j);
          words.push_back(word);
        end
        blks.push_back(blk);
      end
      expect_token(fd, "exp");
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %h %h %d %s",
              job.bits,
              job.crc_fail,
              job.dtx,
              job.llr_err,
              job.aborted,
              job.out_err,
              job.metric0,
              job.metric1,
              job.mag0,
              job.mag1,
              job.bytes,
              hex
          ) != 12)
        $fatal(1, "cases: expected line of job %0d", j);
      job.first_byte = exp_bytes.size();
      for (int i = 0; i < job.bytes; i++) begin
        exp_bytes.push_back(byte'(hex.substr(2 * i, 2 * i + 1).atohex()));
      end
      jobs.push_back(job);
    end
    $fclose(fd);
  endtask

  // DRIVER
  // Fields the unit must ignore carry noise: the code, the buffer index, the
  // block's own magnitude sum and the result of every word but the last.
  function automatic wz_pol_dout_t make_word(job_rec_t job, blk_rec_t blk, word_rec_t word);
    wz_pol_dout_t d;
    d = '0;
    d.blk.code = wz_pol_code_t'({$urandom(), $urandom()});
    d.blk.buf_idx = 1'($urandom());
    d.blk.mag_sum = UCI_MAG_W'($urandom());
    d.blk.tag.slot = UCI_SLOT_W'(job.slot);
    d.blk.tag.idx = RING_IDX_W'(job.idx);
    d.blk.tag.seg = 1'(blk.seg);
    d.blk.tag.last = 1'(blk.last);
    d.blk.two_seg = 1'(job.two_seg);
    d.blk.filler = 1'(job.filler);
    d.blk.a = UCI_A_W'(job.a);
    d.blk.payload_addr = addr_t'(job.addr);
    d.blk.dtx = 1'(blk.dtx);
    d.blk.llr_err = 1'(blk.llr_err);
    d.blk.aborted = 1'(blk.aborted);
    d.bits = POL_OUT_W'(word.value);
    d.count = 6'(word.count);
    d.last = 1'(word.last);
    d.res = wz_pol_res_t'({$urandom(), $urandom()});
    if (word.last != 0) begin
      d.res.decoded = 1'(blk.decoded);
      d.res.crc_ok  = 1'(blk.crc_ok);
      d.res.metric  = POL_PM_W'(blk.metric);
      d.res.dtx     = 1'(blk.dtx);
      d.res.llr_err = 1'(blk.llr_err);
      d.res.aborted = 1'(blk.aborted);
      d.res.mag_sum = UCI_MAG_W'(blk.mag);
    end
    return d;
  endfunction

  task automatic drive();
    foreach (jobs[j]) begin
      for (int b = jobs[j].first_blk; b < jobs[j].first_blk + jobs[j].blks; b++) begin
        for (int w = blks[b].first_word; w < blks[b].first_word + blks[b].words; w++) begin
          while ($urandom_range(99) < 32'(gap_pct)) @(negedge clk);
          dout = make_word(jobs[j], blks[b], words[w]);
          dout_valid = 1'b1;
          do @(posedge clk); while (!dout_ready);
          @(negedge clk);
          dout_valid = 1'b0;
          dout = '0;
        end
      end
    end
  endtask

  // DONE RECORDS
  always @(negedge clk) done_ready <= rst_n && $urandom_range(99) < 32'(done_pct);

  always @(posedge clk) begin
    if (rst_n && done_valid && done_ready) begin
      if (done_seen >= jobs.size()) begin
        check(0, "done record beyond the last job");
      end else begin
        check_done(jobs[done_seen], done);
        done_seen++;
      end
    end
  end

  function automatic void check_done(job_rec_t job, wz_uci_done_t got);
    string tag;
    bit responded = 1;
    tag = $sformatf("job %0d (A %0d, %0d segments)", job.idx, job.a, job.two_seg + 1);
    check(got.slot == UCI_SLOT_W'(job.slot), {tag, ": slot"});
    check(32'(got.bits_written) == job.bits, $sformatf(
          "%s: bits written %0d, expected %0d", tag, got.bits_written, job.bits));
    check(
        32'(got.crc_fail) == job.crc_fail && 32'(got.dtx) == job.dtx &&
          32'(got.llr_err) == job.llr_err && 32'(got.aborted) == job.aborted &&
          32'(got.out_err) == job.out_err,
        $sformatf(
        "%s: flags crc_fail %b dtx %b llr_err %b aborted %b out_err %b",
        tag,
        got.crc_fail,
        got.dtx,
        got.llr_err,
        got.aborted,
        got.out_err
        ));
    check(
        32'(got.metric[0]) == job.metric0 && 32'(got.metric[1]) == job.metric1 &&
          64'(got.mag_sum[0]) == job.mag0 && 64'(got.mag_sum[1]) == job.mag1,
        $sformatf(
        "%s: metrics %0d %0d magnitudes %h %h",
        tag,
        got.metric[0],
        got.metric[1],
        got.mag_sum[0],
        got.mag_sum[1]
        ));
    for (int i = 0; i < job.bytes; i += SYS_DATA_W / 8) begin
      if (!mem.responded(addr_t'(job.addr + longint'(i)))) responded = 0;
    end
    check(responded, {tag, ": done record before the last write response"});
  endfunction

  // MEMORY
  task automatic check_memory(job_rec_t job);
    bit ok = 1;
    longint unsigned lo = job.addr - 16;
    longint unsigned hi = job.addr + longint'((job.a + 7) / 8) + 32;
    for (longint unsigned addr = lo; addr < hi; addr++) begin
      int offset = int'(addr - job.addr);
      bit expected = addr >= job.addr && offset < job.bytes;
      int unsigned count = mem.write_count(addr_t'(addr));
      if (count != (expected ? 1 : 0)) begin
        if (ok) $display("job %0d: byte 0x%h written %0d times", job.idx, addr, count);
        ok = 0;
      end else if (expected && mem.peek(addr_t'(addr)) != exp_bytes[job.first_byte+offset]) begin
        if (ok)
          $display(
              "job %0d: byte 0x%h is %h, expected %h",
              job.idx,
              addr,
              mem.peek(
                  addr_t'(addr)
              ),
              exp_bytes[job.first_byte+offset]
          );
        ok = 0;
      end
    end
    check(ok, $sformatf("job %0d: payload bytes", job.idx));
  endtask

  // RUN
  initial begin
    string path;
    int lat_max = 1;
    int mem_ready = 100;
    longint cycles = 0;
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "+cases= missing");
    void'($value$plusargs("gap=%d", gap_pct));
    void'($value$plusargs("done_ready=%d", done_pct));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("mem_ready=%d", mem_ready));
    mem.configure(1, lat_max, mem_ready);
    read_cases(path);
    dout = '0;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    fork
      drive();
      begin
        while (done_seen < jobs.size() && cycles < CYCLE_LIMIT) begin
          @(posedge clk);
          cycles++;
        end
      end
    join_any
    while (done_seen < jobs.size() && cycles < CYCLE_LIMIT) begin
      @(posedge clk);
      cycles++;
    end
    repeat (20) @(posedge clk);
    check(done_seen == jobs.size(), $sformatf("%0d of %0d done records", done_seen, jobs.size()));
    check(!done_valid && !axi_req.aw_valid && !axi_req.w_valid, "unit idle at the end");
    foreach (jobs[j]) check_memory(jobs[j]);
    check(mem.errors == 0, $sformatf("%0d memory protocol errors", mem.errors));
    $display("%0d jobs, %0d words, %0d bursts (%0d with an error response), %0d cycles",
             jobs.size(), words.size(), mem.bursts, mem.error_bursts, cycles);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
