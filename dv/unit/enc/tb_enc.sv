// Bench for wz_enc_src and wz_enc together, against codewords from the Python model.
module tb_enc;
  timeprecision 100fs;  // room for the reset edge before the first clock edge at 1 ps
  import wz_pkg::*;

  localparam int unsigned MAX_CASES = 32;
  localparam int END_PAYLOAD = 1;  // end cause of the case file
  localparam int READ_REACTION = 4;  // cycles from a failed beat to the last AR it may see

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge
  always #1 clk = ~clk;

  // CASE DATA
  typedef struct {
    int    slot;
    int    bg2;
    int    zc;
    int    ils;
    int    tbs;
    int    crc_type;
    int    c;
    int    kp;
    int    k;
    int    l_cb;
    int    ncb;
    int    k0;
    int    e0;
    int    e1;
    int    n_e0;
    addr_t addr;
    int    beats;
    int    err_beat;
    int    abort_blk;
    int    items;
    int    hold;  // cycles each buffer is held, 0 for a random hold
    string name;
  } case_t;

  typedef struct {
    bit end_marker;
    int blk;
    int last;
    int cause;
    int ncols;
    int col_base;
  } item_t;

  case_t                 cases      [MAX_CASES];
  int                    num_cases;
  logic  [        127:0] mem        [longint];
  bit                    bad_beat   [longint];
  item_t                 items      [MAX_CASES] [$];
  logic  [MAX_LANES-1:0] exp_cols   [        $];
  int                    passed = 0;
  int                    failed = 0;
  int                    errors = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  task automatic load_cases(string path);
    int fd;
    string tag;
    int count;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(fd, "%s %d", tag, count));
    num_cases = count;
    for (int n = 0; n < count; n++) begin
      case_t cs;
      int index;
      longint addr;
      void'($fscanf(
          fd,
          "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %h %d %d %d %d %d %s",
          tag,
          index,
          cs.slot,
          cs.bg2,
          cs.zc,
          cs.ils,
          cs.tbs,
          cs.crc_type,
          cs.c,
          cs.kp,
          cs.k,
          cs.l_cb,
          cs.ncb,
          cs.k0,
          cs.e0,
          cs.e1,
          cs.n_e0,
          addr,
          cs.beats,
          cs.err_beat,
          cs.abort_blk,
          cs.items,
          cs.hold,
          cs.name
      ));
      cs.addr = addr_t'(addr);
      for (int b = 0; b < cs.beats; b++) begin
        logic [127:0] word;
        void'($fscanf(fd, "%h", word));
        mem[(longint'(cs.addr)>>4)+b] = word;
        if (b == cs.err_beat) bad_beat[(longint'(cs.addr)>>4)+b] = 1'b1;
      end
      for (int i = 0; i < cs.items; i++) begin
        item_t it;
        void'($fscanf(fd, "%s", tag));
        if (tag == "blk") begin
          void'($fscanf(fd, "%d %d %d", it.blk, it.last, it.ncols));
          it.end_marker = 1'b0;
          it.col_base   = exp_cols.size();
          for (int col = 0; col < it.ncols; col++) begin
            logic [MAX_LANES-1:0] word;
            void'($fscanf(fd, "%h", word));
            exp_cols.push_back(word);
          end
        end else begin
          void'($fscanf(fd, "%d %d", it.blk, it.cause));
          it.end_marker = 1'b1;
        end
        items[n].push_back(it);
      end
      cases[n] = cs;
    end
    $fclose(fd);
  endtask

  // DUT
  wz_dl_job_tag_t                    job;
  logic                              job_valid = 1'b0;
  logic                              job_ready;
  logic              [DL_SLOT_W-1:0] src_ctx_slot;
  wz_dl_src_ctx_t                    src_ctx;
  logic              [DL_SLOT_W-1:0] enc_ctx_slot;
  wz_dl_enc_ctx_t                    enc_ctx;
  wz_dl_slot_state_t                 slots;
  axi_sys_req_t                      axi_req;
  axi_sys_rsp_t                      axi_rsp;
  wz_dl_sys_t                        sys;
  logic                              sys_valid;
  logic                              sys_ready;
  wz_dl_cw_t                         cw;
  logic                              cw_valid;
  logic                              cw_ready = 1'b0;
  logic                              cw_rd_valid = 1'b0;
  logic                              cw_rd_buf = 1'b0;
  logic              [    COL_W-1:0] cw_rd_col = '0;
  logic              [MAX_LANES-1:0] cw_rd_data;
  logic                              cw_free_valid = 1'b0;
  logic                              cw_free_buf = 1'b0;

  wz_enc_src u_src (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .job_i      (job),
      .slots_i    (slots),
      .job_valid_i(job_valid),
      .job_ready_o(job_ready),
      .ctx_slot_o (src_ctx_slot),
      .ctx_i      (src_ctx),
      .axi_req_o  (axi_req),
      .axi_rsp_i  (axi_rsp),
      .sys_o      (sys),
      .sys_valid_o(sys_valid),
      .sys_ready_i(sys_ready)
  );

  wz_enc u_enc (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .sys_i          (sys),
      .sys_valid_i    (sys_valid),
      .sys_ready_o    (sys_ready),
      .ctx_slot_o     (enc_ctx_slot),
      .ctx_i          (enc_ctx),
      .cw_o           (cw),
      .cw_valid_o     (cw_valid),
      .cw_ready_i     (cw_ready),
      .cw_rd_valid_i  (cw_rd_valid),
      .cw_rd_buf_i    (cw_rd_buf),
      .cw_rd_col_i    (cw_rd_col),
      .cw_rd_data_o   (cw_rd_data),
      .cw_free_valid_i(cw_free_valid),
      .cw_free_buf_i  (cw_free_buf)
  );

  // CONTEXT RESPONDERS
  wz_dl_src_ctx_t src_tab[DL_SLOTS];
  wz_dl_enc_ctx_t enc_tab[DL_SLOTS];

  always_ff @(posedge clk) begin
    src_ctx <= src_tab[src_ctx_slot];
    enc_ctx <= enc_tab[enc_ctx_slot];
  end

  // AXI READ SLAVE
  typedef struct {
    addr_t  addr;
    int     len;
    longint due;
  } burst_t;

  burst_t bursts            [$];
  longint cycle = 0;
  int     latency_min = 20;
  int     latency_max = 100;
  int     ar_ready_pct = 70;
  int     r_gap_pct = 10;
  int     cur_case = 0;
  int     r_beat = 0;
  int     ar_bursts = 0;  // of the current case
  int     ar_beats = 0;
  longint err_cycle = -1;  // first failed beat of the current case
  longint ar_since = -1;  // first cycle of the AR now presented

  always @(negedge clk) begin
    cycle++;
    axi_rsp.ar_ready <= 1'b0;
    axi_rsp.aw_ready <= 1'b0;
    axi_rsp.w_ready  <= 1'b0;
    axi_rsp.b_valid  <= 1'b0;
    axi_rsp.b        <= '0;
    if (rst_n) begin
      // address
      if (axi_req.ar_valid && ar_since < 0) ar_since = cycle;
      if (axi_req.ar_valid && err_cycle >= 0 && ar_since > err_cycle + READ_REACTION) begin
        errors++;
        $display("ERROR: AR at %h presented after the failed beat", axi_req.ar.addr);
      end
      if (axi_req.ar_valid && $urandom_range(99) < ar_ready_pct) begin
        automatic burst_t bu;
        automatic case_t  cs = cases[cur_case];
        bu.addr = axi_req.ar.addr;
        bu.len  = int'(axi_req.ar.len) + 1;
        bu.due  = cycle + longint'($urandom_range(latency_max, latency_min));
        if (axi_req.ar.id != SYS_ID_ENC_SRC || axi_req.ar.size != 3'd4 ||
            axi_req.ar.burst != BURST_INCR) begin
          errors++;
          $display("ERROR: AR attributes");
        end
        if ((int'(bu.addr[11:0]) + 16 * bu.len) > 4096) begin
          errors++;
          $display("ERROR: AR crosses 4 KB at %h", bu.addr);
        end
        if (bu.addr < cs.addr || bu.addr + addr_t'(16 * bu.len) > cs.addr + addr_t'(16 * cs.beats)) begin
          errors++;
          $display("ERROR: AR outside the payload, %h len %0d", bu.addr, bu.len);
        end
        axi_rsp.ar_ready <= 1'b1;
        bursts.push_back(bu);
        ar_bursts++;
        ar_since = -1;
        ar_beats += bu.len;
      end
      // data, in order
      axi_rsp.r_valid <= 1'b0;
      if (bursts.size() != 0 && bursts[0].due <= cycle && $urandom_range(99) >= r_gap_pct) begin
        automatic longint beat_addr = (longint'(bursts[0].addr) >> 4) + r_beat;
        if (!axi_req.r_ready) begin
          errors++;
          $display("ERROR: r_ready low");
        end
        axi_rsp.r_valid <= 1'b1;
        axi_rsp.r.id    <= SYS_ID_ENC_SRC;
        axi_rsp.r.data  <= mem.exists(beat_addr) ? mem[beat_addr] : '0;
        axi_rsp.r.resp  <= bad_beat.exists(beat_addr) ? RESP_SLVERR : RESP_OKAY;
        if (bad_beat.exists(beat_addr) && err_cycle < 0) err_cycle = cycle;
        axi_rsp.r.last  <= (r_beat == bursts[0].len - 1);
        if (r_beat == bursts[0].len - 1) begin
          r_beat = 0;
          void'(bursts.pop_front());
        end else begin
          r_beat++;
        end
      end
    end
  end

  // SYSTEMATIC COLUMN MONITOR
  longint blk_first_col     [int];
  longint blk_last_col      [int];
  longint job_start_cycle;
  longint abort_cycle = -1;
  int     ok_low_blocks = 0;

  always @(posedge clk) begin
    if (rst_n && sys_valid && sys_ready && !sys.end_marker) begin
      if (sys.col == '0) blk_first_col[int'(sys.tag.blk)] = cycle;
      if (sys.last_col) begin
        blk_last_col[int'(sys.tag.blk)] = cycle;
        if (!sys.ok) ok_low_blocks++;
      end
      // the abort is raised while the block before the chosen one is cut
      if (cases[cur_case].abort_blk > 0 && sys.col == '0 &&
          int'(sys.tag.blk) == cases[cur_case].abort_blk - 1) begin
        slots.abort[cases[cur_case].slot] <= 1'b1;
        if (abort_cycle < 0) abort_cycle = cycle;
      end
    end
  end

  // RATE-MATCHING MODEL
  int     item_idx = 0;
  bit     case_done = 1'b0;
  logic   rm_buf;  // buffer of the block held
  longint cw_cycles                           [$];

  task automatic rm_take_item();
    automatic item_t exp;
    automatic case_t cs = cases[cur_case];
    automatic wz_dl_cw_t got;
    automatic longint accept_cycle;
    // wait for an offer, accept it with a random delay
    while (!cw_valid) @(negedge clk);
    repeat ($urandom_range(3)) @(negedge clk);
    got = cw;
    cw_ready = 1'b1;
    accept_cycle = cycle;
    @(negedge clk);
    cw_ready = 1'b0;
    cw_cycles.push_back(accept_cycle);
    rm_buf = got.buf_idx;
    if (item_idx >= items[cur_case].size()) begin
      check(0, $sformatf("%s: codeword hand-off beyond the expected items", cs.name));
      return;
    end
    exp = items[cur_case][item_idx];
    item_idx++;
    check(
        got.end_marker == exp.end_marker && int'(got.tag.blk) == exp.blk &&
          int'(got.tag.slot) == cs.slot,
        $sformatf(
        "%s item %0d: end %0d blk %0d slot %0d, expected end %0d blk %0d",
        cs.name,
        item_idx - 1,
        got.end_marker,
        got.tag.blk,
        got.tag.slot,
        exp.end_marker,
        exp.blk
        ));
    if (exp.end_marker) begin
      check(int'(got.cause) == exp.cause && got.tag.last, $sformatf(
            "%s: end cause %0d, expected %0d", cs.name, got.cause, exp.cause));
    end else begin
      automatic int bad = 0;
      check(int'(got.tag.last) == exp.last, $sformatf(
            "%s blk %0d: last flag %0d", cs.name, exp.blk, got.tag.last));
      for (int col = 0; col < exp.ncols + CW_RD_LAT; col++) begin
        cw_rd_valid = (col < exp.ncols);
        cw_rd_buf   = got.buf_idx;
        cw_rd_col   = COL_W'(col);
        @(negedge clk);
      end
      cw_rd_valid = 1'b0;
    end
  endtask

  // Requests are taken at the clock edge, so the data of each shows up
  // CW_RD_LAT edges later and is compared at the falling edge after that.
  logic [CW_RD_LAT-1:0] rd_pipe_valid = '0;
  int                   rd_pipe_col        [CW_RD_LAT];
  int                   rd_bad = 0;
  int                   rd_base = 0;

  always @(posedge clk) begin
    for (int i = CW_RD_LAT - 1; i > 0; i--) begin
      rd_pipe_valid[i] <= rd_pipe_valid[i-1];
      rd_pipe_col[i]   <= rd_pipe_col[i-1];
    end
    rd_pipe_valid[0] <= cw_rd_valid;
    rd_pipe_col[0]   <= int'(cw_rd_col);
  end

  always @(negedge clk) begin
    if (rd_pipe_valid[CW_RD_LAT-1]) begin
      if (cw_rd_data !== exp_cols[rd_base+rd_pipe_col[CW_RD_LAT-1]]) begin
        rd_bad++;
        if (rd_bad <= 4) begin
          $display("  column %0d differs\n  got %h\n  exp %h", rd_pipe_col[CW_RD_LAT-1],
                   cw_rd_data, exp_cols[rd_base+rd_pipe_col[CW_RD_LAT-1]]);
        end
      end
    end
  end

  task automatic run_case(int n);
    automatic case_t  cs = cases[n];
    automatic longint start;
    cur_case = n;
    item_idx = 0;
    blk_first_col.delete();
    blk_last_col.delete();
    cw_cycles.delete();
    ok_low_blocks = 0;
    ar_bursts = 0;
    ar_beats = 0;
    err_cycle = -1;
    abort_cycle = -1;

    src_tab[cs.slot] = '{
        payload_addr: cs.addr,
        tbs: TBS_W'(cs.tbs),
        crc_type: crc_type_e'(cs.crc_type),
        bg2: cs.bg2[0],
        zc: ZC_W'(cs.zc),
        c: (CB_W + 2)'(cs.c),
        kp: KP_W'(cs.kp),
        k: K_W'(cs.k),
        l_cb: 5'(cs.l_cb)
    };
    enc_tab[cs.slot] = '{
        bg2: cs.bg2[0],
        zc: ZC_W'(cs.zc),
        ils: 3'(cs.ils),
        kp: KP_W'(cs.kp),
        k: K_W'(cs.k),
        ncb: NCB_W'(cs.ncb),
        k0: NCB_W'(cs.k0),
        e0: E_W'(cs.e0),
        e1: E_W'(cs.e1),
        n_e0: CB_W'(cs.n_e0)
    };
    slots.abort = '0;
    if (cs.abort_blk == 0) slots.abort[cs.slot] = 1'b1;

    @(negedge clk);
    job       = '{slot: DL_SLOT_W'(cs.slot), idx: RING_IDX_W'(n)};
    job_valid = 1'b1;
    while (!job_ready) @(negedge clk);
    start = cycle;
    @(negedge clk);
    job_valid = 1'b0;

    for (int i = 0; i < cs.items; i++) begin
      automatic item_t exp = items[n][i];
      rd_base = exp.col_base;
      rd_bad  = 0;
      rm_take_item();
      repeat (CW_RD_LAT + 1) @(negedge clk);
      if (!exp.end_marker) begin
        check(rd_bad == 0, $sformatf(
              "%s blk %0d: %0d of %0d columns differ", cs.name, exp.blk, rd_bad, exp.ncols));
        // hold the buffer as rate matching would, then free it
        if (cs.hold > 0) begin
          while (cycle < cw_cycles[$] + longint'(cs.hold)) @(negedge clk);
        end else begin
          repeat ($urandom_range(40)) @(negedge clk);
        end
        cw_free_valid = 1'b1;
        cw_free_buf   = rm_buf;
        @(negedge clk);
        cw_free_valid = 1'b0;
      end
    end

    // nothing further may arrive, and the reader must go idle
    repeat (400) @(negedge clk);
    check(!cw_valid, $sformatf("%s: extra codeword hand-off", cs.name));
    check(job_ready && bursts.size() == 0, $sformatf("%s: source not idle after the job", cs.name));
    if (cs.err_beat >= 0) begin
      automatic item_t fin = items[n][$];
      automatic int exp_low = (fin.end_marker && fin.cause == END_PAYLOAD) ? 1 : 0;
      check(ok_low_blocks == exp_low, $sformatf(
            "%s: %0d blocks sent with ok low, expected %0d", cs.name, ok_low_blocks, exp_low));
    end

    // payload reads
    if (cs.abort_blk == 0) begin
      check(ar_bursts == 0, $sformatf(
            "%s: %0d payload bursts of a job aborted before it started", cs.name, ar_bursts));
    end else if (cs.abort_blk < 0 && cs.err_beat < 0) begin
      check(ar_beats == cs.beats, $sformatf(
            "%s: %0d payload beats read, expected %0d", cs.name, ar_beats, cs.beats));
    end
    if (cs.abort_blk > 0 && cs.err_beat >= 0) begin
      // the failed beat must be back before the abort is raised
      check(err_cycle >= 0 && err_cycle < abort_cycle, $sformatf(
            "%s: failed beat at cycle %0d, abort raised at %0d", cs.name, err_cycle, abort_cycle));
    end

    if (cs.name == "bg1_c8_slot") begin
      for (int r = 0; r < cs.c; r++) begin
        $display(
            "measure blk %0d: columns %0d cycles (first to last), last column to hand-off %0d, hand-off interval %0d",
            r, blk_last_col[r] - blk_first_col[r], cw_cycles[r] - blk_last_col[r],
            (r == 0) ? cw_cycles[0] - start : cw_cycles[r] - cw_cycles[r-1]);
      end
    end
    $display("case %s done at cycle %0d, %0d cycles", cs.name, cycle, cycle - start);
  endtask

  // MAIN
  initial begin
    string path;
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "+cases= missing");
    load_cases(path);
    slots = '0;
    axi_rsp = '0;
    job = '0;
    #100fs rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    for (int n = 0; n < num_cases; n++) begin
      run_case(n);
    end
    check(errors == 0, $sformatf("%0d bus protocol errors", errors));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #20000000;
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
