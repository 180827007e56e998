// Self-test of the memory model features and the checker used by the downlink top-level tests.
module tb_dl_bfm;
  timeprecision 100fs;  // room for the reset edge before the first clock edge at 1 ps

  import wz_pkg::*;
  import wz_tb_pkg::*;

  localparam addr_t PAYLOAD = 48'h0000_5000_0100;
  localparam addr_t CODED = 48'h0000_6000_0000;

  logic         clk = 1'b0;
  logic         rst_n = 1'b1;  // the asynchronous resets need a falling edge
  axi_sys_req_t req;
  axi_sys_rsp_t rsp;
  int           passed = 0;
  int           failed = 0;
  string        vector_dir;
  string        loopback_dir;

  always #1 clk = ~clk;

  wz_axi_mem #(
      .NAME     ("sys"),
      .DATA_W   (SYS_DATA_W),
      .ID_W     (SYS_ID_W),
      .axi_req_t(axi_sys_req_t),
      .axi_rsp_t(axi_sys_rsp_t)
  ) u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(req),
      .rsp_o(rsp)
  );

  wz_dl_checker u_checker ();

  task automatic check(bit condition, string name);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // BUS DRIVERS
  task automatic read_burst(input addr_t addr, input int unsigned beats,
                            input logic [SYS_ID_W-1:0] id, input int unsigned limit,
                            output logic [1:0] resp[$], output logic [SYS_DATA_W-1:0] data[$]);
    int unsigned waited = 0;
    resp.delete();
    data.delete();
    @(negedge clk);
    req.ar       = '0;
    req.ar.id    = id;
    req.ar.addr  = addr;
    req.ar.len   = 8'(beats - 1);
    req.ar.size  = 3'd4;
    req.ar.burst = BURST_INCR;
    req.ar_valid = 1'b1;
    req.r_ready  = 1'b1;
    do @(posedge clk); while (!rsp.ar_ready);
    @(negedge clk);
    req.ar_valid = 1'b0;
    while (resp.size() < beats && waited < limit) begin
      @(negedge clk);
      waited++;
      if (rsp.r_valid) begin
        resp.push_back(rsp.r.resp);
        data.push_back(rsp.r.data);
      end
    end
    @(posedge clk);
    @(negedge clk);
  endtask

  task automatic write_beat(input addr_t addr, input logic [SYS_ID_W-1:0] id);
    @(negedge clk);
    req.aw       = '0;
    req.aw.id    = id;
    req.aw.addr  = addr;
    req.aw.size  = 3'd4;
    req.aw.burst = BURST_INCR;
    req.aw_valid = 1'b1;
    req.w.data   = '1;
    req.w.strb   = '1;
    req.w.last   = 1'b1;
    req.w_valid  = 1'b1;
    req.b_ready  = 1'b1;
    fork
      begin
        do @(posedge clk); while (!rsp.aw_ready);
        @(negedge clk) req.aw_valid = 1'b0;
      end
      begin
        do @(posedge clk); while (!rsp.w_ready);
        @(negedge clk) req.w_valid = 1'b0;
      end
    join
    do @(posedge clk); while (!rsp.b_valid);
  endtask

  // MEMORY MODEL
  task automatic test_memory();
    logic [1:0] resp[$];
    logic [SYS_DATA_W-1:0] data[$];
    int errors;
    for (int i = 0; i < 64; i++) u_mem.mem[PAYLOAD+addr_t'(i)] = 8'(i + 3);
    u_mem.configure(2, 6, 100);
    u_mem.id_map.push_back('{base: PAYLOAD, limit: PAYLOAD + 64, read_id: 3, write_id: 3});
    u_mem.id_map.push_back('{base: CODED, limit: CODED + 64, read_id: 4, write_id: 4});

    // One failed beat inside an OKAY burst, taken once
    u_mem.beat_faults.push_back(PAYLOAD + 40);
    read_burst(PAYLOAD, 4, 3, 200, resp, data);
    check(
        resp.size() == 4 && resp[0] == RESP_OKAY && resp[1] == RESP_OKAY &&
              resp[2] == RESP_SLVERR && resp[3] == RESP_OKAY,
        "single beat fault");
    check(data.size() == 4 && data[0][7:0] == 8'd3 && data[1][7:0] == 8'd19, "read data");
    read_burst(PAYLOAD, 4, 3, 200, resp, data);
    check(resp.size() == 4 && resp[2] == RESP_OKAY, "beat fault taken once");

    // Read hold after two beats of the range, released by the testbench
    u_mem.read_holds.push_back('{base: PAYLOAD, limit: PAYLOAD + 64, beats: 2, returned: 0,
                               armed: 1});
    read_burst(PAYLOAD, 4, 3, 100, resp, data);
    check(resp.size() == 2, $sformatf("read hold stops after two beats, got %0d", resp.size()));
    u_mem.read_holds[0].armed = 0;
    while (resp.size() < 4) begin
      @(negedge clk);
      if (rsp.r_valid) resp.push_back(rsp.r.resp);
    end
    @(posedge clk);
    @(negedge clk);
    check(u_mem.read_holds[0].returned == 4, "released hold returns the rest");

    // Expected IDs by range
    errors = u_mem.errors;
    read_burst(PAYLOAD, 1, 2, 200, resp, data);
    check(u_mem.errors == errors + 1, "wrong read ID flagged");
    write_beat(CODED, 4);
    check(u_mem.errors == errors + 1, "right write ID accepted");
    write_beat(CODED, 1);
    check(u_mem.errors == errors + 2, "wrong write ID flagged");
    write_beat(CODED + 4096, 1);
    check(u_mem.errors == errors + 2, "default write ID outside the map");
  endtask

  // DOWNLINK CHECKER
  // Job 2 of the dl_abort vectors is a window job whose completion gives BLOCKS_WRITTEN.
  task automatic test_checker();
    byte_mem_t mem;
    byte_flag_t written;
    write_log_t log;
    int window = -1;
    int unsigned bits;
    int unsigned bytes;
    int unsigned middle;
    int unsigned tail;
    addr_t entry;
    addr_t out;
    check(u_checker.load(vector_dir, 48'h1200_0000, 48'h1300_0000, 8) == 4, "load dl_jobs.txt");
    foreach (u_checker.jobs[index]) if (u_checker.jobs[index].window && index > 0) window = index;
    check(window == 2, "window job found");
    if (window != 2) return;
    out = u_checker.jobs[window].out_addr;
    entry = 48'h1300_0000 + 32 * 2;
    bits = u_checker.block_end[window*256+1];
    bytes = (bits + 7) / 8;
    middle = bytes / 2;
    tail = bytes - 1;
    mem[entry+4] = 8'd2;
    mem[entry+2] = 8'h20;
    mem[48'h1300_0002] = 8'h20;
    for (int unsigned offset = 0; offset < bytes; offset++) begin
      mem[out+addr_t'(offset)] = u_checker.coded[out+addr_t'(offset)];
      written[out+addr_t'(offset)] = 1'b1;
    end
    if (bits % 8 != 0) mem[out+addr_t'(tail)] &= 8'hFF << (8 - bits % 8);
    check(u_checker.check_windows(mem, written) == 0, "model prefix passes");
    check(u_checker.total_blocks(mem) == 0 + 1 + 2 + 1, "block count");

    mem[out+addr_t'(bytes)] = 8'h00;
    written[out+addr_t'(bytes)] = 1'b1;
    check(u_checker.check_windows(mem, written) == 1, "byte past the prefix flagged");
    written.delete(out + addr_t'(bytes));

    mem[out+addr_t'(middle)] ^= 8'h10;
    check(u_checker.check_windows(mem, written) == 1, "flipped coded bit flagged");
    mem[out+addr_t'(middle)] ^= 8'h10;

    mem[entry+4] = 8'(u_checker.jobs[window].blocks_hi + 1);
    check(u_checker.check_windows(mem, written) == 1, "BLOCKS_WRITTEN outside the window flagged");
    mem[entry+4] = 8'd2;

    mem[entry+2] = 8'h23;
    check(u_checker.check_windows(mem, written) == 1, "status outside the outcomes flagged");
    check(u_checker.recorded_status(mem, window) == 8'h23, "status taken from the record");
    mem[entry+2] = 8'h20;

    // Payload beats of every job, then one job held to no read
    foreach (u_checker.jobs[index])
      log.push_back('{addr: 48'h1200_0000 + addr_t'(64 * index), beats: 4, bytes: 0,
                    resp: RESP_OKAY, aw_cycle: 0, b_cycle: 0});
    foreach (u_checker.jobs[index])
      log.push_back('{addr: u_checker.jobs[index].payload_addr,
                    beats: u_checker.jobs[index].payload_beats, bytes: 0, resp: RESP_OKAY,
                    aw_cycle: 0, b_cycle: 0});
    check(u_checker.check_reads(log) == 0, "payload reads inside the limits");
    u_checker.jobs[1].read_limit = 0;
    check(u_checker.check_reads(log) == 1, "payload read of a job with no reads allowed flagged");
    u_checker.jobs[1].read_limit = u_checker.jobs[1].payload_beats;
    log.delete();

    for (int i = 0; i < 4; i++)
      log.push_back('{addr: 48'h1300_0000 + addr_t'(32 * i), beats: 2, bytes: 32,
                    resp: RESP_OKAY, aw_cycle: 0, b_cycle: 0});
    check(u_checker.check_completions(log) == 0, "completions in order");
    log[1].addr = 48'h1300_0000 + 32 * 2;
    log[2].addr = 48'h1300_0000 + 32 * 1;
    check(u_checker.check_completions(log) != 0, "completions out of order flagged");
  endtask

  // LOOPBACK BEATS
  // The beats built from the model's coded bits of the dl_loopback vectors must equal the
  // model's own uplink stream, apart from the lanes past G on the last beat.
  task automatic test_loopback();
    byte_mem_t mem;
    beat_rec_t beats[$];
    beat_rec_t expected[$];
    int fd;
    string line;
    beat_rec_t beat;
    int unsigned mismatches = 0;
    addr_t desc = 48'h1000_0000;
    int unsigned g;
    check(load_bytes_file({loopback_dir, "/mem_init.txt"}, mem) > 0, "loopback mem_init.txt");
    check(load_bytes_file({loopback_dir, "/expect.txt"}, mem) > 0, "loopback expect.txt");
    check(u_checker.load(loopback_dir, 48'h1200_0000, 48'h1300_0000, 8) == 2, "loopback jobs");
    fd = $fopen({loopback_dir, "/stream.txt"}, "r");
    check(fd != 0, "loopback stream.txt");
    if (fd == 0) return;
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%h %h %h", beat.tuser, beat.tlast, beat.tdata) == 3)
        expected.push_back(beat);
    end
    $fclose(fd);
    g = {mem[desc+15], mem[desc+14], mem[desc+13], mem[desc+12]};
    u_checker.loopback_beats(mem, u_checker.jobs[0].out_addr, g, 31'({
                             mem[desc+23], mem[desc+22], mem[desc+21], mem[desc+20]}), 8'd16, {
                             mem[desc+1], mem[desc]}, beats);
    check(beats.size() == (g + BEAT_LLRS - 1) / BEAT_LLRS, "loopback beat count");
    foreach (beats[n]) begin
      logic [BEAT_W-1:0] lanes = '1;
      if (n == beats.size() - 1 && g % BEAT_LLRS != 0)
        lanes = (BEAT_W'(1) << (8 * (g % BEAT_LLRS))) - 1;
      if (n >= expected.size() || beats[n].tuser != expected[n].tuser ||
          beats[n].tlast != expected[n].tlast ||
          ((beats[n].tdata ^ expected[n].tdata) & lanes) != '0)
        mismatches++;
    end
    check(mismatches == 0, $sformatf("loopback beats, %0d differ", mismatches));
  endtask

  initial begin
    req = '0;
    if (!$value$plusargs("dir=%s", vector_dir)) $fatal(1, "no +dir= given");
    if (!$value$plusargs("loopback_dir=%s", loopback_dir)) $fatal(1, "no +loopback_dir= given");
    #100fs rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    test_memory();
    test_checker();
    test_loopback();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "self-test failed");
    $finish;
  end

endmodule
