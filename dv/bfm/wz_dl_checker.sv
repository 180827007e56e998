// End-of-run checks of the downlink rings, payload reads and coded bits.
module wz_dl_checker
  import wz_pkg::*;
  import wz_tb_pkg::*;
#(
    parameter int unsigned REPORT_LIMIT = 10  // mismatches printed in full
) ();

  localparam int unsigned BLOCK_KEY = 256;  // block_end key is job * BLOCK_KEY + block
  localparam int unsigned STATUS_KEY = 256;  // outcome key is block_end key * STATUS_KEY + status

  typedef struct {
    logic [15:0] tag;
    logic [7:0]  status;
    addr_t       payload_addr;
    int unsigned payload_beats;
    addr_t       out_addr;
    int unsigned g;
    int unsigned blocks_lo;
    int unsigned blocks_hi;
    bit          window;         // BLOCKS_WRITTEN depends on timing, checked against the record
    int unsigned read_limit;     // payload beats the job may read
  } dl_job_t;

  dl_job_t jobs[$];
  int unsigned block_end[int unsigned];  // bits of the job up to the end of a block
  bit outcomes[int unsigned];  // legal BLOCKS_WRITTEN and status pairs of the window jobs
  byte_mem_t coded;  // every block's coded bits of the window jobs
  addr_t desc_base;
  addr_t cmpl_base;
  int unsigned ring_size;

  // LOADING
  function automatic int load(input string dir, input addr_t dl_desc_base,
                              input addr_t dl_cmpl_base, input int unsigned size);
    int fd;
    string line;
    dl_job_t job;
    int unsigned index;
    int unsigned block;
    int unsigned bits;
    int unsigned window;
    int unsigned read_limit;
    int fields;
    logic [15:0] tag;
    logic [7:0] status;
    addr_t payload_addr;
    int unsigned payload_beats;
    addr_t out_addr;
    int unsigned g;
    int unsigned blocks_lo;
    int unsigned blocks_hi;
    jobs.delete();
    block_end.delete();
    outcomes.delete();
    coded.delete();
    desc_base = dl_desc_base;
    cmpl_base = dl_cmpl_base;
    ring_size = size;
    fd = $fopen({dir, "/dl_jobs.txt"}, "r");
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (skip_line(line)) continue;
      fields = $sscanf(
          line,
          "job %d %h %h %h %d %h %d %d %d %d %d",
          index,
          tag,
          status,
          payload_addr,
          payload_beats,
          out_addr,
          g,
          blocks_lo,
          blocks_hi,
          window,
          read_limit
      );
      if (fields == 11 && index == jobs.size()) begin
        job = '{
            tag: tag,
            status: status,
            payload_addr: payload_addr,
            payload_beats: payload_beats,
            out_addr: out_addr,
            g: g,
            blocks_lo: blocks_lo,
            blocks_hi: blocks_hi,
            window: window != 0,
            read_limit: read_limit
        };
        jobs.push_back(job);
        continue;
      end
      if ($sscanf(line, "end %d %d %d", index, block, bits) == 3 && block < BLOCK_KEY) begin
        block_end[index*BLOCK_KEY+block] = bits;
        continue;
      end
      if ($sscanf(line, "outcome %d %d %h", index, block, status) == 3 && block < BLOCK_KEY) begin
        outcomes[outcome_key(index, block, status)] = 1'b1;
        continue;
      end
      $display("ERROR dl checker: malformed line '%s' in dl_jobs.txt", line);
      $fclose(fd);
      return -1;
    end
    $fclose(fd);
    if (load_bytes_file({dir, "/dl_coded.txt"}, coded) < 0) return -1;
    return jobs.size();
  endfunction

  // RANGES
  function automatic int unsigned outcome_key(int unsigned index, int unsigned blocks,
                                              logic [7:0] status);
    return (index * BLOCK_KEY + blocks) * STATUS_KEY + int'(status);
  endfunction

  function automatic addr_t payload_limit(int index);
    return jobs[index].payload_addr + addr_t'(SYS_STRB_W * jobs[index].payload_beats);
  endfunction

  // Coded-bit buffer rounded up to whole beats
  function automatic addr_t out_limit(int index);
    int unsigned bytes = (jobs[index].g + 8 * SYS_STRB_W - 1) / (8 * SYS_STRB_W) * SYS_STRB_W;
    return jobs[index].out_addr + addr_t'(bytes);
  endfunction

  function automatic bit in_ring(addr_t addr, addr_t base, int unsigned entry_bytes);
    return addr >= base && addr < base + addr_t'(entry_bytes * ring_size);
  endfunction

  function automatic int payload_job(addr_t addr);
    foreach (jobs[index])
    if (addr >= jobs[index].payload_addr && addr < payload_limit(index)) return index;
    return -1;
  endfunction

  function automatic bit is_dl_read(addr_t addr);
    return in_ring(addr, desc_base, DESC_BYTES) || payload_job(addr) >= 0;
  endfunction

  function automatic bit accepted(int index);
    logic [7:0] status = jobs[index].status;
    return !(status == ST_DESC_ERR || status >= ST_BAD_BG && status <= ST_DUP_TAG);
  endfunction

  // DESCRIPTOR AND PAYLOAD READS
  // Every descriptor up to the job count is read once. Payload beats are read at most once,
  // every beat of a job that ran to the end is read, rejected jobs read nothing, and no job
  // reads more beats than its limit.
  function automatic int check_reads(const ref write_log_t log);
    int errors = 0;
    int unsigned desc_bytes[];
    int unsigned beat_reads[addr_t];
    int unsigned job_beats[];
    addr_t first_addr[];
    longint first_cycle[];
    desc_bytes  = new[ring_size];
    job_beats   = new[jobs.size()];
    first_addr  = new[jobs.size()];
    first_cycle = new[jobs.size()];
    foreach (log[i]) begin
      for (int unsigned beat = 0; beat < log[i].beats; beat++) begin
        addr_t addr;
        int index;
        int unsigned entry;
        bit in_desc;
        addr = log[i].addr + addr_t'(SYS_STRB_W * beat);
        index = payload_job(addr);
        in_desc = in_ring(addr, desc_base, DESC_BYTES);
        if (in_desc) begin
          entry = int'(addr - desc_base) / DESC_BYTES;
          desc_bytes[entry] = desc_bytes[entry] + SYS_STRB_W;
        end
        if (index < 0) continue;
        if (!accepted(index)) begin
          if (errors < REPORT_LIMIT)
            $display(
                "ERROR dl checker: payload read at 0x%012h of job %0d, status 0x%02h",
                addr,
                index,
                jobs[index].status
            );
          errors++;
        end
        beat_reads[addr] = beat_reads.exists(addr) ? beat_reads[addr] + 1 : 1;
        if (job_beats[index] == 0) begin
          first_addr[index]  = addr;
          first_cycle[index] = log[i].aw_cycle;
        end
        job_beats[index]++;
      end
    end
    foreach (jobs[index]) begin
      if (job_beats[index] > jobs[index].read_limit) begin
        $display(
            "ERROR dl checker: job %0d read %0d payload beats, limit %0d, first 0x%012h at cycle %0d",
            index, job_beats[index], jobs[index].read_limit, first_addr[index], first_cycle[index]);
        errors++;
      end
    end
    for (int unsigned entry = 0; entry < ring_size; entry++) begin
      int unsigned wanted = entry < jobs.size() ? DESC_BYTES : 0;
      if (desc_bytes[entry] != wanted) begin
        $display("ERROR dl checker: descriptor %0d read as %0d bytes, expected %0d", entry,
                 desc_bytes[entry], wanted);
        errors++;
      end
    end
    foreach (jobs[index]) begin
      bit complete;
      complete = jobs[index].status == ST_OK || jobs[index].status == ST_OUTPUT_ERR;
      for (int unsigned beat = 0; beat < jobs[index].payload_beats; beat++) begin
        addr_t addr;
        int unsigned count;
        addr  = jobs[index].payload_addr + addr_t'(SYS_STRB_W * beat);
        count = beat_reads.exists(addr) ? beat_reads[addr] : 0;
        if (count > 1 || (complete && count == 0)) begin
          if (errors < REPORT_LIMIT)
            $display(
                "ERROR dl checker: job %0d payload beat %0d read %0d times", index, beat, count
            );
          errors++;
        end
      end
    end
    return errors;
  endfunction

  // COMPLETIONS
  // Taken from the write log in response order. Every entry up to the job count is filled
  // once with OKAY, in index order.
  function automatic int check_completions(const ref write_log_t log);
    int errors = 0;
    int unsigned okay_bytes[];
    int unsigned order[$];
    addr_t ring_limit = cmpl_base + addr_t'(CMPL_BYTES * ring_size);
    okay_bytes = new[ring_size];
    foreach (log[i]) begin
      addr_t first = log[i].addr;
      addr_t last = first + addr_t'(log[i].beats * SYS_STRB_W) - 1;
      if (last < cmpl_base || first >= ring_limit) continue;
      if (first < cmpl_base || last >= ring_limit) begin
        $display("ERROR dl checker: write at 0x%012h straddles the completion ring", first);
        errors++;
        continue;
      end
      if (log[i].resp != RESP_OKAY) continue;
      ring_tally(first, last, cmpl_base, CMPL_BYTES, okay_bytes, order);
    end
    errors += ring_order_errors("dl checker", jobs.size(), CMPL_BYTES, okay_bytes, order);
    return errors;
  endfunction

  // LOOPBACK
  // Coded bits of a finished job as clean LLRs, +A for bit 0 and -A for bit 1, scrambled
  // with the uplink job's C_INIT so that its descrambler undoes it.
  localparam int unsigned GOLD_NC = 1600;

  function automatic logic [30:0] gold_step(logic [30:0] state, bit second);
    logic feedback = second ? state[3] ^ state[2] ^ state[1] ^ state[0] : state[3] ^ state[0];
    return {feedback, state[30:1]};
  endfunction

  function automatic void loopback_beats(
      const ref byte_mem_t mem, input addr_t out, input int unsigned g, input logic [30:0] c_init,
      input logic [7:0] amplitude, input logic [TAG_W-1:0] tag, ref beat_rec_t beats[$]);
    logic [30:0] x1 = 31'd1;
    logic [30:0] x2 = c_init;
    logic [BEAT_W-1:0] tdata = '0;
    beats.delete();
    repeat (GOLD_NC) begin
      x1 = gold_step(x1, 0);
      x2 = gold_step(x2, 1);
    end
    for (int unsigned n = 0; n < g; n++) begin
      int unsigned byte_offset;
      addr_t addr;
      logic [7:0] coded;
      bit sent;
      byte_offset = n / 8;
      addr = out + addr_t'(byte_offset);
      coded = mem.exists(addr) ? mem[addr] : 8'h00;
      sent = coded[7-n%8] ^ x1[0] ^ x2[0];
      x1 = gold_step(x1, 0);
      x2 = gold_step(x2, 1);
      tdata[8*(n%BEAT_LLRS)+:8] = sent ? -amplitude : amplitude;
      if (n % BEAT_LLRS == BEAT_LLRS - 1 || n == g - 1) begin
        beats.push_back('{tuser: tag, tlast: n == g - 1, tdata: tdata});
        tdata = '0;
      end
    end
  endfunction

  // STOPPED JOBS
  function automatic int unsigned blocks_written(const ref byte_mem_t mem, input int index);
    int unsigned offset = CMPL_BYTES * (index % ring_size);
    addr_t entry = cmpl_base + addr_t'(offset);
    if (!jobs[index].window) return jobs[index].blocks_lo;
    return mem.exists(entry + 4) ? int'(mem[entry+4]) : 0;
  endfunction

  // A window job can end with one of several statuses, so its record gives the status.
  function automatic logic [7:0] recorded_status(const ref byte_mem_t mem, input int index);
    int unsigned offset = CMPL_BYTES * (index % ring_size);
    addr_t entry = cmpl_base + addr_t'(offset);
    if (!jobs[index].window) return jobs[index].status;
    return mem.exists(entry + 2) ? mem[entry+2] : 8'h00;
  endfunction

  function automatic int unsigned total_blocks(const ref byte_mem_t mem);
    int unsigned total = 0;
    foreach (jobs[index]) total += blocks_written(mem, index);
    return total;
  endfunction

  // The coded bits of a job whose BLOCKS_WRITTEN depends on timing are the model's first
  // BLOCKS_WRITTEN blocks with a zero tail, and nothing past them is written.
  function automatic int check_windows(const ref byte_mem_t mem, const ref byte_flag_t written);
    int errors = 0;
    foreach (jobs[index]) begin
      int unsigned blocks;
      int unsigned bits;
      int unsigned bytes;
      logic [7:0] status;
      if (!jobs[index].window) continue;
      blocks = blocks_written(mem, index);
      status = recorded_status(mem, index);
      if (blocks < jobs[index].blocks_lo || blocks > jobs[index].blocks_hi) begin
        $display("ERROR dl checker: job %0d BLOCKS_WRITTEN %0d outside %0d to %0d", index, blocks,
                 jobs[index].blocks_lo, jobs[index].blocks_hi);
        errors++;
        continue;
      end
      if (!outcomes.exists(outcome_key(index, blocks, status))) begin
        $display("ERROR dl checker: job %0d ended with status 0x%02h after %0d blocks, not allowed",
                 index, status, blocks);
        errors++;
      end
      bits  = blocks == 0 ? 0 : block_end[index*BLOCK_KEY+blocks-1];
      bytes = (bits + 7) / 8;
      $display("cover: downlink job %0d stopped after %0d blocks, %0d coded bits, status 0x%02h",
               index, blocks, bits, status);
      for (int unsigned offset = 0; offset < bytes; offset++) begin
        addr_t addr;
        logic [7:0] expected;
        logic [7:0] actual;
        addr     = jobs[index].out_addr + addr_t'(offset);
        expected = coded.exists(addr) ? coded[addr] : 8'h00;
        actual   = mem.exists(addr) ? mem[addr] : 8'h00;
        if (offset == bytes - 1 && bits % 8 != 0) expected &= 8'hFF << (8 - bits % 8);
        if (!written.exists(addr) || actual !== expected) begin
          if (errors < REPORT_LIMIT)
            $display(
                "MISMATCH 0x%012h expected %02h got %02h (%s): downlink job %0d coded byte %0d",
                addr,
                expected,
                actual,
                written.exists(
                    addr
                ) ? "written" : "not written",
                index,
                offset
            );
          errors++;
        end
      end
      for (
          addr_t addr = jobs[index].out_addr + addr_t'(bytes); addr < out_limit(index); addr++
      ) begin
        if (written.exists(addr)) begin
          if (errors < REPORT_LIMIT)
            $display(
                "ERROR dl checker: job %0d wrote 0x%012h past its %0d blocks", index, addr, blocks
            );
          errors++;
        end
      end
    end
    return errors;
  endfunction

endmodule
