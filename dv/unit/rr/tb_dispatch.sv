// Short testbench of wz_dispatch with behavioural rate recovery, HARQ, engines and reorder buffer.
module tb_dispatch;
  import wz_pkg::*;

  localparam wz_cfg_t CFG = WZ_CFG_DEFAULT;
  localparam int unsigned ENGINES = CFG.engines;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned BANKS = LANES / BANK_LANES;
  localparam int unsigned MAX_BLOCKS = 64;

  // CLOCK, RESET, WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge
  int unsigned cycle = 0;
  int errors = 0;
  int checks = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 200000) begin
      $display("FAIL watchdog");
      $display("0 passed, 1 failed");
      $fatal(1, "tb_dispatch: watchdog");
    end
  end

  // DEVICE UNDER TEST
  wz_slot_state_t slots;
  logic [SLOT_W-1:0] ctx_slot;
  wz_disp_ctx_t ctx;
  wz_blk_alloc_t rob_alloc;
  logic rob_alloc_valid;
  logic rob_release;
  wz_blk_alloc_t rr_blk;
  logic rr_blk_valid;
  logic rr_blk_ready;
  logic rr_rd_valid;
  wz_sb_addr_t rr_rd_addr;
  logic [BANK_W-1:0] rr_rd_data;
  logic rr_wr_valid;
  wz_sb_addr_t rr_wr_addr;
  logic [BANK_W-1:0] rr_wr_data;
  wz_blk_info_t rr_done;
  logic rr_done_valid;
  logic rr_done_ready;
  wz_blk_alloc_t pf_req;
  logic pf_req_valid;
  logic pf_req_ready;
  logic pf_wr_valid;
  wz_sb_gaddr_t pf_wr_addr;
  logic [BANK_W-1:0] pf_wr_data;
  wz_pf_done_t pf_done;
  logic pf_done_valid;
  logic pf_done_ready;
  wz_blk_ready_t wb_req;
  logic wb_req_valid;
  logic wb_req_ready;
  logic wb_rd_valid;
  wz_sb_gaddr_t wb_rd_addr;
  logic wb_rd_ready;
  logic [BANK_W-1:0] wb_rd_data;
  logic wb_rd_data_valid;
  logic [BUF_IDX_W-1:0] wb_rd_done;
  logic wb_rd_done_valid;
  wz_blk_ready_t [ENGINES-1:0] eng_start;
  logic [ENGINES-1:0] eng_start_valid;
  logic [ENGINES-1:0] eng_start_ready;
  logic [ENGINES-1:0] eng_rd_valid;
  logic [ENGINES-1:0][COL_W-1:0] eng_rd_col;
  logic [ENGINES-1:0][LANES*LLR_W-1:0] eng_rd_data;
  logic [ENGINES-1:0] eng_load_done;
  logic [ENGINES-1:0] eng_blk_done;

  wz_dispatch #(
      .CFG(CFG)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .slots_i           (slots),
      .ctx_slot_o        (ctx_slot),
      .ctx_i             (ctx),
      .rob_alloc_o       (rob_alloc),
      .rob_alloc_valid_o (rob_alloc_valid),
      .rob_release_i     (rob_release),
      .rr_blk_o          (rr_blk),
      .rr_blk_valid_o    (rr_blk_valid),
      .rr_blk_ready_i    (rr_blk_ready),
      .rr_sb_rd_valid_i  (rr_rd_valid),
      .rr_sb_rd_addr_i   (rr_rd_addr),
      .rr_sb_rd_data_o   (rr_rd_data),
      .rr_sb_wr_valid_i  (rr_wr_valid),
      .rr_sb_wr_addr_i   (rr_wr_addr),
      .rr_sb_wr_data_i   (rr_wr_data),
      .rr_done_i         (rr_done),
      .rr_done_valid_i   (rr_done_valid),
      .rr_done_ready_o   (rr_done_ready),
      .pf_req_o          (pf_req),
      .pf_req_valid_o    (pf_req_valid),
      .pf_req_ready_i    (pf_req_ready),
      .pf_wr_valid_i     (pf_wr_valid),
      .pf_wr_addr_i      (pf_wr_addr),
      .pf_wr_data_i      (pf_wr_data),
      .pf_done_i         (pf_done),
      .pf_done_valid_i   (pf_done_valid),
      .pf_done_ready_o   (pf_done_ready),
      .wb_req_o          (wb_req),
      .wb_req_valid_o    (wb_req_valid),
      .wb_req_ready_i    (wb_req_ready),
      .wb_rd_valid_i     (wb_rd_valid),
      .wb_rd_addr_i      (wb_rd_addr),
      .wb_rd_ready_o     (wb_rd_ready),
      .wb_rd_data_o      (wb_rd_data),
      .wb_rd_data_valid_o(wb_rd_data_valid),
      .wb_rd_done_i      (wb_rd_done),
      .wb_rd_done_valid_i(wb_rd_done_valid),
      .eng_start_o       (eng_start),
      .eng_start_valid_o (eng_start_valid),
      .eng_start_ready_i (eng_start_ready),
      .eng_rd_valid_i    (eng_rd_valid),
      .eng_rd_col_i      (eng_rd_col),
      .eng_rd_data_o     (eng_rd_data),
      .eng_load_done_i   (eng_load_done),
      .eng_blk_done_i    (eng_blk_done)
  );

  // BLOCK CONTENT
  // Block g gets one prefill word and one rate-recovery word, in columns and
  // banks that move with g, so a stale word from an earlier block shows up.
  function automatic int pf_col(int g);
    return (g * 5) % SB_COLS;
  endfunction

  function automatic int rr_col(int g);
    return (g * 7 + 3) % SB_COLS;
  endfunction

  function automatic int rr_bank(int g);
    return (g + 1) % BANKS;
  endfunction

  function automatic logic [BANK_W-1:0] pattern(int g, int kind);
    return {8{32'(g * 1000 + kind * 100 + 7)}};
  endfunction

  function automatic logic [BANK_W-1:0] expected_word(int g, int col, int bank);
    if (col == rr_col(g) && bank == rr_bank(g)) return pattern(g, 2);
    if (col == pf_col(g) && bank == 0) return pattern(g, 1);
    return '0;
  endfunction

  function automatic int block_number(wz_blk_tag_t tag);
    return (tag.idx == 1) ? int'(tag.blk) : 6 + int'(tag.blk);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL %s at cycle %0d", what, cycle);
    end
  endfunction

  // HARQ PREFILL MODEL
  initial begin
    pf_req_ready  = 1'b0;
    pf_wr_valid   = 1'b0;
    pf_done_valid = 1'b0;
    @(posedge rst_n);
    forever begin
      wz_blk_alloc_t req;
      @(negedge clk);
      pf_req_ready = ($urandom_range(0, 3) == 0);
      if (!(pf_req_ready && pf_req_valid)) continue;
      req = pf_req;
      @(negedge clk);
      pf_req_ready = 1'b0;
      repeat ($urandom_range(0, 20)) @(negedge clk);
      pf_wr_addr = '{
          buf_idx: req.buf_idx,
          addr: '{bank: '0, col: COL_W'(pf_col(block_number(req.tag)))}
      };
      pf_wr_data = pattern(block_number(req.tag), 1);
      pf_wr_valid = 1'b1;
      @(negedge clk);
      pf_wr_valid = 1'b0;
      pf_done = '{buf_idx: req.buf_idx, clear: 1'b0};
      pf_done_valid = 1'b1;
      forever begin
        logic fire;
        fire = pf_done_ready;
        @(negedge clk);
        if (fire) break;
      end
      pf_done_valid = 1'b0;
    end
  end

  // RATE RECOVERY MODEL
  int rr_expected = 0;

  initial begin
    rr_blk_ready  = 1'b0;
    rr_rd_valid   = 1'b0;
    rr_wr_valid   = 1'b0;
    rr_done_valid = 1'b0;
    @(posedge rst_n);
    forever begin
      wz_blk_alloc_t blk;
      int g;
      @(negedge clk);
      rr_blk_ready = 1'b1;
      if (!rr_blk_valid) continue;
      blk = rr_blk;
      @(negedge clk);
      rr_blk_ready = 1'b0;
      g = block_number(blk.tag);
      check(g == rr_expected, "block order toward rate recovery");
      rr_expected++;
      rr_wr_addr  = '{bank: BANK_IDX_W'(rr_bank(g)), col: COL_W'(rr_col(g))};
      rr_wr_data  = pattern(g, 2);
      rr_wr_valid = 1'b1;
      @(negedge clk);
      rr_wr_valid = 1'b0;
      rr_rd_addr  = '{bank: BANK_IDX_W'(rr_bank(g)), col: COL_W'(rr_col(g))};
      rr_rd_valid = 1'b1;
      @(negedge clk);
      rr_rd_valid = 1'b0;
      @(negedge clk);
      check(rr_rd_data == pattern(g, 2), "rate-recovery read after write");
      rr_done = '0;
      rr_done.tag = blk.tag;
      rr_done.e = E_W'(g);
      rr_done_valid = 1'b1;
      forever begin
        logic fire;
        fire = rr_done_ready;
        @(negedge clk);
        if (fire) break;
      end
      rr_done_valid = 1'b0;
    end
  end

  // HARQ WRITE-BACK MODEL
  int wb_seen = 0;

  initial begin
    wb_req_ready = 1'b0;
    wb_rd_valid = 1'b0;
    wb_rd_done_valid = 1'b0;
    @(posedge rst_n);
    forever begin
      wz_blk_ready_t req;
      int g;
      @(negedge clk);
      wb_req_ready = ($urandom_range(0, 1) == 0);
      if (!(wb_req_ready && wb_req_valid)) continue;
      req = wb_req;
      @(negedge clk);
      wb_req_ready = 1'b0;
      g = block_number(req.alloc.tag);
      wb_seen++;
      check(req.touched == (SB_COLS'(1) << rr_col(g)), "touched columns");
      check(req.has_data == ((SB_COLS'(1) << rr_col(g)) | (SB_COLS'(1) << pf_col(g))),
            "columns holding data");
      check(req.info.e == E_W'(g), "block info");
      repeat ($urandom_range(0, 200)) @(negedge clk);
      for (int bank = 0; bank < 2; bank++) begin
        wb_rd_addr = '{
            buf_idx: req.alloc.buf_idx,
            addr: '{bank: BANK_IDX_W'(rr_bank(g) + bank), col: COL_W'(rr_col(g))}
        };
        wb_rd_valid = 1'b1;
        forever begin
          logic fire;
          // Engine reads change at the same falling edge and take the port
          // first, so ready is sampled after them.
          #1;
          fire = wb_rd_ready;
          @(negedge clk);
          if (fire) break;
        end
        wb_rd_valid = 1'b0;
        while (!wb_rd_data_valid) @(negedge clk);
        check(wb_rd_data == expected_word(g, rr_col(g), rr_bank(g) + bank), "write-back read");
      end
      wb_rd_done = req.alloc.buf_idx;
      wb_rd_done_valid = 1'b1;
      @(negedge clk);
      wb_rd_done_valid = 1'b0;
    end
  end

  // ENGINE MODELS
  int finished[MAX_BLOCKS];
  int engine_blocks[ENGINES];

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    initial begin
      eng_start_ready[engine] = 1'b0;
      eng_rd_valid[engine] = 1'b0;
      eng_load_done[engine] = 1'b0;
      eng_blk_done[engine] = 1'b0;
      engine_blocks[engine] = 0;
      @(posedge rst_n);
      forever begin
        wz_blk_ready_t start;
        int g;
        @(negedge clk);
        eng_start_ready[engine] = 1'b1;
        if (!eng_start_valid[engine]) continue;
        start = eng_start[engine];
        @(negedge clk);
        eng_start_ready[engine] = 1'b0;
        g = block_number(start.alloc.tag);
        engine_blocks[engine]++;
        check(int'(start.alloc.buf_idx) / 2 == engine, "buffer of another engine");
        for (int col = 0; col < SB_COLS + SB_RD_LAT; col++) begin
          eng_rd_valid[engine] = (col < SB_COLS);
          eng_rd_col[engine]   = COL_W'(col);
          if (col >= SB_RD_LAT) begin
            for (int bank = 0; bank < BANKS; bank++) begin
              check(eng_rd_data[engine][bank*BANK_W+:BANK_W] == expected_word(
                    g, col - SB_RD_LAT, bank), "engine load data");
            end
          end
          @(negedge clk);
        end
        eng_rd_valid[engine]  = 1'b0;
        eng_load_done[engine] = 1'b1;
        @(negedge clk);
        eng_load_done[engine] = 1'b0;
        repeat ($urandom_range(20, 300)) @(negedge clk);
        finished[g] = 1;
        eng_blk_done[engine] = 1'b1;
        @(negedge clk);
        eng_blk_done[engine] = 1'b0;
      end
    end
  end

  int wb_waits = 0;

  always @(posedge clk) begin
    if (rst_n && wb_rd_valid && !wb_rd_ready) wb_waits <= wb_waits + 1;
  end

  // REORDER BUFFER MODEL
  int allocated = 0;
  int released = 0;

  always @(posedge clk) begin
    if (rst_n && rob_alloc_valid) begin
      check(int'(rob_alloc.rob) == allocated % ROB_ENTRIES, "reorder entry order");
      check(block_number(rob_alloc.tag) == allocated, "block order at allocation");
      check(rob_alloc.tag.last == (allocated == 5 || allocated == 8), "last block flag");
      allocated <= allocated + 1;
    end
  end

  initial begin
    rob_release = 1'b0;
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      rob_release = (released < allocated) && finished[released] != 0 &&
          ($urandom_range(0, 3) == 0);
      if (rob_release) released++;
    end
  end

  // JOB TABLE MODEL
  // Slot state and block counts as the job queue keeps them. A context read
  // is answered one cycle later from the table as it stood.
  logic [NUM_SLOTS-1:0][CB_W+2-1:0] job_blocks;

  always @(posedge clk) begin
    ctx.c <= job_blocks[ctx_slot];
  end

  task automatic add_job(int seq, bit accepted, int blocks);
    logic [RING_IDX_W-1:0] idx;
    logic [SLOT_W-1:0] slot;
    idx                     = RING_IDX_W'(seq);
    slot                    = idx[SLOT_W-1:0];
    slots.busy[slot]        = 1'b1;
    slots.ready[slot]       = 1'b1;
    slots.accepted[slot]    = accepted;
    slots.takes_beats[slot] = 1'b1;
    slots.lap[slot]         = idx[SLOT_W];
    job_blocks[slot]        = (CB_W + 2)'(blocks);
  endtask

  // JOBS
  // Job 0 is rejected, job 1 has six blocks and job 2 three. Until job 2 is
  // added, its slot still holds the accepted job eight before it, which the
  // walk must not take for job 2.
  initial begin
    slots = '0;
    job_blocks = '0;
    for (int g = 0; g < MAX_BLOCKS; g++) finished[g] = 0;
    add_job(-6, 1'b1, 4);
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    add_job(0, 1'b0, 0);
    add_job(1, 1'b1, 6);
    while (released < 6 || wb_seen < 6) @(posedge clk);
    repeat (100) @(posedge clk);
    check(allocated == 6, "no block taken from the job eight before");
    add_job(2, 1'b1, 3);
    while (released < 9 || wb_seen < 9) @(posedge clk);
    repeat (20) @(posedge clk);
    check(allocated == 9, "every block allocated once");
    for (int engine = 0; engine < ENGINES; engine++) begin
      check(engine_blocks[engine] > 0, "both engines used");
    end
    $display("%0d checks, %0d errors, %0d write-back reads held by an engine load", checks, errors,
             wb_waits);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
