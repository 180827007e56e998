// Unit testbench of wz_rm against model vectors, with a codeword-buffer owner and an AXI write slave.
module tb_rm;
  timeprecision 100fs;  // room for the reset edge before the first clock edge at 1 ps
  import wz_pkg::*;

  localparam int unsigned MAX_JOBS = 64;
  localparam int unsigned MAX_ITEMS = 256;
  localparam int unsigned TIMEOUT = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge

  always #1 clk = !clk;

  // PLUSARGS
  string dir;
  bit    measure;
  int    cw_gap_pct;
  int    aw_ready_pct;
  int    w_ready_pct;
  int    b_delay_max;
  int    done_ready_pct;

  // VECTORS
  typedef struct {
    int unsigned slot;
    int unsigned bg2;
    int unsigned qm;
    int unsigned zc;
    int unsigned kp;
    int unsigned k;
    int unsigned ncb;
    int unsigned e0;
    int unsigned e1;
    int unsigned n_e0;
    int unsigned g;
    longint unsigned out_addr;
    int unsigned nbytes;
    int unsigned blocks;
    int unsigned cause;
    int err_burst;
    int unsigned row_col[2][ROW_STREAMS];
    int unsigned row_lane[2][ROW_STREAMS];
  } job_t;

  typedef struct {
    int unsigned job;
    int unsigned blk;
    bit last;
    bit end_marker;
    int unsigned cause;
    int unsigned first_col;  // index into col_mem
  } item_t;

  job_t                         jobs      [         MAX_JOBS];
  item_t                        items     [        MAX_ITEMS];
  logic         [MAX_LANES-1:0] col_mem   [MAX_ITEMS*CW_COLS];
  int unsigned                  num_cols;
  byte unsigned                 expect_mem[longint unsigned];
  string                        names     [         MAX_JOBS];
  int unsigned                  num_jobs;
  int unsigned                  num_items;

  task automatic load_vectors();
    int fd;
    int rc;
    string line;
    fd = $fopen({dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_rm: cannot open %s/cases.txt", dir);
    rc = $fscanf(fd, "%d %d\n", num_jobs, num_items);
    for (int j = 0; j < num_jobs; j++) begin
      rc = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %h %d %d %d %d\n",
          jobs[j].slot,
          jobs[j].bg2,
          jobs[j].qm,
          jobs[j].zc,
          jobs[j].kp,
          jobs[j].k,
          jobs[j].ncb,
          jobs[j].e0,
          jobs[j].e1,
          jobs[j].n_e0,
          jobs[j].g,
          jobs[j].out_addr,
          jobs[j].nbytes,
          jobs[j].blocks,
          jobs[j].cause,
          jobs[j].err_burst
      );
      if (rc != 16) $fatal(1, "tb_rm: bad job line %0d", j);
      for (int s = 0; s < 2; s++) begin
        for (int r = 0; r < ROW_STREAMS; r++) begin
          rc = $fscanf(fd, "%d %d", jobs[j].row_col[s][r], jobs[j].row_lane[s][r]);
        end
      end
    end
    for (int i = 0; i < num_items; i++) begin
      int unsigned job, blk, last, end_marker, cause;
      rc = $fscanf(fd, "%d %d %d %d %d\n", job, blk, last, end_marker, cause);
      if (rc != 5) $fatal(1, "tb_rm: bad item line %0d", i);
      items[i] = '{job, blk, last[0], end_marker[0], cause, num_cols};
      if (!end_marker[0]) begin
        for (int c = 0; c < CW_COLS; c++) begin
          logic [MAX_LANES-1:0] word;
          rc = $fscanf(fd, "%h\n", word);
          col_mem[num_cols] = word;
          num_cols++;
        end
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/expect.txt"}, "r");
    for (int j = 0; j < num_jobs; j++) begin
      longint unsigned addr;
      int unsigned nbytes;
      rc = $fscanf(fd, "%h %d\n", addr, nbytes);
      for (int b = 0; b < nbytes; b++) begin
        int unsigned value;
        rc = $fscanf(fd, "%h\n", value);
        expect_mem[addr+longint'(b)] = byte'(value);
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/names.txt"}, "r");
    for (int j = 0; j < num_jobs; j++) rc = $fscanf(fd, "%s\n", names[j]);
    $fclose(fd);
  endtask

  // DUT
  wz_dl_cw_t                     cw;
  logic                          cw_valid = 1'b0;  // driven at the falling edge
  logic                          cw_ready;
  logic                          rd_valid;
  logic                          rd_buf;
  logic          [    COL_W-1:0] rd_col;
  logic          [MAX_LANES-1:0] rd_data;
  logic                          free_valid;
  logic                          free_buf;
  logic          [DL_SLOT_W-1:0] ctx_slot;
  wz_dl_rm_ctx_t                 ctx;
  axi_sys_req_t                  axi_req;
  axi_sys_rsp_t                  axi_rsp;
  wz_dl_done_t                   done;
  logic                          done_valid;
  logic                          done_ready;

  wz_rm u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cw_i           (cw),
      .cw_valid_i     (cw_valid),
      .cw_ready_o     (cw_ready),
      .cw_rd_valid_o  (rd_valid),
      .cw_rd_buf_o    (rd_buf),
      .cw_rd_col_o    (rd_col),
      .cw_rd_data_i   (rd_data),
      .cw_free_valid_o(free_valid),
      .cw_free_buf_o  (free_buf),
      .ctx_slot_o     (ctx_slot),
      .ctx_i          (ctx),
      .axi_req_o      (axi_req),
      .axi_rsp_i      (axi_rsp),
      .done_o         (done),
      .done_valid_o   (done_valid),
      .done_ready_i   (done_ready)
  );

  int errors = 0;
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // CONTEXT PORT
  int slot_job[DL_SLOTS];

  function automatic wz_dl_rm_ctx_t make_ctx(int j);
    wz_dl_rm_ctx_t c;
    c = '0;
    c.bg2 = jobs[j].bg2[0];
    c.qm = QM_W'(jobs[j].qm);
    c.zc = ZC_W'(jobs[j].zc);
    c.kp = KP_W'(jobs[j].kp);
    c.k = K_W'(jobs[j].k);
    c.ncb = NCB_W'(jobs[j].ncb);
    c.e0 = E_W'(jobs[j].e0);
    c.e1 = E_W'(jobs[j].e1);
    c.n_e0 = CB_W'(jobs[j].n_e0);
    c.g = G_W'(jobs[j].g);
    c.out_addr = addr_t'(jobs[j].out_addr);
    for (int s = 0; s < 2; s++) begin
      for (int r = 0; r < ROW_STREAMS; r++) begin
        c.row_start[s][r].col  = COL_W'(jobs[j].row_col[s][r]);
        c.row_start[s][r].lane = ZC_W'(jobs[j].row_lane[s][r]);
      end
    end
    return c;
  endfunction

  always @(posedge clk) begin
    if (slot_job[ctx_slot] >= 0) ctx <= make_ctx(slot_job[ctx_slot]);
    else ctx <= '1;
  end

  // CODEWORD BUFFERS
  // Each buffer holds the columns of the block handed over with it, and the
  // read port returns data CW_RD_LAT cycles after the request.
  int buf_item[CW_BUFS];
  bit buf_owned[CW_BUFS];
  logic [MAX_LANES-1:0] rd_pipe[CW_RD_LAT];

  always @(posedge clk) begin
    logic [MAX_LANES-1:0] word;
    word = {12{$urandom()}};
    if (rd_valid) begin
      if (!buf_owned[rd_buf]) fail($sformatf("read of buffer %0d that rm does not own", rd_buf));
      else begin
        int unsigned index;
        index = items[buf_item[rd_buf]].first_col + int'(rd_col);
        word  = col_mem[index];
      end
    end
    rd_pipe[0] <= word;
    for (int s = 1; s < CW_RD_LAT; s++) rd_pipe[s] <= rd_pipe[s-1];
    if (free_valid) begin
      if (!buf_owned[free_buf])
        fail($sformatf("free of buffer %0d that rm does not own", free_buf));
      buf_owned[free_buf] = 1'b0;
    end
  end

  assign rd_data = rd_pipe[CW_RD_LAT-1];

  // ENCODER SIDE
  int done_count = 0;
  int next_buf = 0;
  longint unsigned start_cycle[MAX_JOBS];
  longint unsigned end_cycle[MAX_JOBS];

  initial begin
    cw = '0;
    for (int s = 0; s < DL_SLOTS; s++) slot_job[s] = -1;
    for (int b = 0; b < CW_BUFS; b++) buf_owned[b] = 1'b0;
    @(posedge rst_n);
    // The encoder side is driven and sampled at the falling edge, where every
    // DUT output has settled.
    @(negedge clk);
    for (int i = 0; i < num_items; i++) begin
      item_t it;
      it = items[i];
      // A slot is reused only after the done report of its previous job.
      if (it.blk == 0 || (it.end_marker && (i == 0 || items[i-1].job != it.job))) begin
        while (done_count + DL_SLOTS <= int'(it.job)) @(negedge clk);
        slot_job[jobs[it.job].slot] = it.job;
      end
      if (!measure) begin
        while ($urandom_range(99) < cw_gap_pct) @(negedge clk);
      end
      cw = '0;
      cw.tag.slot = DL_SLOT_W'(jobs[it.job].slot);
      cw.tag.blk = CB_W'(it.blk);
      cw.tag.last = it.last;
      cw.end_marker = it.end_marker;
      cw.cause = dl_end_e'(it.cause);
      if (!it.end_marker) begin
        while (buf_owned[next_buf]) @(negedge clk);
        buf_owned[next_buf] = 1'b1;
        buf_item[next_buf] = i;
        cw.buf_idx = next_buf[0];
        next_buf = (next_buf + 1) % CW_BUFS;
      end
      cw_valid = 1'b1;
      while (!cw_ready) @(negedge clk);
      if (it.blk == 0 || it.end_marker) begin
        if (start_cycle[it.job] == 0) start_cycle[it.job] = cycle;
      end
      @(negedge clk);
      cw_valid = 1'b0;
      cw = '1;
    end
  end

  // AXI WRITE SLAVE
  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    int unsigned job;
    bit err;
  } burst_t;

  burst_t aw_queue[$];
  burst_t b_queue[$];
  int unsigned b_due[$];
  int unsigned w_beat = 0;
  int unsigned job_bursts[MAX_JOBS];
  bit          job_short[MAX_JOBS];  // a burst shorter than 16 beats and its 4 KB room was seen
  int unsigned written[longint unsigned];
  byte unsigned mem[longint unsigned];
  longint unsigned job_last_byte[MAX_JOBS];

  function automatic int job_of(longint unsigned addr);
    for (int j = 0; j < num_jobs; j++) begin
      if (addr >= jobs[j].out_addr && addr < jobs[j].out_addr + 64'(jobs[j].nbytes) + 64'd4096)
        return j;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // A burst's beats must all be waiting once its address is taken.
      if (aw_queue.size() != 0 && !axi_req.w_valid) fail("W beat missing after its AW");
      // AW
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        burst_t br;
        int j;
        br.addr = 64'(axi_req.aw.addr);
        br.beats = int'(axi_req.aw.len) + 1;
        j = job_of(br.addr);
        if (j < 0) begin
          fail($sformatf("write to %h outside every output buffer", br.addr));
          j = 0;
        end
        br.job = j;
        br.err = (jobs[j].err_burst == int'(job_bursts[j]));
        job_bursts[j]++;
        if (axi_req.aw.id != SYS_ID_RM || axi_req.aw.size != 3'd4 || axi_req.aw.burst != BURST_INCR)
          fail("AW with a wrong ID, size or burst type");
        if (br.beats > 16) fail("burst longer than 16 beats");
        // Only the last burst of a job may stop short of 16 beats and of the 4 KB boundary.
        if (job_short[j]) fail("burst after a short burst of the same job");
        if (br.beats < 16 && (br.addr & 64'hFFF) + 64'(br.beats) * 16 < 64'd4096) job_short[j] = 1;
        if ((br.addr & 64'hFFF) + 64'(br.beats) * 16 > 64'd4096) fail("burst crosses 4 KB");
        if (br.addr[3:0] != 0) fail("unaligned burst");
        aw_queue.push_back(br);
      end
      // W
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (aw_queue.size() == 0) begin
          fail("W beat before its AW");
        end else begin
          burst_t br;
          longint unsigned base;
          br   = aw_queue[0];
          base = br.addr + 64'(w_beat) * 16;
          for (int b = 0; b < 16; b++) begin
            if (axi_req.w.strb[b]) begin
              if (written.exists(base + 64'(b)))
                fail($sformatf("byte %h written twice", base + 64'(b)));
              written[base+64'(b)] = 1;
              mem[base+64'(b)] = axi_req.w.data[8*b+:8];
            end
          end
          if (axi_req.w.last != (w_beat == br.beats - 1)) fail("WLAST out of place");
          w_beat++;
          if (w_beat == br.beats) begin
            w_beat = 0;
            void'(aw_queue.pop_front());
            b_queue.push_back(br);
            b_due.push_back(cycle + (measure ? 1 : $urandom_range(b_delay_max)));
          end
        end
      end
      // B
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        void'(b_queue.pop_front());
        void'(b_due.pop_front());
      end
    end
  end

  always @(negedge clk) begin
    axi_rsp <= '0;
    axi_rsp.aw_ready <= measure || ($urandom_range(99) < aw_ready_pct);
    // The slave waits for an address before it takes write data.
    axi_rsp.w_ready <= (aw_queue.size() != 0) && (measure || ($urandom_range(99) < w_ready_pct));
    if (b_queue.size() != 0 && b_due[0] <= cycle) begin
      axi_rsp.b_valid <= 1'b1;
      axi_rsp.b.id <= SYS_ID_RM;
      axi_rsp.b.resp <= b_queue[0].err ? RESP_SLVERR : RESP_OKAY;
    end
    done_ready <= measure || ($urandom_range(99) < done_ready_pct);
  end

  // DONE REPORTS
  always @(posedge clk) begin
    if (rst_n && done_valid && done_ready) begin
      job_t j;
      j = jobs[done_count];
      if (b_queue.size() != 0 && b_queue[0].job == done_count)
        fail($sformatf("job %0d reported before its last write response", done_count));
      if (done.slot != DL_SLOT_W'(j.slot) || done.blocks != CB_W'(j.blocks) ||
          done.cause != dl_end_e'(j.cause) || done.out_err != (j.err_burst >= 0)) begin
        fail($sformatf(
             "job %0d (%s) done slot %0d blocks %0d cause %0d err %0d, expected %0d %0d %0d %0d",
             done_count,
             names[done_count],
             done.slot,
             done.blocks,
             done.cause,
             done.out_err,
             j.slot,
             j.blocks,
             j.cause,
             j.err_burst >= 0
             ));
      end
      end_cycle[done_count] = cycle;
      done_count++;
    end
  end

  // THROUGHPUT
  // Merged bits per cycle while a block is being merged, and per job from its
  // first hand-over to its last merged bit.
  longint unsigned run_bits[MAX_JOBS];
  longint unsigned run_cycles[MAX_JOBS];
  longint unsigned last_bit_cycle[MAX_JOBS];

  always @(posedge clk) begin
    if (rst_n && u_dut.merge_active_q) begin
      int j;
      j = slot_job[u_dut.merge_slot_q];
      run_cycles[j]++;
      if (u_dut.fire) begin
        run_bits[j] += u_dut.out_count;
        last_bit_cycle[j] = cycle;
      end
    end
  end

  // MAIN
  int passed = 0;
  int failed = 0;

  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "tb_rm: +dir= missing");
    measure = $test$plusargs("measure");
    if (!$value$plusargs("cw_gap=%d", cw_gap_pct)) cw_gap_pct = 30;
    if (!$value$plusargs("aw_ready=%d", aw_ready_pct)) aw_ready_pct = 60;
    if (!$value$plusargs("w_ready=%d", w_ready_pct)) w_ready_pct = 70;
    if (!$value$plusargs("b_delay=%d", b_delay_max)) b_delay_max = 40;
    if (!$value$plusargs("done_ready=%d", done_ready_pct)) done_ready_pct = 50;
    load_vectors();
    #100fs rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    fork
      while (done_count != int'(num_jobs)) @(posedge clk);
      begin
        repeat (TIMEOUT) @(posedge clk);
        fail($sformatf("timeout with %0d of %0d jobs done", done_count, num_jobs));
      end
    join_any
    repeat (20) @(posedge clk);

    // OUTPUT IMAGE
    for (int j = 0; j < int'(num_jobs); j++) begin
      int bad;
      bad = 0;
      for (int b = 0; b < int'(jobs[j].nbytes); b++) begin
        longint unsigned a;
        a = jobs[j].out_addr + 64'(b);
        if (!written.exists(a)) bad++;
        else if (mem[a] != expect_mem[a]) bad++;
      end
      if (int'(job_bursts[j]) > 0 && jobs[j].nbytes == 0) bad++;
      if (bad != 0 || done_count <= j) begin
        failed++;
        $display("FAIL job %0d %s: %0d of %0d bytes wrong or missing", j, names[j], bad,
                 jobs[j].nbytes);
      end else begin
        passed++;
        if (measure && run_cycles[j] != 0) begin
          // A job starts at its first hand-over or at the previous job's last bit.
          longint unsigned job_start;
          job_start = start_cycle[j];
          if (j > 0 && last_bit_cycle[j-1] > job_start) job_start = last_bit_cycle[j-1];
          $display(
              "case %s: %0d bits, %0.2f bits per merging cycle, %0.2f bits per cycle from the job's start",
              names[j], run_bits[j], real'(run_bits[j]) / real'(run_cycles[j]),
              real'(run_bits[j]) / real'(last_bit_cycle[j] - job_start + 1));
        end
      end
    end
    foreach (written[a]) begin
      if (!expect_mem.exists(a)) begin
        fail($sformatf("byte %h written outside the expected output", a));
        break;
      end
    end
    if (errors != 0) begin
      failed++;
      $display("FAIL checks: %0d errors", errors);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
