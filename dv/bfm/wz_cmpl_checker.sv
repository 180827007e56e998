// End-of-run checks of memory contents and completion order.
module wz_cmpl_checker
  import wz_pkg::*;
  import wz_tb_pkg::*;
#(
    parameter int unsigned REPORT_LIMIT = 10  // mismatches printed in full
) ();

  typedef struct {
    logic [15:0] tag;
    int unsigned c;
    int unsigned b_bits;
    int unsigned payload_bits;  // hard bits per code block
    int unsigned zc;
    addr_t       harq_base;
    addr_t       harq_limit;
    addr_t       out_addr;
    addr_t       out_limit;
    addr_t       rpt_addr;
    addr_t       rpt_limit;
  } job_info_t;

  job_info_t   jobs      [$];
  addr_t       cmpl_base;
  int unsigned ring_size;
  range_t      unchecked [$];  // written ranges checked elsewhere, e.g. a stopped job's output

  // JOB DECODING
  function automatic logic [31:0] word_at(const ref byte_mem_t mem, input addr_t addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) begin
      value[8*i+:8] = mem.exists(addr + addr_t'(i)) ? mem[addr+addr_t'(i)] : 8'h00;
    end
    return value;
  endfunction

  function automatic addr_t addr_at(const ref byte_mem_t mem, input addr_t addr);
    return addr_t'({word_at(mem, addr + 4), word_at(mem, addr)});
  endfunction

  // Reads the descriptors back from the preloaded memory to name the records of a
  // mismatch and to find each job's output ranges. C is derived without validation.
  function automatic void learn_jobs(const ref byte_mem_t mem, input addr_t desc_base,
                                     input addr_t completion_base, input int unsigned size,
                                     input int unsigned count);
    jobs.delete();
    cmpl_base = completion_base;
    ring_size = size;
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned slot = index % size;
      addr_t desc = desc_base + addr_t'(DESC_BYTES * slot);
      logic [31:0] word0 = word_at(mem, desc);
      job_info_t info;
      int unsigned crc_bits;
      int unsigned kcb;
      int unsigned span;
      info.tag = word0[15:0];
      crc_bits = word0[17:16] == 2'd0 ? 24 : word0[17:16] == 2'd1 ? 16 : 0;
      kcb = word0[18] ? KCB_BG2 : KCB_BG1;
      info.b_bits = word_at(mem, desc + 8) + crc_bits;
      if (info.b_bits <= kcb) begin
        info.c = 1;
        info.payload_bits = info.b_bits;
      end else begin
        info.c = (info.b_bits + kcb - 25) / (kcb - 24);
        info.payload_bits = (info.b_bits + 24 * info.c) / info.c - 24;
      end
      if (info.c > MAX_CB) info.c = MAX_CB;
      if (info.payload_bits == 0) info.payload_bits = 1;
      info.zc = word_at(mem, desc + 4) & 32'h1FF;
      info.harq_base = addr_at(mem, desc + 32);
      info.out_addr = addr_at(mem, desc + 40);
      info.rpt_addr = addr_at(mem, desc + 48);
      span = info.b_bits / 8;
      info.out_limit = info.out_addr + addr_t'(span);
      span = REPORT_BYTES * info.c;
      info.rpt_limit = info.rpt_addr + addr_t'(span);
      span = HARQ_STRIDE * info.c;
      info.harq_limit = info.harq_base + addr_t'(span);
      jobs.push_back(info);
    end
  endfunction

  function automatic string completion_field(int unsigned offset);
    case (offset / 4)
      0: return offset % 4 < 2 ? "TAG" : offset % 4 == 2 ? "status" : "C";
      1: return offset % 4 < 2 ? "job flags" : offset % 4 == 2 ? "iterations" : "word 1 reserved";
      2:
      return offset % 4 == 0 ? "failed blocks" : offset % 4 == 1 ? "word 2 reserved" : "ring index";
      4, 5: return "COOKIE";
      default: return $sformatf("reserved word %0d", offset / 4);
    endcase
  endfunction

  function automatic string report_field(int unsigned offset);
    case (offset / 4)
      0:
      return offset % 4 == 0 ? "ITERATIONS/SYN_OK/CRC_OK" : offset % 4 == 1 ? "block flags" :
                offset % 4 == 2 ? "block index" : "word 0 reserved";
      1: return "SAT_CNT";
      2: return "MAG_SUM";
      default: return "E_r";
    endcase
  endfunction

  function automatic string harq_field(int unsigned offset, int unsigned zc);
    int unsigned data_beats = (zc + 31) / 32;
    int unsigned line;
    int unsigned beat;
    if (offset < 32) return $sformatf("header word %0d", offset / 4);
    if (offset < HARQ_LINE_BYTES) return "header padding";
    line = offset / HARQ_LINE_BYTES - 1;
    beat = (offset % HARQ_LINE_BYTES) / 32;
    if (beat < data_beats) return $sformatf("line %0d lane %0d", line, 32 * beat + offset % 32);
    if (beat == data_beats) return $sformatf("line %0d meta word %0d", line, (offset % 32) / 4);
    return $sformatf("line %0d beyond its meta beat", line);
  endfunction

  // Names the record and field that holds a byte, preferring the latest job.
  function automatic string describe(addr_t addr);
    if (addr >= cmpl_base && addr < cmpl_base + addr_t'(CMPL_BYTES * ring_size)) begin
      int unsigned offset = int'(addr - cmpl_base);
      return $sformatf(
          "completion %0d %s", offset / CMPL_BYTES, completion_field(offset % CMPL_BYTES)
      );
    end
    for (int index = jobs.size() - 1; index >= 0; index--) begin
      job_info_t info = jobs[index];
      if (addr >= info.out_addr && addr < info.out_limit) begin
        int unsigned offset = int'(addr - info.out_addr);
        return $sformatf(
            "job %0d (tag 0x%04h) hard-bit byte %0d, block %0d",
            index,
            info.tag,
            offset,
            8 * offset / info.payload_bits
        );
      end
      if (addr >= info.rpt_addr && addr < info.rpt_limit) begin
        int unsigned offset = int'(addr - info.rpt_addr);
        return $sformatf(
            "job %0d (tag 0x%04h) report of block %0d, %s",
            index,
            info.tag,
            offset / REPORT_BYTES,
            report_field(
                offset % REPORT_BYTES
            )
        );
      end
      if (addr >= info.harq_base && addr < info.harq_limit) begin
        int unsigned offset = int'(addr - info.harq_base);
        return $sformatf(
            "job %0d (tag 0x%04h) HARQ block %0d %s",
            index,
            info.tag,
            offset / HARQ_STRIDE,
            harq_field(
                offset % HARQ_STRIDE, info.zc
            )
        );
      end
    end
    return "no known record";
  endfunction

  function automatic bit in_job_output(addr_t addr);
    foreach (unchecked[i]) if (addr >= unchecked[i].base && addr < unchecked[i].limit) return 1;
    foreach (jobs[index]) begin
      if (addr >= jobs[index].out_addr && addr < jobs[index].out_limit) return 1;
      if (addr >= jobs[index].rpt_addr && addr < jobs[index].rpt_limit) return 1;
    end
    return 0;
  endfunction

  // MEMORY COMPARISON
  byte_mem_t compare_mask;  // bits compared in bytes that are only partly predicted

  // Loads the optional mask file. Returns -1 when it exists but cannot be read.
  function automatic longint load_mask(string path);
    compare_mask.delete();
    if (!file_exists(path)) return 0;
    return load_bytes_file(path, compare_mask);
  endfunction

  // Takes each expected byte from the port that wrote it, or from the preload when no port
  // did. A byte written on both ports is an error, and so is a written byte that is not
  // expected, except for hard bits and reports that the model leaves out after a fault.
  function automatic int check_memory(input string path, const ref byte_mem_t sys_mem,
                                      const ref byte_flag_t sys_written,
                                      const ref byte_flag_t sys_okay, const ref byte_mem_t harq_mem,
                                      const ref byte_flag_t harq_written);
    byte_mem_t expected;
    int mismatches = 0;
    longint count;
    count = load_bytes_file(path, expected);
    if (count < 0) begin
      $display("ERROR checker: cannot read %s", path);
      return 1;
    end

    foreach (expected[addr]) begin
      bit by_sys = sys_written.exists(addr);
      bit by_harq = harq_written.exists(addr);
      logic [7:0] actual;
      logic [7:0] compared;
      string source;
      if (by_harq && !by_sys) begin
        actual = harq_mem[addr];
        source = "HARQ write";
      end else begin
        actual = sys_mem.exists(addr) ? sys_mem[addr] : 8'h00;
        source = by_sys ? "system write" : "not written";
      end
      if (by_sys && by_harq) begin
        source = "written on both ports";
        actual = ~expected[addr];
      end
      compared = 8'hFF;
      if (compare_mask.exists(addr)) begin
        compared = compare_mask[addr];
        $display("cover: 0x%012h reads %02h, bits outside %02h not compared: %s", addr, actual,
                 compared, describe(addr));
      end
      if (((actual ^ expected[addr]) & compared) !== 8'h00) begin
        if (mismatches < REPORT_LIMIT)
          $display(
              "MISMATCH 0x%012h expected %02h got %02h (%s): %s",
              addr,
              expected[addr],
              actual,
              source,
              describe(
                  addr
              )
          );
        mismatches++;
      end
    end

    foreach (sys_okay[addr]) begin
      if (!expected.exists(addr) && !in_job_output(addr)) begin
        if (mismatches < REPORT_LIMIT)
          $display(
              "MISMATCH 0x%012h written by the system port but not expected: %s",
              addr,
              describe(
                  addr
              )
          );
        mismatches++;
      end
    end
    foreach (harq_written[addr]) begin
      if (!expected.exists(addr)) begin
        if (mismatches < REPORT_LIMIT)
          $display(
              "MISMATCH 0x%012h written by the HARQ port but not expected: %s", addr, describe(addr)
          );
        mismatches++;
      end
    end

    if (mismatches > 0)
      $display("ERROR checker: %0d of %0d expected bytes wrong or unexpected", mismatches, count);
    return mismatches;
  endfunction

  // COMPLETION ORDER
  // Completion writes are taken from the system write log in response order. Every ring
  // entry up to the job count must be filled once with OKAY, in index order.
  function automatic int check_completions(const ref write_log_t log, input int unsigned count);
    int errors = 0;
    int unsigned okay_bytes[];
    int unsigned order[$];
    int unsigned span = CMPL_BYTES * ring_size;
    addr_t ring_limit = cmpl_base + addr_t'(span);
    okay_bytes = new[ring_size];
    foreach (log[i]) begin
      addr_t first = log[i].addr;
      addr_t last;
      span = log[i].beats * SYS_STRB_W;
      last = first + addr_t'(span) - 1;
      if (last < cmpl_base || first >= ring_limit) continue;
      if (first < cmpl_base || last >= ring_limit) begin
        $display("ERROR checker: write at 0x%012h straddles the completion ring", first);
        errors++;
        continue;
      end
      if (log[i].resp != RESP_OKAY) continue;
      for (
          int unsigned offset = int'(first - cmpl_base);
          offset <= int'(last - cmpl_base);
          offset += SYS_STRB_W
      ) begin
        if (okay_bytes[offset/CMPL_BYTES] == 0) order.push_back(offset / CMPL_BYTES);
        okay_bytes[offset/CMPL_BYTES] += SYS_STRB_W;
      end
    end

    foreach (order[i]) begin
      if (order[i] != i) begin
        $display("ERROR checker: completion %0d written as the %0d-th completion", order[i], i);
        errors++;
        break;
      end
    end
    for (int unsigned entry = 0; entry < ring_size; entry++) begin
      int unsigned wanted = entry < count ? CMPL_BYTES : 0;
      if (okay_bytes[entry] != wanted) begin
        $display("ERROR checker: completion entry %0d got %0d bytes with OKAY, expected %0d",
                 entry, okay_bytes[entry], wanted);
        errors++;
      end
    end
    return errors;
  endfunction

  // REGISTER SUMMARY
  // Counters and error causes follow from the expected completions and reports. The
  // dropped beat counts come from a comment line of the model, when present.
  function automatic void expected_registers(input string path, input int unsigned count,
                                             output reg_summary_t summary);
    byte_mem_t expected;
    int fd;
    string line;
    bit any_desc_err = 0;
    bit any_reject = 0;
    bit any_output_err = 0;
    bit any_aborted = 0;
    bit any_harq_flag = 0;
    summary = '{default: 0};
    summary.harq_errors_known = 1;
    summary.dropped_recent = -1;
    summary.dropped_stray = -1;
    void'(load_bytes_file(path, expected));

    fd = $fopen(path, "r");
    if (fd != 0) begin
      while ($fgets(
          line, fd
      ) != 0) begin
        int recent;
        int stray;
        if ($sscanf(line, "# dropped beats: %d of closed jobs, %d stray", recent, stray) == 2) begin
          summary.dropped_recent = recent;
          summary.dropped_stray  = stray;
        end
      end
      $fclose(fd);
    end

    for (int unsigned index = 0; index < count; index++) begin
      addr_t entry = cmpl_base + addr_t'(CMPL_BYTES * index);
      logic [7:0] status;
      logic [7:0] blocks;
      logic [15:0] flags;
      if (!expected.exists(entry + 2)) begin
        summary.harq_errors_known = 0;
        continue;
      end
      status = expected[entry+2];
      blocks = expected[entry+3];
      flags  = {expected[entry+5], expected[entry+4]};
      if (status == ST_DESC_ERR) any_desc_err = 1;
      if (status >= ST_BAD_BG && status <= ST_DUP_TAG) any_reject = 1;
      if (status == ST_DESC_ERR || (status >= ST_BAD_BG && status <= ST_DUP_TAG)) begin
        summary.rejected++;
        continue;
      end
      if (status == ST_OUTPUT_ERR) any_output_err = 1;
      if (status == ST_ABORTED) any_aborted = 1;
      if (flags[JF_HARQ_INTEGRITY] || flags[JF_HARQ_WR_ERR]) any_harq_flag = 1;
      summary.blocks_failed += int'(expected[entry+8]);
      for (int unsigned block = 0; block < blocks; block++) begin
        addr_t report = jobs[index].rpt_addr + addr_t'(REPORT_BYTES * block);
        if (!expected.exists(report + 1)) begin
          summary.harq_errors_known = 0;
          continue;
        end
        if (expected[report+1][BF_HARQ_INTEGRITY] || expected[report+1][BF_HARQ_WR_ERR])
          summary.harq_errors++;
      end
    end

    summary.causes = {
      any_reject, any_output_err, any_harq_flag, summary.dropped_stray > 0, 1'b0, any_desc_err, 1'b0
    };
    summary.causes_known = {1'b1, !any_aborted, 1'b1, summary.dropped_stray >= 0, 1'b1, 1'b1, 1'b0};
  endfunction

  // DESCRIPTOR FETCH
  // The system port reads only descriptors, each entry up to the job count exactly once.
  function automatic int check_descriptor_reads(const ref write_log_t log, input addr_t desc_base,
                                                input int unsigned count);
    int errors = 0;
    int unsigned read_bytes[];
    int unsigned span = DESC_BYTES * ring_size;
    addr_t ring_limit = desc_base + addr_t'(span);
    read_bytes = new[ring_size];
    foreach (log[i]) begin
      addr_t first = log[i].addr;
      addr_t last;
      span = log[i].beats * SYS_STRB_W;
      last = first + addr_t'(span) - 1;
      if (first < desc_base || last >= ring_limit) begin
        $display("ERROR checker: system read at 0x%012h outside the descriptor ring", first);
        errors++;
        continue;
      end
      for (
          int unsigned offset = int'(first - desc_base);
          offset <= int'(last - desc_base);
          offset += SYS_STRB_W
      )
      read_bytes[offset/DESC_BYTES] += SYS_STRB_W;
    end
    for (int unsigned entry = 0; entry < ring_size; entry++) begin
      int unsigned wanted = entry < count ? DESC_BYTES : 0;
      if (read_bytes[entry] != wanted) begin
        $display("ERROR checker: descriptor %0d read as %0d bytes, expected %0d", entry,
                 read_bytes[entry], wanted);
        errors++;
      end
    end
    return errors;
  endfunction

  // WRITE ORDER
  // Hard-bit, report and HARQ writes of an accepted job must be answered before its
  // completion is issued. Ranges shared with another accepted job are skipped, because
  // their writes cannot be told apart.
  function automatic bit overlaps(addr_t base, addr_t limit, addr_t other_base, addr_t other_limit);
    return base < other_limit && other_base < limit;
  endfunction

  function automatic bit shared_range(int index, addr_t base, addr_t limit,
                                      const ref bit accepted[]);
    foreach (jobs[other]) begin
      if (other == index || !accepted[other]) continue;
      if (overlaps(
              base, limit, jobs[other].out_addr, jobs[other].out_limit
          ) || overlaps(
              base, limit, jobs[other].rpt_addr, jobs[other].rpt_limit
          ) || overlaps(
              base, limit, jobs[other].harq_base, jobs[other].harq_limit
          ))
        return 1;
    end
    return 0;
  endfunction

  function automatic int late_writes(int index, string what, addr_t base, addr_t limit,
                                     longint completion_cycle, const ref write_log_t log,
                                     input int unsigned beat_bytes);
    int errors = 0;
    foreach (log[i]) begin
      addr_t last;
      int unsigned span = log[i].beats * beat_bytes;
      last = log[i].addr + addr_t'(span);
      if (!overlaps(base, limit, log[i].addr, last)) continue;
      if (log[i].b_cycle >= completion_cycle) begin
        if (errors == 0)
          $display(
              "ERROR checker: job %0d %s write at 0x%012h answered in cycle %0d, completion issued in cycle %0d",
              index,
              what,
              log[i].addr,
              log[i].b_cycle,
              completion_cycle
          );
        errors++;
      end
    end
    return errors;
  endfunction

  function automatic int check_write_order(
      const ref byte_mem_t sys_mem, const ref write_log_t sys_log, const ref write_log_t harq_log);
    int errors = 0;
    int checked = 0;
    bit accepted[];
    longint completion_cycle[];
    addr_t ring_limit;
    int unsigned span = CMPL_BYTES * ring_size;
    ring_limit = cmpl_base + addr_t'(span);
    accepted = new[jobs.size()];
    completion_cycle = new[jobs.size()];

    // Status from the completion record, first completion address handshake
    foreach (jobs[index]) begin
      addr_t entry = cmpl_base + addr_t'(CMPL_BYTES * index);
      logic [7:0] status = sys_mem.exists(entry + 2) ? sys_mem[entry+2] : 8'hFF;
      accepted[index] = status == ST_OK || status >= ST_ABORTED && status <= ST_DECODE_FAIL;
      completion_cycle[index] = -1;
    end
    foreach (sys_log[i]) begin
      int unsigned index;
      if (sys_log[i].addr < cmpl_base || sys_log[i].addr >= ring_limit) continue;
      index = int'(sys_log[i].addr - cmpl_base) / CMPL_BYTES;
      if (index >= jobs.size()) continue;
      if (completion_cycle[index] < 0 || sys_log[i].aw_cycle < completion_cycle[index])
        completion_cycle[index] = sys_log[i].aw_cycle;
    end

    foreach (jobs[index]) begin
      job_info_t info = jobs[index];
      if (!accepted[index] || completion_cycle[index] < 0) continue;
      if (!shared_range(index, info.out_addr, info.out_limit, accepted)) begin
        errors += late_writes(
            index,
            "hard-bit",
            info.out_addr,
            info.out_limit,
            completion_cycle[index],
            sys_log,
            SYS_STRB_W
        );
        checked++;
      end
      if (!shared_range(index, info.rpt_addr, info.rpt_limit, accepted)) begin
        errors += late_writes(
            index,
            "report",
            info.rpt_addr,
            info.rpt_limit,
            completion_cycle[index],
            sys_log,
            SYS_STRB_W
        );
        checked++;
      end
      if (!shared_range(index, info.harq_base, info.harq_limit, accepted)) begin
        errors += late_writes(
            index,
            "HARQ",
            info.harq_base,
            info.harq_limit,
            completion_cycle[index],
            harq_log,
            HARQ_STRB_W
        );
        checked++;
      end
    end
    $display("cover: write order checked on %0d ranges", checked);
    return errors;
  endfunction

  // Number of completion entries fully written with OKAY so far, for the CMPL_HEAD check.
  function automatic int unsigned completions_written(const ref write_log_t log);
    int unsigned total = 0;
    int unsigned span = CMPL_BYTES * ring_size;
    addr_t ring_limit = cmpl_base + addr_t'(span);
    foreach (log[i]) begin
      if (log[i].resp == RESP_OKAY && log[i].addr >= cmpl_base && log[i].addr < ring_limit)
        total += log[i].beats * SYS_STRB_W;
    end
    return total / CMPL_BYTES;
  endfunction

endmodule
