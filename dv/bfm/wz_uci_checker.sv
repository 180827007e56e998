// End-of-run checks of the UCI rings, LLR reads, payloads and completions.
module wz_uci_checker
  import wz_pkg::*;
  import wz_tb_pkg::*;
#(
    parameter int unsigned REPORT_LIMIT = 10  // mismatches printed in full
) ();

  localparam int unsigned UCI_DESC_BYTES = 64;
  localparam int unsigned UCI_CMPL_BYTES = 32;
  localparam int unsigned CMPL_WORDS = UCI_CMPL_BYTES / 4;

  typedef struct {
    logic [15:0] tag;
    logic [7:0]  status;
    int unsigned c;
    int unsigned segments;       // segments whose LLRs are read
    int unsigned e_r;
    int unsigned e_uci;
    addr_t       llr_addr;
    addr_t       payload_addr;
    int unsigned payload_bytes;  // ceil(A/8) of an accepted job, 0 otherwise
    int unsigned bytes_written;  // ceil(W/8)
    bit          stopped;        // an LLR read error ends the job in segment `segments`
    bit          out_err;        // a payload write is answered with an error
    bit          halted;         // the first completion write is answered with an error
  } uci_job_t;

  uci_job_t jobs[$];
  byte_mem_t expected;  // completion records and payload bytes
  addr_t desc_base;
  addr_t cmpl_base;
  int unsigned ring_size;

  // LOADING
  function automatic int load(input string dir, input addr_t uci_desc_base,
                              input addr_t uci_cmpl_base, input int unsigned size);
    int fd;
    string line;
    uci_job_t job;
    int unsigned index;
    int unsigned stopped;
    int unsigned out_err;
    int unsigned halted;
    jobs.delete();
    expected.delete();
    desc_base = uci_desc_base;
    cmpl_base = uci_cmpl_base;
    ring_size = size;
    fd = $fopen({dir, "/uci_jobs.txt"}, "r");
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (skip_line(line)) continue;
      if ($sscanf(
              line,
              "job %d %h %h %d %d %d %d %h %h %d %d %d %d %d",
              index,
              job.tag,
              job.status,
              job.c,
              job.segments,
              job.e_r,
              job.e_uci,
              job.llr_addr,
              job.payload_addr,
              job.payload_bytes,
              job.bytes_written,
              stopped,
              out_err,
              halted
          ) == 14 && index == jobs.size()) begin
        job.stopped = stopped != 0;
        job.out_err = out_err != 0;
        job.halted  = halted != 0;
        jobs.push_back(job);
        continue;
      end
      $display("ERROR uci checker: malformed line '%s' in uci_jobs.txt", line);
      $fclose(fd);
      return -1;
    end
    $fclose(fd);
    if (load_bytes_file({dir, "/uci_expect.txt"}, expected) < 0) return -1;
    return jobs.size();
  endfunction

  // RANGES
  function automatic addr_t round_beats(addr_t base, int unsigned bytes);
    int unsigned span = (bytes + SYS_STRB_W - 1) / SYS_STRB_W * SYS_STRB_W;
    return base + addr_t'(span);
  endfunction

  function automatic addr_t llr_limit(int index);
    return round_beats(jobs[index].llr_addr, jobs[index].e_uci);
  endfunction

  function automatic addr_t payload_limit(int index);
    return round_beats(jobs[index].payload_addr, jobs[index].payload_bytes);
  endfunction

  function automatic addr_t entry_addr(int index);
    int unsigned offset = UCI_CMPL_BYTES * (index % ring_size);
    return cmpl_base + addr_t'(offset);
  endfunction

  function automatic bit in_ring(addr_t addr, addr_t base, int unsigned entry_bytes);
    return addr >= base && addr < base + addr_t'(entry_bytes * ring_size);
  endfunction

  function automatic int llr_job(addr_t addr);
    foreach (jobs[index]) if (addr >= jobs[index].llr_addr && addr < llr_limit(index)) return index;
    return -1;
  endfunction

  function automatic int payload_job(addr_t addr);
    foreach (jobs[index])
    if (addr >= jobs[index].payload_addr && addr < payload_limit(index)) return index;
    return -1;
  endfunction

  function automatic bit is_uci_read(addr_t addr);
    return in_ring(addr, desc_base, UCI_DESC_BYTES) || llr_job(addr) >= 0;
  endfunction

  function automatic bit accepted(int index);
    return jobs[index].payload_bytes > 0;
  endfunction

  // Reads per LLR beat that the segments read imply: a beat shared by two segments is
  // read once for each. The segment that meets an LLR read error may be read in part.
  function automatic bit beat_in_segment(int index, int unsigned offset, int unsigned r);
    int unsigned first = r * jobs[index].e_r;
    int unsigned last = first + jobs[index].e_r - 1;
    return offset + SYS_STRB_W - 1 >= first && offset <= last;
  endfunction

  function automatic int unsigned beat_wanted(int index, int unsigned offset);
    int unsigned count = 0;
    for (int unsigned r = 0; r < jobs[index].segments; r++)
    if (beat_in_segment(index, offset, r)) count++;
    return count;
  endfunction

  function automatic int unsigned beat_allowed(int index, int unsigned offset);
    int unsigned count = beat_wanted(index, offset);
    if (jobs[index].stopped && beat_in_segment(index, offset, jobs[index].segments)) count++;
    return count;
  endfunction

  function automatic int unsigned llr_beats(int index);
    int unsigned total = 0;
    for (int unsigned offset = 0; offset < jobs[index].e_uci; offset += SYS_STRB_W)
    total += beat_wanted(index, offset);
    return total;
  endfunction

  // DESCRIPTOR AND LLR READS
  function automatic int check_reads(const ref write_log_t log);
    int errors = 0;
    int unsigned beats_read = 0;
    int unsigned desc_bytes[];
    int unsigned beat_reads[addr_t];
    desc_bytes = new[ring_size];
    foreach (log[i]) begin
      for (int unsigned beat = 0; beat < log[i].beats; beat++) begin
        addr_t addr;
        addr = log[i].addr + addr_t'(SYS_STRB_W * beat);
        if (in_ring(addr, desc_base, UCI_DESC_BYTES)) begin
          int unsigned entry = int'(addr - desc_base) / UCI_DESC_BYTES;
          desc_bytes[entry] += SYS_STRB_W;
        end
        if (llr_job(addr) >= 0)
          beat_reads[addr] = beat_reads.exists(addr) ? beat_reads[addr] + 1 : 1;
      end
    end
    for (int unsigned entry = 0; entry < ring_size; entry++) begin
      int unsigned wanted = entry < jobs.size() ? UCI_DESC_BYTES : 0;
      if (desc_bytes[entry] != wanted) begin
        $display("ERROR uci checker: descriptor %0d read as %0d bytes, expected %0d", entry,
                 desc_bytes[entry], wanted);
        errors++;
      end
    end
    foreach (jobs[index]) begin
      for (
          addr_t addr = jobs[index].llr_addr; addr < llr_limit(index); addr += addr_t'(SYS_STRB_W)
      ) begin
        int unsigned offset;
        int unsigned count;
        int unsigned wanted;
        offset = int'(addr - jobs[index].llr_addr);
        count  = beat_reads.exists(addr) ? beat_reads[addr] : 0;
        wanted = beat_wanted(index, offset);
        beats_read += count;
        if (count < wanted || count > beat_allowed(index, offset)) begin
          if (errors < REPORT_LIMIT)
            $display(
                "ERROR uci checker: job %0d LLR beat at offset %0d read %0d times, expected %0d to %0d",
                index,
                offset,
                count,
                wanted,
                beat_allowed(
                    index, offset
                )
            );
          errors++;
        end
      end
    end
    $display("cover: uci checker counted %0d LLR beat reads", beats_read);
    return errors;
  endfunction

  // COMPLETION ORDER
  // Taken from the write log in response order. Every entry up to the job count is filled
  // once with OKAY, in index order, and no other entry is written.
  function automatic int check_order(const ref write_log_t log);
    int errors = 0;
    int unsigned okay_bytes[];
    int unsigned failed[];
    int unsigned order[$];
    addr_t ring_limit = cmpl_base + addr_t'(UCI_CMPL_BYTES * ring_size);
    okay_bytes = new[ring_size];
    failed = new[ring_size];
    foreach (log[i]) begin
      addr_t first = log[i].addr;
      addr_t last = first + addr_t'(log[i].beats * SYS_STRB_W) - 1;
      if (last < cmpl_base || first >= ring_limit) continue;
      if (first < cmpl_base || last >= ring_limit) begin
        $display("ERROR uci checker: write at 0x%012h straddles the completion ring", first);
        errors++;
        continue;
      end
      if (log[i].resp != RESP_OKAY) begin
        int unsigned entry = int'(first - cmpl_base) / UCI_CMPL_BYTES;
        if (entry < jobs.size() && jobs[entry].halted && failed[entry] == 0 && okay_bytes[entry] == 0)
        begin
          failed[entry]++;
          continue;
        end
        $display("ERROR uci checker: completion write at 0x%012h answered with %0d", first,
                 log[i].resp);
        errors++;
        continue;
      end
      ring_tally(first, last, cmpl_base, UCI_CMPL_BYTES, okay_bytes, order);
    end
    errors += ring_order_errors("uci checker", jobs.size(), UCI_CMPL_BYTES, okay_bytes, order);
    for (int unsigned entry = 0; entry < ring_size; entry++) begin
      if (entry < jobs.size() && jobs[entry].halted && failed[entry] == 0) begin
        $display("ERROR uci checker: completion entry %0d has no failed write", entry);
        errors++;
      end
    end
    return errors;
  endfunction

  // A job's completion address comes after the response of every payload write of the job.
  function automatic int check_write_order(const ref write_log_t log);
    int errors = 0;
    foreach (jobs[index]) begin
      longint completion = -1;
      addr_t  entry = entry_addr(index);
      foreach (log[i]) begin
        if (log[i].addr == entry && (completion < 0 || log[i].aw_cycle < completion))
          completion = log[i].aw_cycle;
      end
      if (completion < 0) continue;
      foreach (log[i]) begin
        addr_t last = log[i].addr + addr_t'(log[i].beats * SYS_STRB_W);
        if (!(log[i].addr < payload_limit(index) && jobs[index].payload_addr < last)) continue;
        if (log[i].b_cycle >= completion) begin
          $display(
              "ERROR uci checker: job %0d payload write at 0x%012h answered in cycle %0d, completion issued in cycle %0d",
              index, log[i].addr, log[i].b_cycle, completion);
          errors++;
        end
      end
    end
    return errors;
  endfunction

  // RECORDS AND PAYLOADS
  function automatic logic [31:0] word_at(const ref byte_mem_t mem, input addr_t addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++)
    value[8*i+:8] = mem.exists(addr + addr_t'(i)) ? mem[addr+addr_t'(i)] : 8'h00;
    return value;
  endfunction

  function automatic int check_memory(const ref byte_mem_t mem, const ref byte_flag_t written,
                                      const ref byte_flag_t okay);
    int errors = 0;
    int unsigned payload_bytes = 0;
    foreach (jobs[index]) begin
      addr_t entry = entry_addr(index);
      for (int unsigned w = 0; w < CMPL_WORDS; w++) begin
        addr_t addr = entry + addr_t'(4 * w);
        logic [31:0] want = word_at(expected, addr);
        logic [31:0] got = word_at(mem, addr);
        bit present = 1;
        for (int i = 0; i < 4; i++) if (!okay.exists(addr + addr_t'(i))) present = 0;
        if (!present || got !== want) begin
          if (errors < REPORT_LIMIT)
            $display(
                "MISMATCH uci job %0d (tag 0x%04h) completion word %0d at 0x%012h expected %08h got %08h, written with OKAY %0b",
                index,
                jobs[index].tag,
                w,
                addr,
                want,
                got,
                present
            );
          errors++;
        end
      end

      payload_bytes += jobs[index].bytes_written;
      for (int unsigned offset = 0; offset < jobs[index].bytes_written; offset++) begin
        addr_t addr = jobs[index].payload_addr + addr_t'(offset);
        logic [7:0] want = expected.exists(addr) ? expected[addr] : 8'h00;
        logic [7:0] got = mem.exists(addr) ? mem[addr] : 8'h00;
        if (!expected.exists(addr)) begin
          $display("ERROR uci checker: no expected payload byte at 0x%012h", addr);
          errors++;
        end
        if (!(jobs[index].out_err ? written.exists(addr) : okay.exists(addr)) || got !== want) begin
          if (errors < REPORT_LIMIT)
            $display(
                "MISMATCH uci job %0d (tag 0x%04h) payload byte %0d at 0x%012h expected %02h got %02h, written with OKAY %0b",
                index,
                jobs[index].tag,
                offset,
                addr,
                want,
                got,
                okay.exists(
                    addr
                )
            );
          errors++;
        end
      end
      for (
          addr_t addr = jobs[index].payload_addr + addr_t'(jobs[index].bytes_written);
          addr < payload_limit(index);
          addr++
      ) begin
        if (written.exists(addr)) begin
          if (errors < REPORT_LIMIT)
            $display(
                "ERROR uci checker: job %0d wrote payload byte %0d at 0x%012h past its %0d bytes",
                index,
                int'(addr - jobs[index].payload_addr),
                addr,
                jobs[index].bytes_written
            );
          errors++;
        end
      end
    end
    $display("cover: uci checker compared %0d completion words and %0d payload bytes",
             CMPL_WORDS * jobs.size(), payload_bytes);
    return errors;
  endfunction

  // COUNTS
  function automatic int unsigned completions_written(const ref write_log_t log);
    int unsigned total = 0;
    foreach (log[i]) begin
      if (log[i].resp == RESP_OKAY && in_ring(log[i].addr, cmpl_base, UCI_CMPL_BYTES))
        total += log[i].beats * SYS_STRB_W;
    end
    return total / UCI_CMPL_BYTES;
  endfunction

  // First descriptor read to the last completion response, in memory-model cycles
  function automatic longint slot_cycles(const ref write_log_t reads, const ref write_log_t writes);
    longint first = -1;
    longint last = -1;
    foreach (reads[i])
    if (in_ring(
            reads[i].addr, desc_base, UCI_DESC_BYTES
        ) && (first < 0 || reads[i].aw_cycle < first))
      first = reads[i].aw_cycle;
    foreach (writes[i])
    if (in_ring(writes[i].addr, cmpl_base, UCI_CMPL_BYTES) && writes[i].b_cycle > last)
      last = writes[i].b_cycle;
    return first < 0 || last < 0 ? -1 : last - first;
  endfunction

endmodule
