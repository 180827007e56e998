// Self-test of the checker used by the UCI top-level tests.
module tb_uci_bfm;

  import wz_pkg::*;
  import wz_tb_pkg::*;

  localparam addr_t DESC_BASE = 48'h0000_1400_0000;
  localparam addr_t CMPL_BASE = 48'h0000_1500_0000;
  localparam int unsigned RING_SIZE = 16;

  int passed = 0;
  int failed = 0;

  wz_uci_checker u_checker ();

  task automatic check(bit condition, string name);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // TRAFFIC OF A CORRECT DESIGN
  // Descriptor reads, one burst per segment over its LLR beats, then the payload and the
  // completion of each job, every response before the next address.
  write_log_t reads;
  write_log_t writes;
  byte_mem_t  mem;
  byte_flag_t written;
  byte_flag_t okay;

  function automatic write_rec_t record(addr_t addr, int unsigned beats, longint cycle);
    return
    '{
        addr: addr,
        beats: beats,
        bytes: 0,
        resp: RESP_OKAY,
        aw_cycle: cycle,
        b_cycle: cycle + 10
    }
    ;
  endfunction

  function automatic void store(addr_t addr, int unsigned bytes, bit error);
    for (int unsigned i = 0; i < bytes; i++) begin
      addr_t at = addr + addr_t'(i);
      mem[at] = u_checker.expected.exists(at) ? u_checker.expected[at] : 8'h00;
      written[at] = 1'b1;
      if (!error) okay[at] = 1'b1;
    end
  endfunction

  function automatic void correct_traffic();
    longint cycle = 100;
    reads.delete();
    writes.delete();
    mem.delete();
    written.delete();
    okay.delete();
    foreach (u_checker.jobs[index]) begin
      int unsigned offset = 64 * index;
      reads.push_back(record(DESC_BASE + addr_t'(offset), 4, cycle));
    end
    foreach (u_checker.jobs[index]) begin
      for (int unsigned r = 0; r < u_checker.jobs[index].segments; r++) begin
        int unsigned first = r * u_checker.jobs[index].e_r / 16;
        int unsigned last = ((r + 1) * u_checker.jobs[index].e_r - 1) / 16;
        reads.push_back(
            record(u_checker.jobs[index].llr_addr + addr_t'(16 * first), last - first + 1, cycle));
      end
      cycle += 100;
      if (u_checker.jobs[index].bytes_written > 0) begin
        writes.push_back(record(
                         u_checker.jobs[index].payload_addr,
                         (u_checker.jobs[index].bytes_written + 15) / 16,
                         cycle
                         ));
        if (u_checker.jobs[index].out_err) writes[$].resp = RESP_SLVERR;
        store(u_checker.jobs[index].payload_addr, u_checker.jobs[index].bytes_written,
              u_checker.jobs[index].out_err);
      end
      cycle += 100;
      if (u_checker.jobs[index].halted) begin
        writes.push_back(record(u_checker.entry_addr(index), 2, cycle));
        writes[$].resp = RESP_SLVERR;
        cycle += 100;
      end
      writes.push_back(record(u_checker.entry_addr(index), 2, cycle));
      store(u_checker.entry_addr(index), 32, 0);
      cycle += 100;
    end
  endfunction

  function automatic int total_errors(const ref write_log_t read_log,
                                      const ref write_log_t write_log, const ref byte_mem_t memory,
                                      const ref byte_flag_t flags);
    return u_checker.check_reads(read_log) + u_checker.check_order(write_log) +
        u_checker.check_write_order(write_log) + u_checker.check_memory(memory, flags, okay);
  endfunction

  function automatic int first_accepted_two_segments();
    foreach (u_checker.jobs[index])
    if (u_checker.jobs[index].segments == 2 && u_checker.jobs[index].e_r % 16 != 0) return index;
    return -1;
  endfunction

  // CASES
  task automatic run_cases(string dir, string name);
    write_log_t log;
    byte_mem_t memory;
    byte_flag_t flags;
    int index;
    int rejected = -1;
    int shared;
    addr_t addr;
    check(u_checker.load(dir, DESC_BASE, CMPL_BASE, RING_SIZE) > 0, {name, ": vectors load"});
    correct_traffic();
    check(total_errors(reads, writes, mem, written) == 0, {name, ": correct traffic passes"});
    foreach (u_checker.jobs[i]) if (!u_checker.accepted(i) && rejected < 0) rejected = i;
    index = u_checker.jobs.size() - 1;
    while (!u_checker.accepted(index)) index--;

    // Payload and record contents
    memory = mem;
    addr   = u_checker.jobs[index].payload_addr + addr_t'(u_checker.jobs[index].bytes_written) - 1;
    memory[addr] ^= 8'h01;
    check(u_checker.check_memory(memory, written, written) > 0, {name, ": last payload bit flipped"
          });
    memory = mem;
    memory[u_checker.entry_addr(index)+12] ^= 8'h10;
    check(u_checker.check_memory(memory, written, written) > 0, {name, ": metric bit flipped"});
    memory = mem;
    memory[u_checker.entry_addr(index)+31] ^= 8'h80;
    check(u_checker.check_memory(memory, written, written) > 0, {name, ": cookie bit flipped"});
    memory = mem;
    flags  = written;
    addr   = u_checker.jobs[index].payload_addr + addr_t'(u_checker.jobs[index].bytes_written);
    if (addr < u_checker.payload_limit(index)) begin
      memory[addr] = 8'h00;
      flags[addr]  = 1'b1;
      check(u_checker.check_memory(memory, flags, flags) > 0, {name, ": byte past ceil(W/8)"});
    end
    flags = written;
    flags.delete(u_checker.entry_addr(index) + 8);
    check(u_checker.check_memory(mem, flags, flags) > 0, {name, ": completion byte not written"});

    // Completion order
    log = writes;
    for (int i = 0; i < log.size(); i++) begin
      if (log[i].addr == u_checker.entry_addr(0)) log[i].addr = u_checker.entry_addr(1);
      else if (log[i].addr == u_checker.entry_addr(1)) log[i].addr = u_checker.entry_addr(0);
    end
    check(u_checker.check_order(log) > 0, {name, ": completions 0 and 1 swapped"});
    log = writes;
    log.push_back(record(u_checker.entry_addr(index), 2, 100000));
    check(u_checker.check_order(log) > 0, {name, ": completion written twice"});
    log = writes;
    log.push_back(record(CMPL_BASE + addr_t'(32 * u_checker.jobs.size()), 2, 100000));
    check(u_checker.check_order(log) > 0, {name, ": completion beyond the job count"});
    log = writes;
    foreach (log[i]) if (log[i].addr == u_checker.entry_addr(index)) log.delete(i);
    check(u_checker.check_order(log) > 0, {name, ": last completion missing"});
    log = writes;
    foreach (log[i]) if (log[i].addr == u_checker.entry_addr(index)) log[i].resp = RESP_SLVERR;
    check(u_checker.check_order(log) > 0, {name, ": completion answered with SLVERR"});

    // Payload response after the completion address
    log = writes;
    foreach (log[i])
      if (log[i].addr == u_checker.jobs[index].payload_addr) log[i].b_cycle = log[i].aw_cycle + 150;
    check(u_checker.check_write_order(log) > 0, {name, ": payload response after the completion"});

    // Reads
    log = reads;
    log.push_back(record(DESC_BASE + addr_t'(64 * index + 16), 1, 100000));
    check(u_checker.check_reads(log) > 0, {name, ": descriptor beat read twice"});
    log = reads;
    foreach (log[i]) if (log[i].addr == u_checker.jobs[index].llr_addr) log[i].beats--;
    check(u_checker.check_reads(log) > 0, {name, ": last LLR beat of a segment not read"});
    log = reads;
    log.push_back(record(u_checker.llr_limit(index) - 16, 1, 100000));
    check(u_checker.check_reads(log) > 0, {name, ": LLR beat read again"});
    if (rejected >= 0) begin
      log = reads;
      log.push_back(record(u_checker.jobs[rejected].llr_addr, 1, 100000));
      check(u_checker.check_reads(log) > 0, {name, ": LLR read of a rejected job"});
    end
    shared = first_accepted_two_segments();
    if (shared >= 0) begin
      int unsigned beat = u_checker.jobs[shared].e_r / 16;
      log = reads;
      foreach (log[i])
      if (log[i].addr == u_checker.jobs[shared].llr_addr + addr_t'(16 * beat)) begin
        log[i].addr += 16;
        log[i].beats--;
      end
      check(u_checker.check_reads(log) > 0, {name, ": shared beat read once"});
    end
    $display("%s: %0d jobs, rejected job %0d, shared-beat job %0d", name, u_checker.jobs.size(),
             rejected, shared);
  endtask

  // Jobs ended by an LLR read error, with payload write errors and a failed completion write
  task automatic run_error_cases(string dir);
    write_log_t log;
    int stopped = -1;
    int halted = -1;
    check(u_checker.load(dir, DESC_BASE, CMPL_BASE, RING_SIZE) > 0, "errors: vectors load");
    correct_traffic();
    check(total_errors(reads, writes, mem, written) == 0, "errors: correct traffic passes");
    foreach (u_checker.jobs[i]) begin
      if (u_checker.jobs[i].stopped && u_checker.jobs[i].segments == 0 &&
          u_checker.jobs[i].c == 2 && stopped < 0)
        stopped = i;
      if (u_checker.jobs[i].halted && halted < 0) halted = i;
    end
    check(stopped >= 0, "errors: a two-segment job stopped in segment 0");
    if (stopped >= 0) begin
      log = reads;
      log.push_back(record(u_checker.llr_limit(stopped) - 16, 1, 100000));
      check(u_checker.check_reads(log) > 0, "errors: segment after the failed one read");
      log = reads;
      log.push_back(record(u_checker.jobs[stopped].llr_addr, 1, 100000));
      check(u_checker.check_reads(log) == 0, "errors: failed segment read in part");
    end
    check(halted >= 0, "errors: a halted completion");
    if (halted >= 0) begin
      log = writes;
      foreach (log[i])
      if (log[i].resp != RESP_OKAY && log[i].addr == u_checker.entry_addr(halted)) log.delete(i);
      check(u_checker.check_order(log) > 0, "errors: halted completion without its failed write");
      log = writes;
      foreach (log[i]) if (log[i].addr == u_checker.entry_addr(halted)) log[i].resp = RESP_SLVERR;
      check(u_checker.check_order(log) > 0, "errors: halted completion never written with OKAY");
    end
  endtask

  initial begin
    string reuse_dir;
    string segments_dir;
    string errors_dir;
    bit given;
    given = $value$plusargs("reuse_dir=%s", reuse_dir);
    given &= $value$plusargs("segments_dir=%s", segments_dir);
    given &= $value$plusargs("errors_dir=%s", errors_dir);
    if (!given) begin
      $display("FAIL +reuse_dir=, +segments_dir= and +errors_dir= are required");
      $finish;
    end
    run_cases(reuse_dir, "buffer reuse");
    run_cases(segments_dir, "segments");
    run_error_cases(errors_dir);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
