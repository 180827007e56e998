// Unit testbench of wz_pol_src with the channel buffers and the construction, an AXI read slave and a decoder model.
module tb_pol_src;
  timeprecision 100fs;  // room for the reset edge before the first clock edge at 1 ps
  import wz_pkg::*;
  import wz_uci_pkg::*;
  import wz_pol_src_pkg::*;

  localparam int unsigned MAX_JOBS = 256;
  localparam int unsigned MAX_BLKS = 512;
  localparam int unsigned MAX_LLR_WORDS = 65536;
  localparam int unsigned MAX_KIND_WORDS = 32768;
  localparam int unsigned FIFO_BEATS = 32;
  localparam int unsigned TIMEOUT = 20_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge

  always #1 clk = !clk;

  // PLUSARGS
  string dir;
  bit    measure;
  int    job_gap_max;
  int    ar_ready_pct;
  int    r_gap_pct;
  int    lat_min;
  int    lat_max;
  int    blk_ready_pct;
  int    rd_gap_pct;
  int    hold_min;
  int    hold_max;

  // VECTORS
  typedef struct {
    int unsigned     slot;
    bit              two_seg;
    bit              filler;
    int unsigned     a;
    wz_pol_code_t    code;
    longint unsigned llr_addr;
    longint unsigned payload_addr;
    int unsigned     thresh;
    longint unsigned err_addr;
    int unsigned     abort_mode;
    int unsigned     first_blk;
    int unsigned     num_blks;
  } job_t;

  typedef struct {
    int unsigned job;
    int unsigned seg;
    bit          last;
    bit          dtx;
    bit          llr_err;
    bit          aborted;
    int unsigned mag_sum;
    bit          decoded;
    int unsigned first_llr;
    int unsigned first_kind;
  } blk_t;

  job_t                jobs     [      MAX_JOBS];
  blk_t                blks     [      MAX_BLKS];
  logic        [127:0] exp_llr  [ MAX_LLR_WORDS];
  logic        [ 63:0] exp_kinds[MAX_KIND_WORDS];
  logic        [127:0] mem      [longint unsigned];  // by beat address
  string               labels   [      MAX_JOBS];
  int unsigned         num_jobs;
  int unsigned         num_blks;

  task automatic load_vectors();
    int fd;
    int rc;
    int unsigned llr_words;
    int unsigned kind_words;
    int unsigned total;
    string line;
    fd = $fopen({dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_pol_src: cannot open %s/jobs.txt", dir);
    rc = $fscanf(fd, "%d\n", total);
    if (rc != 1 || total > MAX_JOBS) $fatal(1, "tb_pol_src: bad job count");
    num_jobs   = total;
    num_blks   = 0;
    llr_words  = 0;
    kind_words = 0;
    for (int j = 0; j < num_jobs; j++) begin
      int unsigned
          slot, two_seg, filler, a, e, log_n, k, crc11, pc, pc_wm, rm, t, thresh, abort_mode, nblk;
      longint unsigned llr_addr, payload_addr, err_addr;
      rc = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %h %h %d %h %d %d\n",
          slot,
          two_seg,
          filler,
          a,
          e,
          log_n,
          k,
          crc11,
          pc,
          pc_wm,
          rm,
          t,
          llr_addr,
          payload_addr,
          thresh,
          err_addr,
          abort_mode,
          nblk
      );
      if (rc != 18) $fatal(1, "tb_pol_src: bad job line %0d", j);
      jobs[j].slot = slot;
      jobs[j].two_seg = two_seg[0];
      jobs[j].filler = filler[0];
      jobs[j].a = a;
      jobs[j].code = '{
          log_n: POL_LOG_N_W'(log_n),
          k: POL_K_W'(k),
          crc11: crc11[0],
          pc: pc[0],
          pc_wm: pc_wm[0],
          rm: pol_rm_e'(rm),
          e: UCI_E_W'(e),
          t: POL_T_W'(t)
      };
      jobs[j].llr_addr = llr_addr;
      jobs[j].payload_addr = payload_addr;
      jobs[j].thresh = thresh;
      jobs[j].err_addr = err_addr;
      jobs[j].abort_mode = abort_mode;
      jobs[j].first_blk = num_blks;
      jobs[j].num_blks = nblk;
      for (int b = 0; b < nblk; b++) begin
        int unsigned seg, last, dtx, llr_err, aborted, mag_sum, decoded;
        rc = $fscanf(fd, "%d %d %d %d %d %d %d\n", seg, last, dtx, llr_err, aborted, mag_sum,
                     decoded);
        if (rc != 7) $fatal(1, "tb_pol_src: bad block line in job %0d", j);
        blks[num_blks] = '{
            j,
            seg,
            last[0],
            dtx[0],
            llr_err[0],
            aborted[0],
            mag_sum,
            decoded[0],
            llr_words,
            kind_words
        };
        if (decoded != 0) begin
          llr_words += (1 << log_n) / POL_WORD_LLRS;
          kind_words += (1 << log_n) / POL_MASK_WORD;
        end
        num_blks++;
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/exp_llr.txt"}, "r");
    for (int w = 0; w < llr_words; w++) begin
      rc = $fscanf(fd, "%h\n", exp_llr[w]);
      if (rc != 1) $fatal(1, "tb_pol_src: exp_llr.txt ends early");
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_kinds.txt"}, "r");
    for (int w = 0; w < kind_words; w++) begin
      rc = $fscanf(fd, "%h\n", exp_kinds[w]);
      if (rc != 1) $fatal(1, "tb_pol_src: exp_kinds.txt ends early");
    end
    $fclose(fd);

    fd = $fopen({dir, "/mem.txt"}, "r");
    for (int j = 0; j < num_jobs; j++) begin
      longint unsigned addr;
      int unsigned beats;
      rc = $fscanf(fd, "%h %d\n", addr, beats);
      if (rc != 2) $fatal(1, "tb_pol_src: bad memory header of job %0d", j);
      for (int b = 0; b < beats; b++) begin
        logic [127:0] beat;
        rc = $fscanf(fd, "%h\n", beat);
        mem[(addr>>4)+longint'(b)] = beat;
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/labels.txt"}, "r");
    for (int j = 0; j < num_jobs; j++) begin
      void'($fgets(line, fd));
      labels[j] = line.substr(0, line.len() - 2);
    end
    $fclose(fd);
  endtask

  // DUT
  wz_uci_job_t                                          job;
  logic                                                 job_valid = 1'b0;
  logic                                                 job_ready;
  wz_uci_slot_state_t                                   slot_state;
  logic               [   DTX_THR_W-1:0]                dtx_thresh;
  axi_sys_req_t                                         axi_req;
  axi_sys_rsp_t                                         axi_rsp;
  wz_pol_cons_req_t                                     cons_req;
  logic                                                 cons_req_valid;
  logic                                                 cons_req_ready;
  logic               [    POL_BUFS-1:0]                cons_done;
  logic                                                 alloc_valid;
  logic                                                 alloc_buf;
  logic                                                 alloc_shorten;
  logic                                                 upd_buf;
  logic               [POL_UPD_LLRS-1:0]                upd_valid;
  logic               [POL_UPD_LLRS-1:0][POL_IDX_W-1:0] upd_pos;
  logic               [POL_UPD_LLRS-1:0][ POL_CH_W-1:0] upd_llr;
  logic                                                 upd_ready;
  logic                                                 upd_idle;
  wz_pol_blk_t                                          blk;
  logic                                                 blk_valid;
  logic                                                 blk_ready = 1'b0;
  logic                                                 rel_valid = 1'b0;
  logic                                                 rel_buf = 1'b0;
  logic                                                 src_idle;
  logic                                                 ch_rd_valid = 1'b0;
  wz_pol_chrd_t                                         ch_rd;
  logic                                                 ch_valid;
  wz_pol_chword_t                                       ch_data;
  logic                                                 mask_rd_valid = 1'b0;
  wz_pol_mask_rd_t                                      mask_rd;
  logic                                                 mask_valid;
  wz_pol_mask_word_t                                    mask;

  wz_pol_src #(
      .FIFO_BEATS(FIFO_BEATS)
  ) u_src (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_i           (job),
      .job_valid_i     (job_valid),
      .job_ready_o     (job_ready),
      .slot_state_i    (slot_state),
      .dtx_thresh_i    (dtx_thresh),
      .axi_req_o       (axi_req),
      .axi_rsp_i       (axi_rsp),
      .cons_req_o      (cons_req),
      .cons_req_valid_o(cons_req_valid),
      .cons_req_ready_i(cons_req_ready),
      .cons_done_i     (cons_done),
      .alloc_valid_o   (alloc_valid),
      .alloc_buf_o     (alloc_buf),
      .alloc_shorten_o (alloc_shorten),
      .upd_buf_o       (upd_buf),
      .upd_valid_o     (upd_valid),
      .upd_pos_o       (upd_pos),
      .upd_llr_o       (upd_llr),
      .upd_ready_i     (upd_ready),
      .upd_idle_i      (upd_idle),
      .blk_o           (blk),
      .blk_valid_o     (blk_valid),
      .blk_ready_i     (blk_ready),
      .rel_valid_i     (rel_valid),
      .rel_buf_i       (rel_buf),
      .idle_o          (src_idle)
  );

  wz_pol_chbuf u_chbuf (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .alloc_valid_i  (alloc_valid),
      .alloc_buf_i    (alloc_buf),
      .alloc_shorten_i(alloc_shorten),
      .upd_buf_i      (upd_buf),
      .upd_valid_i    (upd_valid),
      .upd_pos_i      (upd_pos),
      .upd_llr_i      (upd_llr),
      .upd_ready_o    (upd_ready),
      .upd_idle_o     (upd_idle),
      .rd_valid_i     (ch_rd_valid),
      .rd_i           (ch_rd),
      .rd_valid_o     (ch_valid),
      .rd_data_o      (ch_data)
  );

  wz_pol_cons u_cons (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_i          (cons_req),
      .req_valid_i    (cons_req_valid),
      .req_ready_o    (cons_req_ready),
      .done_o         (cons_done),
      .mask_rd_valid_i(mask_rd_valid),
      .mask_rd_i      (mask_rd),
      .mask_valid_o   (mask_valid),
      .mask_o         (mask)
  );

  // The threshold register follows the job whose block is starting.
  assign dtx_thresh = DTX_THR_W'(jobs[u_src.held.idx].thresh);

  // SCOREBOARD
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;
  int unsigned blk_seen = 0;
  int unsigned buffers_read = 0;
  int unsigned words_read = 0;
  int unsigned markers = 0;
  bit          job_bad          [MAX_JOBS];

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input int unsigned j, input string msg);
    if (!job_bad[j]) $display("FAIL: job %0d (%s): %s", j, labels[j], msg);
    job_bad[j] = 1'b1;
  endtask

  // AXI READ SLAVE
  // In-order responses with random latency and gaps, SLVERR on the marked beats
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     ready_at;
  } burst_t;

  burst_t      bursts                                               [$];
  int unsigned outstanding = 0;  // beats requested and not returned
  int unsigned max_outstanding = 0;
  bit          err_beat                                             [longint unsigned];
  logic        ar_ready = 1'b0;
  logic        r_valid = 1'b0;
  sys_r_t      r_beat;
  int unsigned r_index = 0;

  always_comb begin
    axi_rsp = '0;
    axi_rsp.ar_ready = ar_ready;
    axi_rsp.r_valid = r_valid;
    axi_rsp.r = r_beat;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_req.ar_valid && ar_ready) begin
        int unsigned lat;
        lat = $urandom_range(lat_max, lat_min);
        bursts.push_back('{axi_req.ar.addr, 32'(axi_req.ar.len) + 1, cycle + lat});
        outstanding += 32'(axi_req.ar.len) + 1;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (axi_req.ar.id != SYS_ID_POL_SRC || axi_req.ar.size != 3'd4 || axi_req.ar.burst != BURST_INCR) begin
          $display("FAIL: AR with ID %0d size %0d burst %0d", axi_req.ar.id, axi_req.ar.size,
                   axi_req.ar.burst);
          failed++;
        end
        if ((axi_req.ar.addr & 48'hfff) + (48'(axi_req.ar.len) + 1) * 16 > 4096) begin
          $display("FAIL: burst at %h of %0d beats crosses 4 KB", axi_req.ar.addr,
                   axi_req.ar.len + 1);
          failed++;
        end
        if (outstanding > FIFO_BEATS) begin
          $display("FAIL: %0d beats requested beyond the %0d the source has room for", outstanding,
                   FIFO_BEATS);
          failed++;
        end
      end
      if (r_valid) begin
        if (!axi_req.r_ready) begin
          $display("FAIL: RREADY low with read data valid");
          failed++;
        end
        outstanding--;
      end
    end
  end

  always @(negedge clk) begin
    ar_ready <= ($urandom_range(99) < ar_ready_pct);
    if (r_valid) begin
      r_valid <= 1'b0;
      r_index++;
      if (r_index == bursts[0].len) begin
        void'(bursts.pop_front());
        r_index = 0;
      end
    end
    if (bursts.size() != 0 && cycle >= bursts[0].ready_at && ($urandom_range(
            99
        ) >= r_gap_pct)) begin
      longint unsigned beat_addr;
      beat_addr = (bursts[0].addr >> 4) + longint'(r_index);
      r_beat.id <= SYS_ID_POL_SRC;
      r_beat.data <= mem.exists(beat_addr) ? mem[beat_addr] : {4{$urandom()}};
      r_beat.resp <= err_beat.exists(beat_addr) ? 2'(RESP_SLVERR) : 2'(RESP_OKAY);
      r_beat.last <= (r_index + 1 == bursts[0].len);
      r_valid <= 1'b1;
    end
  end

  // JOB DRIVER
  // An abort bit is set as its job is offered (set before the job) or once
  // the job's first block starts filling, and is cleared when the slot's
  // next job is offered, by which time the old job has left the source.
  logic        [UCI_SLOTS-1:0] abort_q = '0;
  int unsigned                 fill_job = '1;

  always_comb begin
    slot_state = '0;
    slot_state.abort = abort_q;
  end

  always @(posedge clk) begin
    if (rst_n && u_src.fill_start) begin
      int unsigned j;
      j = 32'(u_src.held.idx);
      if (jobs[j].abort_mode == 2 && !u_src.seg_q) begin
        @(negedge clk);
        abort_q[jobs[j].slot] = 1'b1;
      end
    end
  end

  // Modes 3 and 4 set the abort bit once memory accepts the first read of
  // segment 1 or of segment 0. The job of a read follows from its address,
  // each job's LLRs lying in a megabyte of their own.
  int unsigned ar_beats   [MAX_JOBS];
  int unsigned read_aborts = 0;
  int unsigned read_aborts_early = 0;  // before the block sequencer started that segment

  always @(posedge clk) begin
    if (rst_n && axi_req.ar_valid && ar_ready) begin
      int unsigned j;
      int unsigned seg0_beats;
      bit seg;
      bit first;
      bit seq_started;
      j = 32'(axi_req.ar.addr >> 20) - 1;
      if (j >= num_jobs)
        $fatal(1, "tb_pol_src: read at %h outside every job's LLRs", axi_req.ar.addr);
      seg0_beats = (32'(jobs[j].code.e) + 15) / 16;
      seg = (ar_beats[j] != 0);
      first = !seg || (jobs[j].two_seg && ar_beats[j] == seg0_beats);
      ar_beats[j] += 32'(axi_req.ar.len) + 1;
      seq_started = u_src.run_q && u_src.held.idx == RING_IDX_W'(j) && u_src.seg_q == seg;
      if (first && jobs[j].abort_mode == 3 && seg) begin
        if (u_src.run_q && u_src.held.idx == RING_IDX_W'(j) && !u_src.seg_q) begin
          read_aborts++;
          read_aborts_early++;
          @(negedge clk);
          abort_q[jobs[j].slot] = 1'b1;
        end else begin
          fail(j, "segment 1 read after segment 0 filled, abort case not made");
        end
      end else if (first && jobs[j].abort_mode == 4 && !seg) begin
        read_aborts++;
        if (!seq_started) read_aborts_early++;
        @(negedge clk);
        abort_q[jobs[j].slot] = 1'b1;
      end
    end
  end

  int unsigned job_offer           [MAX_JOBS];
  int unsigned job_end             [MAX_JOBS];  // last block handed over, or its buffer released
  bit          serial;
  bit          decoder_busy = 1'b0;

  initial begin : drive_jobs
    @(posedge rst_n);
    for (int j = 0; j < num_jobs; j++) begin
      repeat ($urandom_range(job_gap_max)) @(negedge clk);
      // With +serial each job finds the path idle, so its time is its own.
      while (serial && (blk_seen != jobs[j].first_blk || decoder_busy || !src_idle)) @(negedge clk);
      @(negedge clk);
      abort_q[jobs[j].slot] = (jobs[j].abort_mode == 1);
      job = '0;
      job.slot = UCI_SLOT_W'(jobs[j].slot);
      job.idx = RING_IDX_W'(j);
      job.two_seg = jobs[j].two_seg;
      job.filler = jobs[j].filler;
      job.a = UCI_A_W'(jobs[j].a);
      job.code = jobs[j].code;
      job.llr_addr = addr_t'(jobs[j].llr_addr);
      job.payload_addr = addr_t'(jobs[j].payload_addr);
      job_valid = 1'b1;
      job_offer[j] = cycle;
      do @(posedge clk); while (!job_ready);
      @(negedge clk);
      job_valid = 1'b0;
      job = 'x;
    end
  end

  // DECODER MODEL
  // Takes one block at a time, reads every channel word and mask word of a
  // decoded block in random order, holds the buffer, then releases it.
  logic [127:0] got_llr[POL_WORDS];
  logic [63:0] got_kind[POL_MASK_WORDS];
  int unsigned ch_issue[$];
  int unsigned ch_word[$];
  int unsigned mask_issue[$];
  int unsigned mask_word[$];

  always @(posedge clk) begin
    if (rst_n && ch_valid) begin
      if (ch_issue.size() == 0 || cycle - ch_issue.pop_front() != POL_CHBUF_RD_LAT) begin
        $display("FAIL: channel data not %0d cycles after its read", POL_CHBUF_RD_LAT);
        failed++;
      end
      got_llr[ch_word.pop_front()] = 128'(ch_data);
    end
    if (rst_n && ch_rd_valid) begin
      ch_issue.push_back(cycle);
      ch_word.push_back(32'(ch_rd.word));
    end
    if (rst_n && mask_valid) begin
      if (mask_issue.size() == 0 || cycle - mask_issue.pop_front() != POL_MASK_RD_LAT) begin
        $display("FAIL: mask data not %0d cycles after its read", POL_MASK_RD_LAT);
        failed++;
      end
      got_kind[mask_word.pop_front()] = 64'(mask);
    end
    if (rst_n && mask_rd_valid) begin
      mask_issue.push_back(cycle);
      mask_word.push_back(32'(mask_rd.word));
    end
  end

  task automatic check_block(input wz_pol_blk_t got, input int unsigned index);
    blk_t e;
    job_t j;
    e = blks[index];
    j = jobs[e.job];
    if (32'(got.tag.idx) != e.job || 32'(got.tag.slot) != j.slot || 32'(got.tag.seg) != e.seg ||
        got.tag.last != e.last) begin
      fail(e.job, $sformatf(
           "block %0d tag idx %0d slot %0d seg %0d last %0d, expected job %0d seg %0d last %0d",
           index,
           got.tag.idx,
           got.tag.slot,
           got.tag.seg,
           got.tag.last,
           e.job,
           e.seg,
           e.last
           ));
    end
    if (got.code != j.code || got.two_seg != j.two_seg || got.filler != j.filler ||
        32'(got.a) != j.a || 64'(got.payload_addr) != j.payload_addr) begin
      fail(e.job, "job fields not passed through");
    end
    if (got.dtx != e.dtx || got.llr_err != e.llr_err || got.aborted != e.aborted) begin
      fail(e.job, $sformatf(
           "seg %0d dtx %0d llr_err %0d aborted %0d, expected %0d %0d %0d",
           e.seg,
           got.dtx,
           got.llr_err,
           got.aborted,
           e.dtx,
           e.llr_err,
           e.aborted
           ));
    end
    if (!e.llr_err && !e.aborted && 32'(got.mag_sum) != e.mag_sum) begin
      fail(e.job, $sformatf("seg %0d magnitude sum %0d, expected %0d", e.seg, got.mag_sum, e.mag_sum
           ));
    end
  endtask

  task automatic read_buffer(input logic b, input int unsigned index);
    blk_t e;
    int unsigned words;
    int unsigned order[$];
    int unsigned errors;
    e = blks[index];
    words = (1 << jobs[e.job].code.log_n) / POL_WORD_LLRS;
    for (int w = 0; w < words; w++) order.push_back(w);
    order.shuffle();
    foreach (order[i]) begin
      while ($urandom_range(99) < rd_gap_pct) @(negedge clk);
      ch_rd_valid = 1'b1;
      ch_rd.buf_idx = b;
      ch_rd.word = POL_WORD_IDX_W'(order[i]);
      mask_rd_valid = (order[i] < words / 2);
      mask_rd.buf_idx = b;
      mask_rd.word = POL_MASK_IDX_W'(order[i]);
      @(negedge clk);
      ch_rd_valid   = 1'b0;
      mask_rd_valid = 1'b0;
    end
    repeat (POL_CHBUF_RD_LAT + 2) @(negedge clk);
    buffers_read++;
    words_read += words;
    errors = 0;
    for (int w = 0; w < words; w++) begin
      if (got_llr[w] !== exp_llr[e.first_llr+w]) begin
        if (errors < 3) begin
          fail(e.job, $sformatf(
               "seg %0d channel word %0d: got %h expected %h",
               e.seg,
               w,
               got_llr[w],
               exp_llr[e.first_llr+w]
               ));
          $display("      word %0d: got %h expected %h", w, got_llr[w], exp_llr[e.first_llr+w]);
        end
        errors++;
      end
    end
    for (int w = 0; w < words / 2; w++) begin
      if (got_kind[w] !== exp_kinds[e.first_kind+w]) begin
        fail(e.job, $sformatf(
             "seg %0d mask word %0d: got %h expected %h",
             e.seg,
             w,
             got_kind[w],
             exp_kinds[e.first_kind+w]
             ));
      end
    end
  endtask

  initial begin : decoder
    @(posedge rst_n);
    while (blk_seen < num_blks) begin
      blk_ready = ($urandom_range(99) < blk_ready_pct);
      @(posedge clk);
      if (blk_valid && blk_ready) begin
        wz_pol_blk_t got;
        int unsigned index;
        got   = blk;
        index = blk_seen;
        blk_seen++;
        job_end[blks[index].job] = cycle;
        decoder_busy = 1'b1;
        @(negedge clk);
        blk_ready = 1'b0;
        check_block(got, index);
        if (blks[index].decoded && !got.dtx && !got.llr_err && !got.aborted) begin
          read_buffer(got.buf_idx, index);
          repeat ($urandom_range(hold_max, hold_min)) @(negedge clk);
          rel_valid = 1'b1;
          rel_buf = got.buf_idx;
          job_end[blks[index].job] = cycle;
          @(negedge clk);
          rel_valid = 1'b0;
        end else begin
          markers++;
        end
        decoder_busy = 1'b0;
      end else begin
        @(negedge clk);
      end
    end
  end

  // RATE
  // Fill time of every block from its allocation to the end of its last
  // accumulation, with the LLRs it recovered
  int unsigned     fill_begin;
  int unsigned     fill_llrs;
  real             worst_rate = 1.0e9;
  longint unsigned sum_llrs = 0;
  longint unsigned sum_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && u_src.fill_start) begin
      fill_begin = cycle;
      fill_llrs  = 32'(u_src.held.code.e);
    end
    if (rst_n && u_src.finish && u_src.kind_q == 0 && u_src.walk_complete) begin
      real rate;
      rate = real'(fill_llrs) / real'(cycle - fill_begin);
      if (measure) begin
        $display("measure: job %0d seg %0d E_r %0d N %0d mode %0d: %0d cycles, %.3f LLRs per cycle",
                 u_src.held.idx, u_src.seg_q, fill_llrs, 1 << u_src.held.code.log_n,
                 u_src.held.code.rm, cycle - fill_begin, rate);
      end
      if (fill_llrs >= 1024 && rate < worst_rate) worst_rate = rate;
      sum_llrs += fill_llrs;
      sum_cycles += cycle - fill_begin;
    end
  end

  // MAIN
  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "tb_pol_src: +dir= missing");
    measure = $test$plusargs("measure");
    serial  = $test$plusargs("serial");
    if (!$value$plusargs("job_gap=%d", job_gap_max)) job_gap_max = 200;
    if (!$value$plusargs("ar_ready=%d", ar_ready_pct)) ar_ready_pct = 60;
    if (!$value$plusargs("r_gap=%d", r_gap_pct)) r_gap_pct = 20;
    if (!$value$plusargs("lat_min=%d", lat_min)) lat_min = 10;
    if (!$value$plusargs("lat_max=%d", lat_max)) lat_max = 150;
    if (!$value$plusargs("blk_ready=%d", blk_ready_pct)) blk_ready_pct = 50;
    if (!$value$plusargs("rd_gap=%d", rd_gap_pct)) rd_gap_pct = 20;
    if (!$value$plusargs("hold_min=%d", hold_min)) hold_min = 0;
    if (!$value$plusargs("hold_max=%d", hold_max)) hold_max = 300;
    load_vectors();
    for (int j = 0; j < num_jobs; j++) begin
      longint unsigned addr;
      if (jobs[j].err_addr != 0) err_beat[jobs[j].err_addr>>4] = 1'b1;
    end
    $display("tb_pol_src: %0d jobs, %0d blocks", num_jobs, num_blks);
    job_bad = '{default: 1'b0};
    #100fs rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    wait (blk_seen == num_blks);
    repeat (50) @(posedge clk);
    if (blk_valid) begin
      $display("FAIL: block offered beyond the expected ones");
      failed++;
    end
    if (!src_idle) begin
      $display("FAIL: source not idle at the end");
      failed++;
    end
    if (outstanding != 0 || bursts.size() != 0) begin
      $display("FAIL: %0d beats still outstanding", outstanding);
      failed++;
    end
    for (int j = 0; j < num_jobs; j++) begin
      if (job_bad[j]) failed++;
      else passed++;
    end
    if (serial) begin
      for (int j = 0; j < num_jobs; j++) begin
        if (jobs[j].code.e >= 4096 || jobs[j].two_seg) begin
          $display(
              "measure: job %0d (%s), E_r %0d, N %0d, C %0d: %0d cycles from the job to its last buffer's release",
              j, labels[j], jobs[j].code.e, 1 << jobs[j].code.log_n, jobs[j].two_seg + 1,
              job_end[j] - job_offer[j]);
        end
      end
    end
    $display(
        "measure: %.3f LLRs per cycle over all filled blocks, worst %.3f over blocks of E_r >= 1024",
        real'(sum_llrs) / real'(sum_cycles), worst_rate);
    $display("measure: at most %0d beats outstanding", max_outstanding);
    $display("checked: %0d blocks, %0d buffers read back (%0d channel words), %0d markers",
             blk_seen, buffers_read, words_read, markers);
    $display(
        "abort: %0d set on a segment's first read, %0d of them before the block sequencer started it",
        read_aborts, read_aborts_early);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $display("FAIL: timeout with %0d of %0d blocks seen", blk_seen, num_blks);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
