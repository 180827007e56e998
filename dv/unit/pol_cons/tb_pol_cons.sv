// Unit testbench of wz_pol_cons against the model's construction vectors, both buffers in turn.
module tb_pol_cons;
  timeprecision 100fs;  // room for the reset edge before the first clock edge at 1 ps
  import wz_pkg::*;
  import wz_uci_pkg::*;

  localparam int unsigned MAX_CASES = 512;
  localparam int unsigned MAX_WORDS = MAX_CASES * POL_MASK_WORDS;
  localparam int unsigned TIMEOUT = 4_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge

  always #1 clk = !clk;

  // PLUSARGS
  string dir;
  int    req_gap_max;
  int    rd_gap_pct;

  // VECTORS
  typedef struct {
    int unsigned a;
    int unsigned e_uci;
    int unsigned k;
    int unsigned n_pc;
    int unsigned n_pc_wm;
    int unsigned e_r;
    int unsigned log_n;
    int unsigned rm;
    int unsigned first_word;
  } case_t;

  case_t              cases         [MAX_CASES];
  logic        [63:0] kinds         [MAX_WORDS];
  int unsigned        num_cases = 0;

  int unsigned        num_words = 0;

  task automatic load_vectors(input string prefix);
    int fd;
    int kd;
    int rc;
    string line;
    int unsigned words;
    fd = $fopen({dir, "/", prefix, "_cases.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_pol_cons: cannot open %s/%s_cases.txt", dir, prefix);
    kd = $fopen({dir, "/", prefix, "_kinds.txt"}, "r");
    if (kd == 0) $fatal(1, "tb_pol_cons: cannot open %s/%s_kinds.txt", dir, prefix);
    words = num_words;
    while ($fgets(
        line, fd
    )) begin
      int unsigned index, a, e_uci, c, a_prime, filler, k, l, n_pc, n_pc_wm, e_r, log_n, rm, t;
      if (line.len() == 0 || line.substr(0, 0) == "#") continue;
      rc = $sscanf(
          line,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          index,
          a,
          e_uci,
          c,
          a_prime,
          filler,
          k,
          l,
          n_pc,
          n_pc_wm,
          e_r,
          log_n,
          rm,
          t
      );
      if (rc != 14) $fatal(1, "tb_pol_cons: bad case line '%s'", line);
      if (num_cases >= MAX_CASES) $fatal(1, "tb_pol_cons: more than %0d cases", MAX_CASES);
      cases[num_cases] = '{a, e_uci, k, n_pc, n_pc_wm, e_r, log_n, rm, words};
      for (int w = 0; w < (1 << log_n) / POL_MASK_WORD; w++) begin
        rc = $fscanf(kd, "%h\n", kinds[words]);
        if (rc != 1) $fatal(1, "tb_pol_cons: kinds file ends in case %0d", num_cases);
        words++;
      end
      num_cases++;
    end
    $fclose(fd);
    $fclose(kd);
    num_words = words;
  endtask

  // DUT
  wz_pol_cons_req_t                 req;
  logic                             req_valid = 1'b0;
  logic                             req_ready;
  logic              [POL_BUFS-1:0] done;
  logic                             mask_rd_valid = 1'b0;
  wz_pol_mask_rd_t                  mask_rd;
  logic                             mask_valid;
  wz_pol_mask_word_t                mask;

  wz_pol_cons u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_i          (req),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .done_o         (done),
      .mask_rd_valid_i(mask_rd_valid),
      .mask_rd_i      (mask_rd),
      .mask_valid_o   (mask_valid),
      .mask_o         (mask)
  );

  // SCOREBOARD
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;
  int unsigned max_build = 0;
  int unsigned build_start        [POL_BUFS];
  bit          buf_busy           [POL_BUFS];  // masks not yet read back
  int unsigned buf_case           [POL_BUFS];
  bit          reader_busy = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // Latency of the mask port, checked on every read, and the captured words.
  // One reader runs at a time, so the captured words live here.
  logic [63:0] got[POL_MASK_WORDS];
  int unsigned rd_issue[$];
  int unsigned rd_word[$];

  always @(posedge clk) begin
    if (rst_n && mask_valid) begin
      if (rd_issue.size() == 0 || cycle - rd_issue.pop_front() != POL_MASK_RD_LAT) begin
        $display("FAIL: mask data not %0d cycles after its read", POL_MASK_RD_LAT);
        failed++;
      end
      if (rd_word.size() != 0) got[rd_word.pop_front()] = 64'(mask);
    end
    if (rst_n && mask_rd_valid) begin
      rd_issue.push_back(cycle);
      rd_word.push_back(32'(mask_rd.word));
    end
  end

  // Construction time per case
  always @(posedge clk) begin
    for (int b = 0; b < POL_BUFS; b++) begin
      if (rst_n && buf_busy[b] && done[b] && build_start[b] != 0) begin
        if (cycle - build_start[b] > max_build) max_build = cycle - build_start[b];
        build_start[b] = 0;
      end
    end
  end

  task automatic read_back(input int unsigned b);
    case_t c;
    int unsigned words;
    int unsigned order[$];
    int unsigned errors;
    c = cases[buf_case[b]];
    words = (1 << c.log_n) / POL_MASK_WORD;
    while (!done[b]) @(posedge clk);
    // random word order, random gaps
    for (int w = 0; w < words; w++) order.push_back(w);
    order.shuffle();
    foreach (order[i]) begin
      while ($urandom_range(99) < rd_gap_pct) @(negedge clk);
      @(negedge clk);
      mask_rd_valid = 1'b1;
      mask_rd.buf_idx = b[0];
      mask_rd.word = POL_MASK_IDX_W'(order[i]);
      @(negedge clk);
      mask_rd_valid = 1'b0;
    end
    repeat (POL_MASK_RD_LAT + 2) @(posedge clk);
    errors = 0;
    for (int w = 0; w < words; w++) begin
      if (got[w] !== kinds[c.first_word+w]) begin
        if (errors < 4) begin
          $display("FAIL: case %0d (A %0d E_UCI %0d N %0d rm %0d) word %0d: got %h expected %h",
                   buf_case[b], c.a, c.e_uci, 1 << c.log_n, c.rm, w, got[w], kinds[c.first_word+w]);
        end
        errors++;
      end
    end
    if (errors == 0) passed++;
    else failed++;
    buf_busy[b] = 1'b0;
  endtask

  task automatic start_reader(input int unsigned b);
    fork
      begin
        while (reader_busy) @(posedge clk);
        reader_busy = 1'b1;
        read_back(b);
        reader_busy = 1'b0;
      end
    join_none
  endtask

  // STIMULUS
  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "tb_pol_cons: +dir= missing");
    if (!$value$plusargs("req_gap=%d", req_gap_max)) req_gap_max = 40;
    if (!$value$plusargs("rd_gap=%d", rd_gap_pct)) rd_gap_pct = 30;
    load_vectors("cons");
    load_vectors("extra");
    if (num_cases == 0) $fatal(1, "tb_pol_cons: no cases");
    $display("tb_pol_cons: %0d cases", num_cases);
    buf_busy = '{default: 1'b0};
    build_start = '{default: 0};
    #100fs rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    for (int i = 0; i < num_cases; i++) begin
      int unsigned b;
      case_t c;
      b = i % POL_BUFS;
      c = cases[i];
      while (buf_busy[b]) @(posedge clk);
      repeat ($urandom_range(req_gap_max)) @(negedge clk);
      @(negedge clk);
      req.buf_idx = b[0];
      req.code = '0;
      req.code.log_n = POL_LOG_N_W'(c.log_n);
      req.code.k = POL_K_W'(c.k);
      req.code.pc = (c.n_pc != 0);
      req.code.pc_wm = c.n_pc_wm[0];
      req.code.rm = pol_rm_e'(c.rm);
      req.code.e = UCI_E_W'(c.e_r);
      req_valid = 1'b1;
      do @(posedge clk); while (!req_ready);
      build_start[b] = cycle;
      buf_case[b] = i;
      buf_busy[b] = 1'b1;
      @(negedge clk);
      req_valid = 1'b0;
      req = 'x;
      // read back in the background while the next case builds in the other buffer
      start_reader(b);
    end
    for (int b = 0; b < POL_BUFS; b++) while (buf_busy[b]) @(posedge clk);
    repeat (4) @(posedge clk);
    $display("measure: longest construction %0d cycles from request to done", max_build);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
