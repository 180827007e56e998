// UCI SCHEDULE
localparam int unsigned UCI_SCHEDULE_POLL = 16;

typedef struct {
  int unsigned job;
  int unsigned after;
  int unsigned delay;
} uci_submit_t;

typedef struct {
  int unsigned job;
  int unsigned beats;
} uci_beat_abort_t;

uci_submit_t uci_submits[$];  // descriptors rung after an earlier completion, in ring order
uci_beat_abort_t uci_beat_aborts[$];  // aborted once this many of their LLR beats are requested

// UCI CONFIGURATION
typedef struct {
  logic [15:0] tag;
  int unsigned held;   // job whose LLR reads are held
  int unsigned beats;  // its LLR beats returned before the hold
} uci_abort_t;

typedef struct {
  logic [15:0] tag;
  string       when;  // decoding or writing
} uci_late_abort_t;

uci_abort_t uci_aborts[$];
uci_late_abort_t uci_late_aborts[$];
int uci_hold = -1;  // index of the hold in the system memory's list

function automatic void read_uci_config(string key, string value, string line);
  uci_abort_t request;
  uci_late_abort_t late;
  case (key)
    "uci_desc_base": uci_desc_base = addr_t'(value.atohex());
    "uci_cmpl_base": uci_cmpl_base = addr_t'(value.atohex());
    "uci_ring_log2": uci_ring_log2 = value.atoi();
    "uci_jobs": uci_job_count = value.atoi();
    "uci_dtx_thresh": uci_dtx_thresh = value.atoi();
    "uci_max_cycles": uci_max_cycles = longint'(value.atoi());
    "uci_irq": uci_causes = 5'(value.atohex() >> 1);
    "uci_restarts": uci_restarts_expected = value.atoi();
    "uci_bound": uci_bound = longint'(value.atoi());
    "uci_abort_late": begin
      if ($sscanf(
              line, "uci_abort_late %h %s", late.tag, late.when
          ) == 2 && (late.when == "decoding" || late.when == "writing"))
        uci_late_aborts.push_back(late);
      else begin
        $display("ERROR malformed config line '%s'", line);
        errors++;
      end
    end
    "uci_abort": begin
      if ($sscanf(line, "uci_abort %h %d %d", request.tag, request.held, request.beats) == 3)
        uci_aborts.push_back(request);
      else begin
        $display("ERROR malformed config line '%s'", line);
        errors++;
      end
    end
    "uci_counts": begin
      if ($sscanf(
              line, "uci_counts %d %d %d %d", uci_rejected, uci_blocks, uci_crc_fail, uci_dtx
          ) != 4) begin
        $display("ERROR malformed config line '%s'", line);
        errors++;
      end
    end
    "uci_submit": begin
      uci_submit_t submit;
      if ($sscanf(line, "uci_submit %d %d %d", submit.job, submit.after, submit.delay) != 3) begin
        $display("ERROR malformed config line '%s'", line);
        errors++;
      end else uci_submits.push_back(submit);
    end
    "uci_abort_beats": begin
      uci_beat_abort_t abort_at;
      if ($sscanf(line, "uci_abort_beats %d %d", abort_at.job, abort_at.beats) != 2) begin
        $display("ERROR malformed config line '%s'", line);
        errors++;
      end else uci_beat_aborts.push_back(abort_at);
    end
    default: ;
  endcase
endfunction

// UCI VECTORS
// The completion ring and the payload buffers are compared by the UCI checker, so the
// uplink memory check leaves them out. Every other system write must still be expected.
task automatic load_uci();
  string faults_path = {vector_dir, "/faults.txt"};
  uci_active   = file_exists({vector_dir, "/uci_jobs.txt"});
  uci_finished = 0;
  uci_restarts = 0;
  if (!uci_active) return;
  // The downlink side loads the single-beat faults when it is active.
  if (!dl_active && file_exists(
          faults_path
      ) && u_sys_mem.load_faults(
          faults_path, "slverr_beat"
      ) < 0)
    fail("cannot load the LLR beat faults");
  if (uci_ring_log2 < 1 || uci_ring_log2 > 12 || uci_job_count > (1 << uci_ring_log2))
    fail($sformatf("%0d UCI jobs in a ring of 2^%0d", uci_job_count, uci_ring_log2));
  if (u_uci_checker.load(vector_dir, uci_desc_base, uci_cmpl_base, 1 << uci_ring_log2) < 0)
    fail("cannot load the UCI vectors");
  if (u_uci_checker.jobs.size() != uci_job_count)
    fail($sformatf(
         "uci_jobs.txt lists %0d jobs, config.txt %0d", u_uci_checker.jobs.size(), uci_job_count));
  $display("%0d UCI jobs, ring 2^%0d, UCI_DTX_THRESH %0d", uci_job_count, uci_ring_log2,
           uci_dtx_thresh);

  u_sys_mem.id_map.push_back('{base: uci_desc_base,
                             limit: uci_desc_base + (addr_t'(64) << uci_ring_log2),
                             read_id: UCI_ID_QUEUE, write_id: UCI_ID_QUEUE});
  u_sys_mem.id_map.push_back('{base: uci_cmpl_base,
                             limit: uci_cmpl_base + (addr_t'(32) << uci_ring_log2),
                             read_id: UCI_ID_QUEUE, write_id: UCI_ID_QUEUE});
  u_checker.unchecked.push_back('{base: uci_cmpl_base,
                                limit: uci_cmpl_base + (addr_t'(32) << uci_ring_log2)});
  foreach (u_uci_checker.jobs[index]) begin
    u_sys_mem.id_map.push_back('{base: u_uci_checker.jobs[index].llr_addr,
                               limit: u_uci_checker.llr_limit(index), read_id: UCI_ID_LLR,
                               write_id: UCI_ID_LLR});
    if (!u_uci_checker.accepted(index)) continue;
    u_sys_mem.id_map.push_back('{base: u_uci_checker.jobs[index].payload_addr,
                               limit: u_uci_checker.payload_limit(index), read_id: UCI_ID_PAYLOAD,
                               write_id: UCI_ID_PAYLOAD});
    u_checker.unchecked.push_back('{base: u_uci_checker.jobs[index].payload_addr,
                                  limit: u_uci_checker.payload_limit(index)});
  end

  // Every abort holds the same job's LLR reads.
  uci_hold = -1;
  if (uci_aborts.size() == 0) return;
  if (uci_aborts[0].held >= u_uci_checker.jobs.size()) begin
    fail($sformatf("UCI abort holds job %0d of %0d", uci_aborts[0].held, uci_job_count));
    return;
  end
  uci_hold = u_sys_mem.read_holds.size();
  u_sys_mem.read_holds.push_back('{base: u_uci_checker.jobs[uci_aborts[0].held].llr_addr,
                                 limit: u_uci_checker.llr_limit(uci_aborts[0].held),
                                 beats: uci_aborts[0].beats, returned: 0, armed: 1});
endtask

// UCI MONITORS
// LLR beats returned per job, and the first payload address of each job, at which the
// system writes are held when that job is to be aborted while it writes.
typedef struct {
  addr_t       addr;
  int unsigned beats;
  int unsigned beat;
} uci_burst_t;

uci_burst_t uci_llr_reads[$];
int unsigned uci_llr_returned[int];
bit uci_payload_seen[int];
int uci_write_hold_job = -1;

always @(posedge clk) begin
  int job;
  if (!rst_n) begin
    uci_llr_reads.delete();
    uci_llr_returned.delete();
    uci_payload_seen.delete();
  end else if (uci_active) begin
    if (sys_req.ar_valid && sys_rsp.ar_ready && sys_req.ar.id == UCI_ID_LLR)
      uci_llr_reads.push_back('{addr: sys_req.ar.addr, beats: int'(sys_req.ar.len) + 1, beat: 0
                              });
    if (sys_rsp.r_valid && sys_req.r_ready && sys_rsp.r.id == UCI_ID_LLR &&
        uci_llr_reads.size() > 0) begin
      job = u_uci_checker.llr_job(uci_llr_reads[0].addr);
      if (job >= 0)
        uci_llr_returned[job] = uci_llr_returned.exists(job) ? uci_llr_returned[job] + 1 : 1;
      uci_llr_reads[0].beat++;
      if (uci_llr_reads[0].beat == uci_llr_reads[0].beats) void'(uci_llr_reads.pop_front());
    end
    if (sys_req.aw_valid && sys_rsp.aw_ready && sys_req.aw.id == UCI_ID_PAYLOAD) begin
      job = u_uci_checker.payload_job(sys_req.aw.addr);
      if (job >= 0 && !uci_payload_seen.exists(job)) begin
        uci_payload_seen[job] = 1;
        if (job == uci_write_hold_job) u_sys_mem.hold_writes = 1;
      end
    end
  end
end

// UCI ABORTS
// The held job's LLR reads stop after the given beats of its segment 0, so no segment
// starts until the hold is released. Each abort waits for its job to be fetched, expects
// UCI_ABORT_STATUS 1, and the hold is released after the last.
function automatic int uci_job_of_tag(logic [15:0] tag);
  foreach (u_uci_checker.jobs[index]) if (u_uci_checker.jobs[index].tag == tag) return index;
  return -1;
endfunction

task automatic run_uci_aborts();
  if (uci_hold < 0) return;
  reg_expect(REG_UCI_ABORT_STATUS, 32'h3, 32'h0, "UCI_ABORT_STATUS before the first abort");
  while (u_sys_mem.read_holds[uci_hold].returned < uci_aborts[0].beats && !aborting) @(posedge clk);
  foreach (uci_aborts[i]) begin
    int index = uci_job_of_tag(uci_aborts[i].tag);
    logic [31:0] head;
    if (index < 0) begin
      fail($sformatf("no UCI job with tag 0x%04h", uci_aborts[i].tag));
      continue;
    end
    do begin
      reg_read(REG_UCI_DESC_HEAD, head);
      if (aborting) return;
    end while (int'(head[15:0]) <= index);
    wait_cycles(sys_lat_max + 64);
    if (aborting) return;
    $display("UCI abort of tag 0x%04h at cycle %0d, %0d LLR beats of job %0d returned",
             uci_aborts[i].tag, cycle, u_sys_mem.read_holds[uci_hold].returned, uci_aborts[i].held);
    reg_write(REG_UCI_ABORT, {1'b1, 15'h0, uci_aborts[i].tag});
    reg_expect(REG_UCI_ABORT_STATUS, 32'h3, 32'h1, $sformatf(
               "UCI_ABORT_STATUS after the abort of tag 0x%04h", uci_aborts[i].tag));
  end
  wait_cycles(64);
  u_sys_mem.read_holds[uci_hold].armed = 0;
  $display("UCI LLR reads released at cycle %0d", cycle);
endtask

// An abort once every segment of the job has started, after its last LLR beat or while its
// payload writes are held, ends nothing early. The job still reports ABORTED.
task automatic run_uci_late_aborts();
  foreach (uci_late_aborts[i]) begin
    int index = uci_job_of_tag(uci_late_aborts[i].tag);
    if (index < 0) begin
      fail($sformatf("no UCI job with tag 0x%04h", uci_late_aborts[i].tag));
      continue;
    end
    if (uci_late_aborts[i].when == "writing") begin
      uci_write_hold_job = index;
      while (!u_sys_mem.hold_writes && !aborting) @(posedge clk);
    end else begin
      while (!(uci_llr_returned.exists(
          index
      ) && uci_llr_returned[index] >= u_uci_checker.llr_beats(
          index
      )) && !aborting)
      @(posedge clk);
      // Recovery takes at most one cycle per LLR after the last beat, and decoding
      // takes longer than that, so the abort lands while the job decodes.
      wait_cycles(u_uci_checker.jobs[index].e_r + 64);
    end
    if (aborting) return;
    $display("UCI abort of tag 0x%04h while %s at cycle %0d", uci_late_aborts[i].tag,
             uci_late_aborts[i].when, cycle);
    reg_write(REG_UCI_ABORT, {1'b1, 15'h0, uci_late_aborts[i].tag});
    reg_expect(REG_UCI_ABORT_STATUS, 32'h3, 32'h1, $sformatf(
               "UCI_ABORT_STATUS after the abort of tag 0x%04h", uci_late_aborts[i].tag));
    if (uci_late_aborts[i].when == "writing") begin
      wait_cycles(16);
      uci_write_hold_job = -1;
      u_sys_mem.hold_writes = 0;
    end
  end
endtask

// UCI JOB SET
task automatic handle_uci_halt();
  logic [31:0] status;
  logic [31:0] index;
  logic [31:0] irq_status;
  logic [31:0] head;
  reg_read(REG_UCI_STATUS, status);
  if (aborting || !status[1]) return;
  reg_read(REG_UCI_FATAL_INDEX, index);
  reg_read(REG_UCI_IRQ_STATUS, irq_status);
  reg_read(REG_UCI_CMPL_HEAD, head);
  if (aborting) return;
  if (!irq_status[2]) fail("UCI HALTED without UCI_IRQ_STATUS.FATAL");
  if (index[15:0] != head[15:0])
    fail($sformatf("UCI_FATAL_INDEX %0d differs from UCI_CMPL_HEAD %0d", index[15:0], head[15:0]));
  if (status[0]) fail("UCI_STATUS shows RUNNING and HALTED together");
  $display("UCI rings halted at completion %0d, restarting", index[15:0]);
  reg_write(REG_UCI_IRQ_STATUS, 32'h0000_0004);
  reg_write(REG_UCI_RESTART, 32'h0000_0001);
  uci_restarts++;
endtask

// The UCI interrupt stays disabled until check_uci tests its terms, so irq follows the
// other pages alone while they are checked.
task automatic run_uci_job_set();
  logic [31:0] data;
  logic [15:0] last_head = 0;
  if (!uci_active) return;

  reg_expect(REG_UCI_ID, 32'hFFFF_FFFF, UCI_ID_VALUE, "UCI_ID");
  reg_expect(REG_UCI_UNMAPPED, 32'hFFFF_FFFF, 32'h0, "unmapped UCI offset");
  reg_expect(REG_UCI_STATUS, 32'h0000_0077, 32'h0000_0004, "UCI_STATUS after reset");

  // Ring programming
  reg_write(REG_UCI_DESC_BASE_LO, uci_desc_base[31:0]);
  reg_write(REG_UCI_DESC_BASE_HI, 32'(uci_desc_base[47:32]));
  reg_write(REG_UCI_CMPL_BASE_LO, uci_cmpl_base[31:0]);
  reg_write(REG_UCI_CMPL_BASE_HI, 32'(uci_cmpl_base[47:32]));
  reg_write(REG_UCI_RING_LOG2, uci_ring_log2);
  reg_write(REG_UCI_DTX_THRESH, uci_dtx_thresh);
  reg_write(REG_UCI_IRQ_ENABLE, 32'h0);
  reg_write(REG_UCI_CTRL, 32'h0000_0001);
  reg_expect(REG_UCI_RING_LOG2, 32'h0000_000F, uci_ring_log2, "UCI_RING_LOG2");
  reg_expect(REG_UCI_DTX_THRESH, 32'h0000_007F, uci_dtx_thresh, "UCI_DTX_THRESH");
  reg_expect(REG_UCI_STATUS, 32'h0000_0003, 32'h0000_0001, "UCI_STATUS running");
  if (aborting) return;
  reg_write(REG_UCI_DESC_TAIL, uci_submits.size() > 0 ? uci_submits[0].job : uci_job_count);
  fork
    submit_uci_late();
    abort_uci_jobs();
  join_none

  // Completion polling
  while (last_head != uci_job_count[15:0] && !aborting) begin
    int unsigned written;
    wait_cycles(POLL_CYCLES / 2);
    reg_read(REG_UCI_CMPL_HEAD, data);
    if (aborting) return;
    written = u_uci_checker.completions_written(u_sys_mem.write_log);
    if (data[15:0] < last_head)
      fail($sformatf("UCI_CMPL_HEAD went back from %0d to %0d", last_head, data[15:0]));
    if (int'(data[15:0]) > written)
      fail($sformatf(
           "UCI_CMPL_HEAD %0d ahead of %0d completions written with OKAY", data[15:0], written));
    if (int'(data[15:0]) > uci_job_count)
      fail($sformatf("UCI_CMPL_HEAD %0d beyond %0d jobs", data[15:0], uci_job_count));
    last_head = data[15:0];
    handle_uci_halt();
  end
  if (aborting) return;
  reg_expect(REG_UCI_DESC_HEAD, 32'h0000_FFFF, uci_job_count, "UCI_DESC_HEAD");
  uci_finished = 1;
endtask

// LATE SUBMISSION AND ABORTS
// Each late descriptor is rung its delay after the write response of the named job's
// completion, both in memory-model cycles.
task automatic submit_uci_late();
  foreach (uci_submits[i]) begin
    longint done = -1;
    while (done < 0 && !aborting) begin
      wait_cycles(UCI_SCHEDULE_POLL);
      foreach (u_sys_mem.write_log[w])
      if (u_sys_mem.write_log[w].resp == RESP_OKAY &&
          u_sys_mem.write_log[w].addr == u_uci_checker.entry_addr(uci_submits[i].after))
        done = u_sys_mem.write_log[w].b_cycle;
    end
    while (!aborting && u_sys_mem.cycle < done + longint'(uci_submits[i].delay)) @(posedge clk);
    if (aborting) return;
    reg_write(REG_UCI_DESC_TAIL, uci_submits[i].job + 1);
    $display("uci descriptor %0d rung at memory cycle %0d, completion %0d written at %0d",
             uci_submits[i].job, u_sys_mem.cycle, uci_submits[i].after, done);
  end
endtask

task automatic abort_uci_jobs();
  int unsigned scanned = 0;
  int unsigned requested[int];
  foreach (uci_beat_aborts[i]) begin
    int job = int'(uci_beat_aborts[i].job);
    while (!aborting && !(requested.exists(job) && requested[job] >= uci_beat_aborts[i].beats)) begin
      @(posedge clk);
      while (scanned < u_sys_mem.read_log.size()) begin
        int owner = u_uci_checker.llr_job(u_sys_mem.read_log[scanned].addr);
        if (owner >= 0)
          requested[owner] = (requested.exists(owner) ? requested[owner] : 0) +
              u_sys_mem.read_log[scanned].beats;
        scanned++;
      end
    end
    if (aborting) return;
    reg_write(REG_UCI_ABORT, {1'b1, 15'h0, u_uci_checker.jobs[job].tag});
    $display("UCI_ABORT of job %0d at memory cycle %0d, %0d LLR beats requested", job,
             u_sys_mem.cycle, requested[job]);
  end
endtask

// Descriptor read, first completion write and its first OKAY write per job, for the
// completion-time check of the fault campaign
task automatic log_uci_timing();
  if (timing_fd == 0) return;
  foreach (u_uci_checker.jobs[index]) begin
    longint desc_read = -1;
    longint first_write = -1;
    longint okay_write = -1;
    int unsigned entry = index % (1 << uci_ring_log2);
    addr_t desc_addr = uci_desc_base + addr_t'(64 * entry);
    foreach (u_sys_mem.read_log[r])
    if (u_sys_mem.read_log[r].addr >= desc_addr && u_sys_mem.read_log[r].addr < desc_addr + 64 &&
        desc_read < 0)
      desc_read = u_sys_mem.read_log[r].aw_cycle;
    foreach (u_sys_mem.write_log[w])
    if (u_sys_mem.write_log[w].addr == u_uci_checker.entry_addr(index)) begin
      if (first_write < 0 || u_sys_mem.write_log[w].aw_cycle < first_write)
        first_write = u_sys_mem.write_log[w].aw_cycle;
      if (u_sys_mem.write_log[w].resp == RESP_OKAY && okay_write < 0)
        okay_write = u_sys_mem.write_log[w].aw_cycle;
    end
    $fdisplay(timing_fd, "uci %0d %0d %0d %0d", index, desc_read, first_write, okay_write);
  end
endtask

// UCI CHECKS
task automatic check_uci();
  logic [31:0] irq_status;
  longint slot;
  if (!uci_active) return;
  if (uci_restarts != uci_restarts_expected)
    fail($sformatf("%0d UCI restarts, expected %0d", uci_restarts, uci_restarts_expected));
  // FATAL was cleared by the restart.
  if (uci_restarts > 0) uci_causes[2] = 1'b0;
  log_uci_timing();
  errors += u_uci_checker.check_reads(u_sys_mem.read_log);
  errors += u_uci_checker.check_order(u_sys_mem.write_log);
  errors += u_uci_checker.check_write_order(u_sys_mem.write_log);
  errors += u_uci_checker.check_memory(u_sys_mem.mem, u_sys_mem.written, u_sys_mem.written_okay);

  // Counters and causes
  reg_expect(REG_UCI_CNT_DONE, 32'hFFFF_FFFF, uci_job_count, "UCI_CNT_DONE");
  reg_expect(REG_UCI_CNT_REJECTED, 32'hFFFF_FFFF, uci_rejected, "UCI_CNT_REJECTED");
  reg_expect(REG_UCI_CNT_BLOCKS, 32'hFFFF_FFFF, uci_blocks, "UCI_CNT_BLOCKS");
  reg_expect(REG_UCI_CNT_CRC_FAIL, 32'hFFFF_FFFF, uci_crc_fail, "UCI_CNT_CRC_FAIL");
  reg_expect(REG_UCI_CNT_DTX, 32'hFFFF_FFFF, uci_dtx, "UCI_CNT_DTX");
  reg_expect(REG_UCI_IRQ_STATUS, 32'h0000_003F, {26'h0, uci_causes, 1'(uci_job_count != 0)},
             "UCI_IRQ_STATUS");
  reg_expect(REG_UCI_STATUS, 32'h0000_0077, 32'h0000_0005, "UCI_STATUS at the end");

  // Interrupt terms, with the other pages' terms already cleared
  if (irq) fail("irq high before the UCI terms are enabled");
  reg_write(REG_UCI_CTRL, 32'h0000_0003);
  wait_cycles(4);
  if (irq !== (uci_job_count != 0))
    fail($sformatf("irq %0b with %0d UCI completions unconsumed and CMPL_IE set", irq, uci_job_count
         ));
  reg_write(REG_UCI_CMPL_TAIL, uci_job_count);
  wait_cycles(4);
  if (irq) fail("irq still high after UCI_CMPL_TAIL caught up with UCI_CMPL_HEAD");
  reg_read(REG_UCI_IRQ_STATUS, irq_status);
  reg_write(REG_UCI_IRQ_ENABLE, 32'h0000_003E);
  wait_cycles(4);
  if (irq !== (irq_status[5:1] != 0))
    fail($sformatf("irq %0b with UCI_IRQ_STATUS 0x%02h and every cause enabled", irq, irq_status));
  reg_write(REG_UCI_IRQ_STATUS, 32'h0000_003E);
  wait_cycles(4);
  if (irq) fail("irq still high after every UCI cause was cleared");
  reg_expect(REG_UCI_IRQ_STATUS, 32'h0000_003F, 32'h0, "UCI_IRQ_STATUS after clearing");
  reg_write(REG_UCI_IRQ_ENABLE, 32'h0);
  slot = u_uci_checker.slot_cycles(u_sys_mem.read_log, u_sys_mem.write_log);
  $display("uci slot time: first descriptor read to last completion response, %0d cycles", slot);
  if (uci_bound > 0 && (slot < 0 || slot > uci_bound))
    fail($sformatf(
         "UCI completion %0d cycles after the first descriptor read, target %0d", slot, uci_bound));
endtask
