// DOWNLINK CONFIGURATION
function automatic void read_dl_config(string key, string value, string line);
  int unsigned down;
  int unsigned up;
  case (key)
    "dl_desc_base": dl_desc_base = addr_t'(value.atohex());
    "dl_cmpl_base": dl_cmpl_base = addr_t'(value.atohex());
    "dl_ring_log2": dl_ring_log2 = value.atoi();
    "dl_jobs": dl_job_count = value.atoi();
    "dl_max_cycles": dl_max_cycles = longint'(value.atoi());
    "dl_restarts": dl_restarts_expected = value.atoi();
    "dl_reset_writes": dl_reset_writes = value.atoi();
    "dl_error_before_request": begin
      dl_error_request_t request;
      if ($sscanf(
              line, "dl_error_before_request %d %d %d", request.job, request.failed, request.last
          ) == 3)
        dl_error_requests.push_back(request);
      else begin
        $display("ERROR malformed config line '%s'", line);
        errors++;
      end
    end
    "dl_loopback": begin
      if ($sscanf(line, "dl_loopback %d %d %d", down, up, dl_loop_amplitude) == 3) begin
        dl_loop_down.push_back(down);
        dl_loop_up.push_back(up);
      end else begin
        $display("ERROR malformed config line '%s'", line);
        errors++;
      end
    end
    default: ;
  endcase
endfunction

// REQUESTS AT A FAILED BEAT
// A config line names a failed payload beat and a later beat of the same block: the
// error response must come before that later beat is requested. An AR taken in the
// cycle of the error response counts as requested.
function automatic int check_error_before_request(dl_error_request_t request);
  addr_t  base;
  addr_t  failed_addr;
  addr_t  out_base;
  addr_t  out_limit;
  longint error_cycle = -1;
  int     requested = 0;  // payload beats from PAYLOAD_ADDR up to the last one requested
  int     coded = 0;  // coded-bit beats of the job with their address taken by then
  base = u_dl_checker.jobs[request.job].payload_addr;
  out_base = u_dl_checker.jobs[request.job].out_addr;
  out_limit = u_dl_checker.out_limit(request.job);
  failed_addr = base + addr_t'(SYS_STRB_W * request.failed);
  foreach (u_sys_mem.read_error_log[i])
  if (u_sys_mem.read_error_log[i].addr == failed_addr && error_cycle < 0)
    error_cycle = u_sys_mem.read_error_log[i].cycle;
  if (error_cycle < 0) begin
    $display("ERROR payload beat %0d of downlink job %0d never answered with an error",
             request.failed, request.job);
    return 1;
  end
  foreach (u_sys_mem.read_log[i]) begin
    int end_beat;
    if (u_dl_checker.payload_job(u_sys_mem.read_log[i].addr) != request.job) continue;
    if (u_sys_mem.read_log[i].aw_cycle > error_cycle) continue;
    end_beat = int'((u_sys_mem.read_log[i].addr - base) / addr_t'(SYS_STRB_W)) +
        int'(u_sys_mem.read_log[i].beats);
    if (end_beat > requested) requested = end_beat;
  end
  foreach (u_sys_mem.write_log[i]) begin
    addr_t addr;
    addr = u_sys_mem.write_log[i].addr;
    if (addr < out_base || addr >= out_limit || u_sys_mem.write_log[i].aw_cycle > error_cycle)
      continue;
    coded += int'(u_sys_mem.write_log[i].beats);
  end
  if (requested > request.last) begin
    $display(
        "ERROR downlink job %0d: beat %0d requested before the error response of beat %0d at cycle %0d, %0d beats requested",
        request.job, request.last, request.failed, error_cycle, requested);
    return 1;
  end
  $display(
      "cover: downlink job %0d error response of beat %0d at cycle %0d with %0d beats requested, beats %0d to %0d of its block not, %0d coded-bit beats addressed",
      request.job, request.failed, error_cycle, requested, requested, request.last, coded);
  return 0;
endfunction

// DOWNLINK MONITORS
// Coded-bit traffic for the reset trigger and the abort quiet time, payload reads after
// a failed beat, descriptor bytes returned, and the slot time from the first downlink
// descriptor read.
typedef struct {
  logic [SYS_ID_W-1:0] id;
  addr_t               addr;
  int unsigned         beats;
  int unsigned         beat;
} dl_burst_t;

longint dl_first_read_cycle = -1;
longint dl_last_cmpl_b_cycle = -1;
longint dl_last_coded_cycle = -1;
int unsigned dl_coded_beats = 0;
int unsigned dl_cmpl_okay = 0;  // downlink completion writes answered with OKAY
bit dl_cmpl_b_queue[$];
dl_burst_t dl_w_owner[$];  // W beats follow AW order
dl_burst_t dl_payload_reads[$];  // reads of one ID return in order
dl_burst_t dl_desc_reads[$];
int unsigned dl_desc_bytes[int];  // ring entry -> descriptor bytes returned
longint dl_payload_failed[int];  // job -> cycle of its first failed payload beat
longint dl_ar_since = -1;  // first cycle of the AR now presented

// A payload AR already presented, or decided within this many cycles of the failed beat,
// may still be accepted.
localparam int unsigned DL_READ_REACTION = 4;

function automatic bit in_dl_cmpl_ring(addr_t addr);
  return addr >= dl_cmpl_base && addr < dl_cmpl_base + (addr_t'(CMPL_BYTES) << dl_ring_log2);
endfunction

function automatic bit in_dl_desc_ring(addr_t addr);
  return addr >= dl_desc_base && addr < dl_desc_base + (addr_t'(DESC_BYTES) << dl_ring_log2);
endfunction

function automatic bit dl_desc_returned(int job);
  int entry = job % (1 << dl_ring_log2);
  return dl_desc_bytes.exists(entry) && dl_desc_bytes[entry] >= DESC_BYTES;
endfunction

function automatic int unsigned dl_beats_requested(int job);
  int unsigned beats = 0;
  foreach (u_sys_mem.read_log[i])
  if (u_dl_checker.payload_job(u_sys_mem.read_log[i].addr) == job)
    beats += u_sys_mem.read_log[i].beats;
  return beats;
endfunction

// Payload bursts of the job with beats still to return
function automatic int unsigned dl_reads_open(int job);
  int unsigned open = 0;
  foreach (dl_payload_reads[i])
  if (u_dl_checker.payload_job(dl_payload_reads[i].addr) == job) open++;
  return open;
endfunction

always @(posedge clk) begin
  int    job;
  addr_t addr;
  if (!rst_n) begin
    dl_first_read_cycle  <= -1;
    dl_last_cmpl_b_cycle <= -1;
    dl_coded_beats = 0;
    dl_cmpl_okay = 0;
    dl_ar_since = -1;
    dl_cmpl_b_queue.delete();
    dl_w_owner.delete();
    dl_payload_reads.delete();
    dl_payload_failed.delete();
    dl_desc_reads.delete();
    dl_desc_bytes.delete();
  end else if (dl_active) begin
    if (sys_req.ar_valid && dl_ar_since < 0) dl_ar_since = cycle;
    if (sys_req.ar_valid && sys_rsp.ar_ready) begin
      if (sys_req.ar.id == SYS_ID_DLQ && dl_first_read_cycle < 0) dl_first_read_cycle <= cycle;
      if (sys_req.ar.id == SYS_ID_ENC_SRC) begin
        job = u_dl_checker.payload_job(sys_req.ar.addr);
        if (job >= 0 && dl_payload_failed.exists(
                job
            ) && dl_ar_since > dl_payload_failed[job] + longint'(DL_READ_REACTION))
          fail($sformatf(
               "payload read at 0x%012h of downlink job %0d after its failed beat",
               sys_req.ar.addr,
               job
               ));
        dl_payload_reads.push_back('{id: sys_req.ar.id, addr: sys_req.ar.addr,
                                   beats: int'(sys_req.ar.len) + 1, beat: 0});
      end
      if (sys_req.ar.id == SYS_ID_DLQ)
        dl_desc_reads.push_back('{id: sys_req.ar.id, addr: sys_req.ar.addr,
                                beats: int'(sys_req.ar.len) + 1, beat: 0});
      dl_ar_since = -1;
    end
    if (sys_rsp.r_valid && sys_req.r_ready && sys_rsp.r.id == SYS_ID_DLQ &&
          dl_desc_reads.size() > 0) begin
      addr = dl_desc_reads[0].addr + addr_t'(SYS_STRB_W * dl_desc_reads[0].beat);
      if (in_dl_desc_ring(addr)) begin
        job = int'((addr - dl_desc_base) / addr_t'(DESC_BYTES));
        dl_desc_bytes[job] = (dl_desc_bytes.exists(job) ? dl_desc_bytes[job] : 0) + SYS_STRB_W;
      end
      dl_desc_reads[0].beat++;
      if (dl_desc_reads[0].beat == dl_desc_reads[0].beats) void'(dl_desc_reads.pop_front());
    end
    if (sys_rsp.r_valid && sys_req.r_ready && sys_rsp.r.id == SYS_ID_ENC_SRC &&
          dl_payload_reads.size() > 0) begin
      addr = dl_payload_reads[0].addr + addr_t'(SYS_STRB_W * dl_payload_reads[0].beat);
      job  = u_dl_checker.payload_job(addr);
      if (sys_rsp.r.resp != RESP_OKAY && job >= 0 && !dl_payload_failed.exists(job))
        dl_payload_failed[job] = cycle;
      dl_payload_reads[0].beat++;
      if (dl_payload_reads[0].beat == dl_payload_reads[0].beats)
        void'(dl_payload_reads.pop_front());
    end

    if (sys_req.aw_valid && sys_rsp.aw_ready) begin
      dl_w_owner.push_back('{id: sys_req.aw.id, addr: sys_req.aw.addr,
                           beats: int'(sys_req.aw.len) + 1, beat: 0});
      dl_cmpl_b_queue.push_back(in_dl_cmpl_ring(sys_req.aw.addr));
      if (sys_req.aw.id == SYS_ID_RM) dl_last_coded_cycle = cycle;
    end
    if (sys_req.w_valid && sys_rsp.w_ready && dl_w_owner.size() > 0) begin
      if (dl_w_owner[0].id == SYS_ID_RM) begin
        dl_coded_beats++;
        dl_last_coded_cycle = cycle;
      end
      dl_w_owner[0].beat++;
      if (dl_w_owner[0].beat == dl_w_owner[0].beats) void'(dl_w_owner.pop_front());
    end
    if (sys_rsp.b_valid && sys_req.b_ready && dl_cmpl_b_queue.size() > 0) begin
      if (dl_cmpl_b_queue.pop_front()) begin
        dl_last_cmpl_b_cycle <= cycle;
        if (sys_rsp.b.resp == RESP_OKAY) dl_cmpl_okay++;
      end
    end
  end
end

// DOWNLINK VECTORS
typedef struct {
  logic [15:0] tag;
  int unsigned beats;  // payload beats returned before the hold
  int unsigned quiet;  // cycles without coded-bit traffic before the write
  bit queued;  // aborted behind the job ahead, whose reads are held instead
  logic [15:0] ahead;
} dl_abort_t;

dl_abort_t dl_aborts[$];

function automatic int dl_job_of_tag(logic [15:0] tag);
  foreach (u_dl_checker.jobs[index]) if (u_dl_checker.jobs[index].tag == tag) return index;
  return -1;
endfunction

// Memory setup for the downlink: ID ranges, single-beat payload faults, read holds for the
// aborts and the stopped jobs' buffers, which the downlink checker compares instead.
task automatic load_downlink();
  string faults_path = {vector_dir, "/faults.txt"};
  string aborts_path = {vector_dir, "/dl_aborts.txt"};
  int fd;
  string line;
  dl_abort_t request;
  dl_active   = file_exists({vector_dir, "/dl_jobs.txt"});
  dl_finished = 0;
  dl_restarts = 0;
  dl_aborts.delete();
  u_checker.unchecked.delete();
  if (!dl_active) return;
  if (u_dl_checker.load(vector_dir, dl_desc_base, dl_cmpl_base, 1 << dl_ring_log2) < 0)
    fail("cannot load the downlink vectors");
  if (u_dl_checker.jobs.size() != dl_job_count)
    fail($sformatf(
         "dl_jobs.txt lists %0d jobs, config.txt %0d", u_dl_checker.jobs.size(), dl_job_count));
  if (dl_ring_log2 < 1 || dl_ring_log2 > 12 || dl_job_count > (1 << dl_ring_log2))
    fail($sformatf("%0d downlink jobs in a ring of 2^%0d", dl_job_count, dl_ring_log2));
  if (file_exists(faults_path) && u_sys_mem.load_faults(faults_path, "slverr_beat") < 0)
    fail("cannot load the payload beat faults");

  // The loopback jobs take the beats the testbench builds from the coded bits.
  if (dl_loop_down.size() > 0) u_stream.beats.delete();

  u_sys_mem.id_map.push_back('{base: dl_desc_base,
                             limit: dl_desc_base + (addr_t'(DESC_BYTES) << dl_ring_log2),
                             read_id: SYS_ID_DLQ, write_id: SYS_ID_DLQ});
  u_sys_mem.id_map.push_back('{base: dl_cmpl_base,
                             limit: dl_cmpl_base + (addr_t'(CMPL_BYTES) << dl_ring_log2),
                             read_id: SYS_ID_DLQ, write_id: SYS_ID_DLQ});
  foreach (u_dl_checker.jobs[index]) begin
    u_sys_mem.id_map.push_back('{base: u_dl_checker.jobs[index].payload_addr,
                               limit: u_dl_checker.payload_limit(index), read_id: SYS_ID_ENC_SRC,
                               write_id: SYS_ID_ENC_SRC});
    u_sys_mem.id_map.push_back('{base: u_dl_checker.jobs[index].out_addr,
                               limit: u_dl_checker.out_limit(index), read_id: SYS_ID_RM,
                               write_id: SYS_ID_RM});
    if (u_dl_checker.jobs[index].window)
      u_checker.unchecked.push_back('{base: u_dl_checker.jobs[index].out_addr,
                                    limit: u_dl_checker.out_limit(index)});
  end

  if (!file_exists(aborts_path)) return;
  fd = $fopen(aborts_path, "r");
  while ($fgets(
      line, fd
  ) != 0) begin
    int index;
    int held;
    if (skip_line(line)) continue;
    request = '{default: 0};
    if ($sscanf(line, "dl_abort_queued %h %h %d", request.tag, request.ahead, request.beats) == 3)
      request.queued = 1;
    else if ($sscanf(
            line, "dl_abort %h %d %d", request.tag, request.beats, request.quiet
        ) != 3) begin
      fail($sformatf("malformed line '%s' in %s", line, aborts_path));
      continue;
    end
    index = dl_job_of_tag(request.tag);
    held  = request.queued ? dl_job_of_tag(request.ahead) : index;
    if (index < 0 || held < 0) begin
      fail($sformatf("no downlink job for line '%s'", line));
      continue;
    end
    dl_aborts.push_back(request);
    // The hold of a queued abort is armed later, once the aborted job has been fetched.
    u_sys_mem.read_holds.push_back('{base: u_dl_checker.jobs[held].payload_addr,
                                   limit: u_dl_checker.payload_limit(held), beats: request.beats,
                                   returned: 0, armed: !request.queued});
  end
  $fclose(fd);
endtask

// DOWNLINK JOB SET
// The downlink interrupt stays disabled while the uplink runs, so irq follows the
// uplink alone until check_downlink tests the downlink terms.
task automatic handle_dl_halt();
  logic [31:0] status;
  logic [31:0] index;
  logic [31:0] irq_status;
  logic [31:0] head;
  reg_read(REG_DL_STATUS, status);
  if (aborting || !status[1]) return;
  reg_read(REG_DL_FATAL_INDEX, index);
  reg_read(REG_DL_IRQ_STATUS, irq_status);
  reg_read(REG_DL_CMPL_HEAD, head);
  if (aborting) return;
  if (!irq_status[2]) fail("downlink HALTED without DL_IRQ_STATUS.FATAL");
  if (index[15:0] != head[15:0])
    fail($sformatf("DL_FATAL_INDEX %0d differs from DL_CMPL_HEAD %0d", index[15:0], head[15:0]));
  if (status[0]) fail("DL_STATUS shows RUNNING and HALTED together");
  $display("downlink rings halted at completion %0d, restarting", index[15:0]);
  reg_write(REG_DL_IRQ_STATUS, 32'h0000_0004);
  reg_write(REG_DL_RESTART, 32'h0000_0001);
  dl_restarts++;
endtask

task automatic run_dl_job_set();
  logic [31:0] data;
  logic [15:0] last_head = 0;
  if (!dl_active) return;

  reg_expect(REG_DL_ID, 32'hFFFF_FFFF, DL_ID_VALUE, "DL_ID");
  reg_expect(REG_DL_UNMAPPED, 32'hFFFF_FFFF, 32'h0, "unmapped downlink offset");
  reg_expect(REG_DL_STATUS, 32'h0000_0077, 32'h0000_0004, "DL_STATUS after reset");

  // Ring programming
  reg_write(REG_DL_DESC_BASE_LO, dl_desc_base[31:0]);
  reg_write(REG_DL_DESC_BASE_HI, 32'(dl_desc_base[47:32]));
  reg_write(REG_DL_CMPL_BASE_LO, dl_cmpl_base[31:0]);
  reg_write(REG_DL_CMPL_BASE_HI, 32'(dl_cmpl_base[47:32]));
  reg_write(REG_DL_RING_LOG2, dl_ring_log2);
  reg_write(REG_DL_IRQ_ENABLE, 32'h0);
  reg_write(REG_DL_CTRL, 32'h0000_0001);
  reg_expect(REG_DL_RING_LOG2, 32'h0000_000F, dl_ring_log2, "DL_RING_LOG2");
  reg_expect(REG_DL_STATUS, 32'h0000_0003, 32'h0000_0001, "DL_STATUS running");
  if (aborting) return;
  reg_write(REG_DL_DESC_TAIL, dl_job_count);

  // Completion polling
  while (last_head != dl_job_count[15:0] && !aborting) begin
    wait_cycles(POLL_CYCLES / 2);
    reg_read(REG_DL_CMPL_HEAD, data);
    if (aborting) return;
    if (data[15:0] < last_head)
      fail($sformatf("DL_CMPL_HEAD went back from %0d to %0d", last_head, data[15:0]));
    if (int'(data[15:0]) > dl_cmpl_okay)
      fail($sformatf(
           "DL_CMPL_HEAD %0d ahead of %0d completions written with OKAY", data[15:0], dl_cmpl_okay
           ));
    if (int'(data[15:0]) > dl_job_count)
      fail($sformatf("DL_CMPL_HEAD %0d beyond %0d jobs", data[15:0], dl_job_count));
    last_head = data[15:0];
    handle_dl_halt();
  end
  if (aborting) return;
  reg_expect(REG_DL_DESC_HEAD, 32'h0000_FFFF, dl_job_count, "DL_DESC_HEAD");
  dl_finished = 1;
endtask

// DOWNLINK ABORTS
// Each job's payload reads are held after the given beats. Once coded-bit traffic has
// been quiet, every block fully read has been written, so BLOCKS_WRITTEN is the number of
// blocks inside those beats. The hold is released after DL_ABORT_STATUS is read back.
task automatic run_dl_aborts();
  foreach (dl_aborts[i]) begin
    dl_abort_t request;
    int index;
    logic [31:0] head;
    request = dl_aborts[i];
    index   = dl_job_of_tag(request.tag);
    if (request.queued) begin
      run_dl_queued_abort(i);
      continue;
    end
    while (u_sys_mem.read_holds[i].returned < request.beats && !aborting) @(posedge clk);
    do begin
      reg_read(REG_DL_DESC_HEAD, head);
      if (aborting) return;
    end while (int'(head[15:0]) <= index);
    wait_cycles(sys_lat_max + 64);
    while (cycle - dl_last_coded_cycle < longint'(request.quiet) && !aborting) @(posedge clk);
    if (aborting) return;
    $display("downlink abort of tag 0x%04h at cycle %0d after %0d payload beats, %0d requested",
             request.tag, cycle, u_sys_mem.read_holds[i].returned, dl_beats_requested(index));
    reg_write(REG_DL_ABORT, {1'b1, 15'h0, request.tag});
    reg_expect(REG_DL_ABORT_STATUS, 32'h3, 32'h1, $sformatf(
               "DL_ABORT_STATUS after the abort of tag 0x%04h", request.tag));
    u_sys_mem.read_holds[i].armed = 0;
  end
endtask

// A queued abort waits for the aborted job's whole descriptor and for the given beats of
// the job ahead, then holds that job's remaining payload beats. DL_ABORT is written while
// a payload burst of the job ahead is open, so the payload reader cannot have taken the
// aborted job yet.
task automatic run_dl_queued_abort(int i);
  dl_abort_t request;
  int index;
  int ahead;
  longint since;
  request = dl_aborts[i];
  index   = dl_job_of_tag(request.tag);
  ahead   = dl_job_of_tag(request.ahead);
  forever begin
    if (aborting) return;
    if (u_sys_mem.read_holds[i].returned >= request.beats && dl_desc_returned(index)) break;
    @(posedge clk);
  end
  u_sys_mem.read_holds[i].beats = u_sys_mem.read_holds[i].returned;
  u_sys_mem.read_holds[i].armed = 1;

  since = cycle;
  forever begin
    if (aborting) return;
    if (dl_reads_open(ahead) > 0 || cycle - since > longint'(sys_lat_max) + 64) break;
    @(posedge clk);
  end
  if (dl_reads_open(ahead) == 0) begin
    fail($sformatf(
         "no payload read of downlink job %0d open for the abort of tag 0x%04h", ahead, request.tag
         ));
    u_sys_mem.read_holds[i].armed = 0;
    return;
  end

  $display("downlink abort of tag 0x%04h at cycle %0d behind job %0d with %0d beats returned",
           request.tag, cycle, ahead, u_sys_mem.read_holds[i].returned);
  $display("cover: %0d payload bursts of downlink job %0d open at the abort", dl_reads_open(ahead),
           ahead);
  reg_write(REG_DL_ABORT, {1'b1, 15'h0, request.tag});
  reg_expect(REG_DL_ABORT_STATUS, 32'h3, 32'h1, $sformatf(
             "DL_ABORT_STATUS after the abort of tag 0x%04h", request.tag));
  if (dl_reads_open(ahead) == 0)
    fail($sformatf("payload reads of downlink job %0d closed during the abort", ahead));
  u_sys_mem.read_holds[i].armed = 0;
endtask

// LOOPBACK
task automatic run_dl_loopback();
  foreach (dl_loop_down[i]) begin
    int unsigned down;
    int unsigned offset;
    addr_t desc;
    logic [15:0] tag;
    beat_rec_t beats[$];
    down = dl_loop_down[i];
    offset = DESC_BYTES * (dl_loop_up[i] % (1 << ring_log2));
    desc = desc_base + addr_t'(offset);
    tag = {u_sys_mem.peek(desc + 1), u_sys_mem.peek(desc)};
    while (dl_cmpl_okay <= down && !aborting) @(posedge clk);
    if (aborting) return;
    u_dl_checker.loopback_beats(u_sys_mem.mem, u_dl_checker.jobs[down].out_addr, u_checker.word_at(
                                u_sys_mem.mem, desc + 12), 31'(u_checker.word_at(
                                u_sys_mem.mem, desc + 20)), 8'(dl_loop_amplitude), tag, beats);
    foreach (beats[n]) u_stream.push_beat(beats[n].tuser, beats[n].tlast, beats[n].tdata);
    $display("loopback: %0d beats of downlink job %0d sent as uplink tag 0x%04h", beats.size(),
             down, tag);
  end
endtask

// DOWNLINK CHECKS
task automatic check_downlink();
  int unsigned rejected = 0;
  logic [5:1] causes = '0;
  logic [31:0] irq_status;
  if (!dl_active) return;
  if (dl_restarts != dl_restarts_expected)
    fail($sformatf("%0d downlink restarts, expected %0d", dl_restarts, dl_restarts_expected));
  errors += u_dl_checker.check_reads(u_sys_mem.read_log);
  errors += u_dl_checker.check_completions(u_sys_mem.write_log);
  errors += u_dl_checker.check_windows(u_sys_mem.mem, u_sys_mem.written);
  foreach (dl_error_requests[i]) errors += check_error_before_request(dl_error_requests[i]);
  foreach (u_sys_mem.beat_faults[i]) begin
    if (u_dl_checker.payload_job(u_sys_mem.beat_faults[i]) >= 0)
      fail($sformatf("payload beat fault at 0x%012h never read", u_sys_mem.beat_faults[i]));
  end

  // Counters and causes
  foreach (u_dl_checker.jobs[index]) begin
    logic [7:0] status;
    status = u_dl_checker.recorded_status(u_sys_mem.mem, index);
    if (!u_dl_checker.accepted(index)) rejected++;
    if (status == ST_DESC_ERR) causes[1] = 1'b1;
    if (status == 8'h23) causes[3] = 1'b1;
    if (status == ST_OUTPUT_ERR) causes[4] = 1'b1;
    if (status >= ST_BAD_BG && status <= ST_DUP_TAG) causes[5] = 1'b1;
  end
  reg_expect(REG_DL_CNT_DONE, 32'hFFFF_FFFF, dl_job_count, "DL_CNT_DONE");
  reg_expect(REG_DL_CNT_REJECTED, 32'hFFFF_FFFF, rejected, "DL_CNT_REJECTED");
  reg_expect(REG_DL_CNT_BLOCKS, 32'hFFFF_FFFF, u_dl_checker.total_blocks(u_sys_mem.mem),
             "DL_CNT_BLOCKS");
  reg_expect(REG_DL_IRQ_STATUS, 32'h0000_003F, {26'h0, causes, 1'b1}, "DL_IRQ_STATUS");
  reg_expect(REG_DL_STATUS, 32'h0000_0077, 32'h0000_0005, "DL_STATUS at the end");

  // Interrupt terms, with the uplink ones already cleared
  if (irq) fail("irq high before the downlink terms are enabled");
  reg_write(REG_DL_CTRL, 32'h0000_0003);
  wait_cycles(4);
  if (!irq) fail("irq low with DL_CMPL_HEAD ahead of DL_CMPL_TAIL and CMPL_IE set");
  reg_write(REG_DL_CMPL_TAIL, dl_job_count);
  wait_cycles(4);
  if (irq) fail("irq still high after DL_CMPL_TAIL caught up with DL_CMPL_HEAD");
  reg_read(REG_DL_IRQ_STATUS, irq_status);
  reg_write(REG_DL_IRQ_ENABLE, 32'h0000_003E);
  wait_cycles(4);
  if (irq !== (irq_status[5:1] != 0))
    fail($sformatf("irq %0b with DL_IRQ_STATUS 0x%02h and every cause enabled", irq, irq_status));
  reg_write(REG_DL_IRQ_STATUS, 32'h0000_003E);
  wait_cycles(4);
  if (irq) fail("irq still high after every downlink cause was cleared");
  reg_expect(REG_DL_IRQ_STATUS, 32'h0000_003F, 32'h0, "DL_IRQ_STATUS after clearing");
  reg_write(REG_DL_IRQ_ENABLE, 32'h0);
endtask
