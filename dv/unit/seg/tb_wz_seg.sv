// Testbench of the segmentation engine against generated expected values.
module tb_wz_seg;
  import wz_pkg::*;

  localparam int unsigned NUM_IN = 10;
  localparam int unsigned NUM_OUT = 19 + 4 * ROW_STREAMS;
  localparam int unsigned NUM_FIELDS = NUM_IN + NUM_OUT;
  localparam int unsigned MAX_CASES = 2000;
  localparam int unsigned LATENCY_BOUND = 361;  // request accepted to response valid
  localparam longint unsigned WATCHDOG = 2_000_000;

  typedef longint unsigned field_t;
  typedef field_t case_t[NUM_FIELDS];

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge

  wz_seg_req_t req;
  logic req_valid;
  logic req_ready;
  wz_seg_rsp_t rsp;
  logic rsp_valid;
  logic rsp_ready;

  wz_seg #(
      .req_t(wz_seg_req_t),
      .rsp_t(wz_seg_rsp_t)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (req),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .rsp_o      (rsp),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(rsp_ready)
  );

  always #1ns clk = ~clk;

  case_t cases[MAX_CASES];
  int unsigned num_cases;
  int unsigned passed;
  int unsigned failed;
  int unsigned reported;
  int unsigned mismatches;
  longint unsigned cycle;
  longint unsigned accept_cycle;
  longint unsigned worst_latency;

  longint unsigned best_latency;
  logic rsp_valid_q;

  // LATENCY, from the accepting edge to the first edge with the response valid
  always @(posedge clk) begin
    cycle <= cycle + 1;
    rsp_valid_q <= rsp_valid;
    if (req_valid && req_ready) accept_cycle <= cycle;
    if (rsp_valid && !rsp_valid_q) begin
      if (cycle - accept_cycle > worst_latency) worst_latency = cycle - accept_cycle;
      if (cycle - accept_cycle < best_latency) best_latency = cycle - accept_cycle;
    end
  end

  // WATCHDOG
  initial begin
    cycle = 0;
    wait (cycle == WATCHDOG);
    $display("watchdog: no progress after %0d cycles", WATCHDOG);
    $display("%0d passed, %0d failed", passed, failed + num_cases - passed - failed);
    $finish;
  end

  // CASE FILE
  task automatic load_cases(string path);
    int fd;
    int status;
    field_t value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("cannot open %s", path);
      $display("0 passed, 1 failed");
      $finish;
    end
    num_cases = 0;
    forever begin
      status = $fscanf(fd, "%d", value);
      if (status != 1) break;
      cases[num_cases][0] = value;
      for (int unsigned f = 1; f < NUM_FIELDS; f++) begin
        status = $fscanf(fd, "%d", value);
        if (status != 1) begin
          $display("case %0d is short", num_cases);
          $display("0 passed, 1 failed");
          $finish;
        end
        cases[num_cases][f] = value;
      end
      num_cases++;
    end
    $fclose(fd);
  endtask

  // DRIVER
  // Inputs change and handshakes are judged at the falling edge, away from the DUT's own updates.
  task automatic drive(input case_t tc);
    repeat ($urandom_range(0, 3)) @(negedge clk);
    @(negedge clk);
    req.slot = SLOT_W'(tc[0]);
    req.bg2 = tc[1][0];
    req.crc_type = crc_type_e'(tc[2][1:0]);
    req.tbs = TBS_W'(tc[3]);
    req.g = G_W'(tc[4]);
    req.qm = QM_W'(tc[5]);
    req.layers = LAYERS_W'(tc[6]);
    req.rv = tc[7][1:0];
    req.lbrm = tc[8][0];
    req.n_ref = 32'(tc[9]);
    req_valid = 1'b1;
    while (!req_ready) @(negedge clk);
    @(negedge clk);
    req_valid = 1'b0;
    req = wz_seg_req_t'({$urandom(), $urandom(), $urandom()});
  endtask

  // CHECKER
  task automatic expect_field(int unsigned index, string name, field_t got, field_t want);
    if (got != want) begin
      if (reported < 20) begin
        $display("case %0d: %s is %0d, expected %0d", index, name, got, want);
        reported++;
      end
      mismatches++;
    end
  endtask

  task automatic check(int unsigned index, input case_t tc);
    int unsigned qm;
    mismatches = 0;
    qm = int'(tc[5]);
    expect_field(index, "slot", rsp.slot, tc[0]);
    expect_field(index, "seg_ok", rsp.seg_ok, tc[10]);
    expect_field(index, "c", rsp.c, tc[11]);
    expect_field(index, "b_bits", rsp.b_bits, tc[12]);
    expect_field(index, "kp", rsp.kp, tc[13]);
    expect_field(index, "k", rsp.k, tc[14]);
    expect_field(index, "kb", rsp.kb, tc[15]);
    expect_field(index, "zc", rsp.zc, tc[16]);
    expect_field(index, "ils", rsp.ils, tc[17]);
    expect_field(index, "f", rsp.f, tc[18]);
    expect_field(index, "l_cb", rsp.l_cb, tc[19]);
    expect_field(index, "n", rsp.n, tc[20]);
    expect_field(index, "ncb", rsp.ncb, tc[21]);
    expect_field(index, "k0", rsp.k0, tc[22]);
    expect_field(index, "e0", rsp.e0, tc[23]);
    expect_field(index, "e1", rsp.e1, tc[24]);
    expect_field(index, "n_e0", rsp.n_e0, tc[25]);
    expect_field(index, "seg_align_ok", rsp.seg_align_ok, tc[26]);
    expect_field(index, "fill_pos.col", rsp.fill_pos.col, tc[27]);
    expect_field(index, "fill_pos.lane", rsp.fill_pos.lane, tc[28]);
    for (int unsigned esel = 0; esel < 2; esel++) begin
      for (int unsigned row = 0; row < qm; row++) begin
        expect_field(index, $sformatf("row_start[%0d][%0d].col", esel, row),
                     rsp.row_start[esel][row].col, tc[29+(esel*ROW_STREAMS+row)*2]);
        expect_field(index, $sformatf("row_start[%0d][%0d].lane", esel, row),
                     rsp.row_start[esel][row].lane, tc[30+(esel*ROW_STREAMS+row)*2]);
      end
    end
    if (mismatches == 0) passed++;
    else failed++;
  endtask

  // RESET AND RUN
  string path;

  initial begin
    req = '0;
    req_valid = 1'b0;
    rsp_ready = 1'b0;
    passed = 0;
    failed = 0;
    reported = 0;
    worst_latency = 0;
    best_latency = '1;
    rsp_valid_q = 1'b0;
    if (!$value$plusargs("cases=%s", path)) path = "cases.txt";
    load_cases(path);
    if (num_cases == 0) begin
      $display("no cases in %s", path);
      $display("0 passed, 1 failed");
      $finish;
    end

    #100ps rst_n = 1'b0;
    repeat (5) @(posedge clk);
    if (req_ready || rsp_valid) begin
      $display("ready or valid high during reset");
      failed++;
    end
    rst_n <= 1'b1;

    fork
      begin
        for (int unsigned i = 0; i < num_cases; i++) drive(cases[i]);
      end
      begin
        for (int unsigned i = 0; i < num_cases; i++) begin
          do begin
            @(negedge clk);
            rsp_ready = ($urandom_range(0, 3) != 0);
          end while (!(rsp_valid && rsp_ready));
          check(i, cases[i]);
        end
      end
    join

    $display("latency %0d to %0d cycles over %0d cases", best_latency, worst_latency, num_cases);
    if (worst_latency > LATENCY_BOUND) begin
      $display("latency above the bound of %0d cycles", LATENCY_BOUND);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
