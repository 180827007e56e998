// Port-level checker of the deadline scheduler's request order and cancel timing.
// verilator lint_off WIDTH
module wz_sched_checker
  import wz_pkg::*;
#(
    parameter type apb_req_t = wz_pkg::apb_req_t,
    parameter type apb_rsp_t = wz_pkg::apb_rsp_t,
    parameter type sys_req_t = wz_pkg::axi_sys_req_t,
    parameter type sys_rsp_t = wz_pkg::axi_sys_rsp_t,
    parameter type cmd_req_t = wz_pkg::llr_cmd_req_t,
    parameter type cmd_rsp_t = wz_pkg::llr_cmd_rsp_t,
    parameter type llr_req_t = wz_pkg::llr_req_t,
    parameter type llr_rsp_t = wz_pkg::llr_rsp_t
) (
    input logic     clk,
    input logic     rst_n,
    input logic     deadline_mode_i,
    input apb_req_t apb_req_i,
    input apb_rsp_t apb_rsp_i,
    input sys_req_t sys_req_i,
    input sys_rsp_t sys_rsp_i,
    input cmd_req_t cmd_req_i,
    input cmd_rsp_t cmd_rsp_i,
    input llr_req_t llr_req_i,
    input llr_rsp_t llr_rsp_i
);

  // Bounds of the interface specification, in cycles
  localparam longint STAGING_BOUND = 400;
  localparam longint CANCEL_LATE_BOUND = 20;
  localparam longint CANCEL_ABORT_BOUND = 8;

  // The checker's copy of TIME is exact to a tick or two, and a move into the table is
  // decided a few cycles before its request leaves. Both margins keep the checks sound.
  localparam int TIME_MARGIN = 4;  // ticks
  localparam longint CYCLE_MARGIN = 16;
  localparam longint REQUEST_LATE_MARGIN = CANCEL_LATE_BOUND + CYCLE_MARGIN;  // ticks, TIME_DIV 0

  localparam logic [7:0] OFF_DESC_BASE_LO = 8'h10;
  localparam logic [7:0] OFF_DESC_BASE_HI = 8'h14;
  localparam logic [7:0] OFF_RING_LOG2 = 8'h18;
  localparam logic [7:0] OFF_CMPL_BASE_LO = 8'h24;
  localparam logic [7:0] OFF_CMPL_BASE_HI = 8'h28;
  localparam logic [7:0] OFF_ABORT = 8'h50;
  localparam logic [7:0] OFF_SLACK = 8'h90;
  localparam logic [7:0] OFF_TIME = 8'hA4;
  localparam logic [7:0] OFF_TIME_DIV = 8'hA8;

  localparam int unsigned DESC_BEATS = DESC_BYTES / SYS_STRB_W;

  typedef struct {
    int unsigned       cell_id;
    int unsigned       index;          // ring index since reset
    logic [TAG_W-1:0]  tag;
    bit                desc_err;
    bit                deadline_valid;
    logic [TIME_W-1:0] deadline;
    logic [TIME_W-1:0] slack;
    longint            fetch_cycle;    // last read beat of the descriptor
    longint            request_cycle;  // -1 when never requested
    longint            cancel_cycle;
    longint            first_cycle;    // first beat of its stream taken
    longint            last_cycle;     // TLAST of its stream taken
    longint            cmpl_cycle;     // first completion address handshake
    longint            cmpl_last_cycle;  // last one, a rewrite after RESTART
  } job_t;

  typedef struct {
    logic [TAG_W-1:0]  tag;
    logic [CELL_W-1:0] cell_id;
    bit                cancel;
    bit                deadline_mode;
    longint            cycle;          // first cycle offered
  } transfer_t;

  typedef struct {
    logic [TAG_W-1:0] tag;
    longint           first_cycle;
    longint           last_cycle;
  } stream_rec_t;

  typedef struct {
    longint            start;
    logic [TIME_W-1:0] value;
    int unsigned       div;
  } segment_t;

  typedef struct {
    logic [TAG_W-1:0] tag;
    longint           cycle;
  } abort_rec_t;

  typedef struct {
    addr_t       addr;
    int unsigned beats;
    int unsigned beat;
  } read_t;

  // PROGRAMMED STATE
  addr_t             desc_base [MAX_CELLS];
  addr_t             cmpl_base [MAX_CELLS];
  int unsigned       ring_log2 [MAX_CELLS];
  logic [TIME_W-1:0] slack     [MAX_CELLS];

  // RECORDS SINCE RESET
  job_t              jobs      [$];
  int unsigned       cell_jobs [MAX_CELLS][$];  // into jobs, ring order
  transfer_t         transfers [$];
  stream_rec_t       streams   [$];
  segment_t          segments  [$];
  longint            time_writes[$];
  abort_rec_t        aborts    [$];
  int unsigned       cmpl_order  [$];  // jobs in completion order, which is the job sequence
  int unsigned       cmpl_count[MAX_CELLS];
  read_t             reads     [$];
  logic [7:0]        desc_bytes[MAX_CELLS][int unsigned][DESC_BYTES];
  int unsigned       desc_beats[MAX_CELLS][int unsigned];
  bit                desc_error[MAX_CELLS][int unsigned];
  longint            cycle = 0;
  longint            epoch_start = 0;

  // RESULTS, over every epoch of the run
  int                errors = 0;
  int unsigned       requests_seen = 0;
  int unsigned       requests_checked = 0;
  int unsigned       comparisons = 0;
  int unsigned       order_violations = 0;
  int unsigned       cancels_checked = 0;
  int unsigned       checks_skipped = 0;

  function automatic void violation(string message);
    if (order_violations < 10) $display("ERROR sched checker: %s", message);
    order_violations++;
    errors++;
  endfunction

  // TIME MODEL
  // TIME as a piecewise function of the cycle, restarted by every write of TIME or TIME_DIV
  // and pulled back onto the register by every read of TIME.
  function automatic int segment_of(longint at);
    for (int i = segments.size() - 1; i >= 0; i--) if (segments[i].start <= at) return i;
    return segments.size() > 0 ? 0 : -1;
  endfunction

  function automatic logic [TIME_W-1:0] time_at(longint at);
    int index = segment_of(at);
    longint elapsed;
    if (index < 0) return '0;
    elapsed = at - segments[index].start;
    if (elapsed < 0) elapsed = 0;
    return segments[index].value + TIME_W'(elapsed / longint'(segments[index].div + 1));
  endfunction

  function automatic int signed_diff(logic [TIME_W-1:0] a, logic [TIME_W-1:0] b);
    return int'(a - b);
  endfunction

  // First cycle at or after from at which TIME minus deadline is margin or more, or -1.
  function automatic longint late_cycle(logic [TIME_W-1:0] deadline, longint from, int margin,
                                        longint limit);
    int first = segment_of(from);
    if (first < 0) return -1;
    for (int i = first; i < segments.size(); i++) begin
      longint start = segments[i].start > from ? segments[i].start : from;
      longint finish = i + 1 < segments.size() ? segments[i+1].start : limit;
      longint period = longint'(segments[i].div + 1);
      longint ticks;
      longint found;
      int gap = signed_diff(time_at(start), deadline) - margin;
      if (start >= finish) continue;
      if (gap >= 0) return start;
      ticks = (start - segments[i].start) / period - longint'(gap);
      found = segments[i].start + ticks * period;
      if (found < finish) return found;
    end
    return -1;
  endfunction

  // The cancel bounds assume TREADY high, so cycles the port was held off are added.
  function automatic longint stalled(longint first, longint last);
    longint total = 0;
    foreach (stall_cycles[i]) if (stall_cycles[i] >= first && stall_cycles[i] <= last) total++;
    return total;
  endfunction

  function automatic bit time_written(longint first, longint last);
    foreach (time_writes[i]) if (time_writes[i] >= first && time_writes[i] <= last) return 1;
    return 0;
  endfunction

  // APB
  always @(posedge clk) begin
    if (rst_n && apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready) begin
      automatic logic [3:0] page = apb_req_i.paddr[11:8];
      automatic logic [7:0] offset = apb_req_i.paddr[7:0];
      automatic logic [31:0] data = apb_req_i.pwdata;
      if (page < MAX_CELLS && apb_req_i.pwrite) begin
        case (offset)
          OFF_DESC_BASE_LO: desc_base[page][31:0] = data;
          OFF_DESC_BASE_HI: desc_base[page][ADDR_W-1:32] = data[ADDR_W-33:0];
          OFF_RING_LOG2: ring_log2[page] = int'(data[3:0]);
          OFF_CMPL_BASE_LO: cmpl_base[page][31:0] = data;
          OFF_CMPL_BASE_HI: cmpl_base[page][ADDR_W-1:32] = data[ADDR_W-33:0];
          OFF_SLACK: slack[page] = {2'b00, data[SLACK_W-1:0]};
          default: ;
        endcase
      end
      if (page == 0 && apb_req_i.pwrite) begin
        case (offset)
          OFF_TIME: begin
            segments.push_back('{start: cycle + 1, value: data, div: segments[$].div});
            time_writes.push_back(cycle);
          end
          OFF_TIME_DIV: begin
            segments.push_back('{start: cycle + 1, value: time_at(cycle + 1), div: data[15:0]});
            time_writes.push_back(cycle);
          end
          OFF_ABORT: aborts.push_back('{tag: data[TAG_W-1:0], cycle: cycle});
          default: ;
        endcase
      end
      if (page == 0 && !apb_req_i.pwrite && offset == OFF_TIME &&
          apb_rsp_i.prdata != time_at(cycle))
        segments.push_back('{start: cycle, value: apb_rsp_i.prdata, div: segments[$].div});
    end
  end

  // DESCRIPTOR READS
  function automatic int cell_of_desc(addr_t addr);
    for (int c = 0; c < MAX_CELLS; c++) begin
      int unsigned span = DESC_BYTES << ring_log2[c];
      if (addr >= desc_base[c] && addr < desc_base[c] + addr_t'(span)) return c;
    end
    return -1;
  endfunction

  function automatic void descriptor_done(int cell_id, int unsigned position);
    job_t job;
    logic [7:0] bytes[DESC_BYTES] = desc_bytes[cell_id][position];
    int unsigned index = cell_jobs[cell_id].size();
    int unsigned mask = (1 << ring_log2[cell_id]) - 1;
    if ((index & mask) != position)
      violation($sformatf(
                "cell %0d descriptor %0d read where descriptor %0d was due", cell_id, position, index
                ));
    job.cell_id = cell_id;
    job.index = index;
    job.tag = {bytes[1], bytes[0]};
    job.desc_err = desc_error[cell_id][position];
    job.deadline_valid = bytes[8'h1B][7];
    job.deadline = {bytes[8'h1F], bytes[8'h1E], bytes[8'h1D], bytes[8'h1C]};
    job.slack = slack[cell_id];
    job.fetch_cycle = cycle;
    job.request_cycle = -1;
    job.cancel_cycle = -1;
    job.first_cycle = -1;
    job.last_cycle = -1;
    job.cmpl_cycle = -1;
    job.cmpl_last_cycle = -1;
    cell_jobs[cell_id].push_back(jobs.size());
    jobs.push_back(job);
    desc_beats[cell_id].delete(position);
    desc_error[cell_id].delete(position);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (sys_req_i.ar_valid && sys_rsp_i.ar_ready && sys_req_i.ar.id == SYS_ID_JOBQ)
        reads.push_back('{addr: sys_req_i.ar.addr, beats: int'(sys_req_i.ar.len) + 1, beat: 0});
      if (sys_rsp_i.r_valid && sys_req_i.r_ready && sys_rsp_i.r.id == SYS_ID_JOBQ &&
          reads.size() > 0) begin
        automatic addr_t addr = reads[0].addr + addr_t'(SYS_STRB_W * reads[0].beat);
        automatic int cell_id = cell_of_desc(addr);
        reads[0].beat++;
        if (reads[0].beat == reads[0].beats) void'(reads.pop_front());
        if (cell_id >= 0) begin
          automatic int unsigned offset = int'(addr - desc_base[cell_id]);
          automatic int unsigned position = offset / DESC_BYTES;
          for (int b = 0; b < SYS_STRB_W; b++)
            desc_bytes[cell_id][position][offset%DESC_BYTES+b] = sys_rsp_i.r.data[8*b+:8];
          if (sys_rsp_i.r.resp != RESP_OKAY) desc_error[cell_id][position] = 1;
          if (!desc_beats[cell_id].exists(position)) desc_beats[cell_id][position] = 0;
          desc_beats[cell_id][position]++;
          if (desc_beats[cell_id][position] == DESC_BEATS) descriptor_done(cell_id, position);
        end
      end
    end
  end

  // COMPLETIONS
  always @(posedge clk) begin
    if (rst_n && sys_req_i.aw_valid && sys_rsp_i.aw_ready) begin
      for (int c = 0; c < MAX_CELLS; c++) begin
        automatic int unsigned span = CMPL_BYTES << ring_log2[c];
        automatic int unsigned mask = (1 << ring_log2[c]) - 1;
        automatic addr_t addr = sys_req_i.aw.addr;
        if (addr >= cmpl_base[c] && addr < cmpl_base[c] + addr_t'(span)) begin
          automatic int unsigned position = int'(addr - cmpl_base[c]) / CMPL_BYTES;
          if (position == (cmpl_count[c] & mask) && cmpl_count[c] < cell_jobs[c].size()) begin
            jobs[cell_jobs[c][cmpl_count[c]]].cmpl_cycle = cycle;
            jobs[cell_jobs[c][cmpl_count[c]]].cmpl_last_cycle = cycle;
            cmpl_order.push_back(cell_jobs[c][cmpl_count[c]]);
            cmpl_count[c]++;
          end else if (cmpl_count[c] > 0 && position == ((cmpl_count[c] - 1) & mask)) begin
            jobs[cell_jobs[c][cmpl_count[c]-1]].cmpl_last_cycle = cycle;
          end
          break;
        end
      end
    end
  end

  // REQUESTS AND STREAMS
  logic   cmd_held;  // the transfer offered last cycle is still waiting
  longint stall_cycles[$];  // cycles with a transfer offered and TREADY low

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_held <= 1'b0;
    end else begin
      cmd_held <= cmd_req_i.tvalid && !cmd_rsp_i.tready;
      if (cmd_req_i.tvalid && !cmd_rsp_i.tready) stall_cycles.push_back(cycle);
      if (cmd_req_i.tvalid && !cmd_held) begin
        transfers.push_back('{tag: cmd_req_i.tdata, cell_id: cmd_req_i.tdest,
                            cancel: cmd_req_i.tuser, deadline_mode: deadline_mode_i, cycle: cycle});
        if (!cmd_req_i.tuser) requests_seen++;
      end
      if (llr_req_i.tvalid && llr_rsp_i.tready) begin
        if (streams.size() == 0 || streams[$].last_cycle >= 0)
          streams.push_back('{tag: llr_req_i.tuser, first_cycle: cycle, last_cycle: -1});
        if (llr_req_i.tlast) streams[$].last_cycle = cycle;
      end
    end
  end

  // EPOCHS
  // Each reset closes the records of the traffic before it, which are checked then.
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  bit rst_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!rst_seen && segments.size() > 0) check_epoch(cycle);
      rst_seen = 1;
    end else if (rst_seen) begin
      rst_seen = 0;
      clear_epoch();
    end
  end

  function automatic void clear_epoch();
    jobs.delete();
    foreach (cell_jobs[c]) cell_jobs[c].delete();
    transfers.delete();
    streams.delete();
    time_writes.delete();
    aborts.delete();
    cmpl_order.delete();
    reads.delete();
    stall_cycles.delete();
    foreach (cmpl_count[c]) cmpl_count[c] = 0;
    foreach (desc_beats[c]) desc_beats[c].delete();
    foreach (desc_error[c]) desc_error[c].delete();
    foreach (slack[c]) slack[c] = SLACK_RESET;
    foreach (ring_log2[c]) ring_log2[c] = 0;
    foreach (desc_base[c]) desc_base[c] = '0;
    foreach (cmpl_base[c]) cmpl_base[c] = '0;
    // TIME starts at zero once the block leaves reset, two cycles after the release.
    segments.delete();
    segments.push_back('{start: cycle + 2, value: '0, div: 0});
    epoch_start = cycle;
  endfunction


  // ORDER CHECK
  function automatic int find_job(int unsigned cell_id, logic [TAG_W-1:0] tag, longint ahead_of,
                                  bit want_requested);
    foreach (cell_jobs[cell_id][i]) begin
      job_t job = jobs[cell_jobs[cell_id][i]];
      if (job.tag != tag || job.fetch_cycle >= ahead_of) continue;
      if (!want_requested && job.request_cycle < 0) return cell_jobs[cell_id][i];
      if (want_requested && job.request_cycle >= 0 && job.cancel_cycle < 0)
        return cell_jobs[cell_id][i];
    end
    return -1;
  endfunction

  // Key range of a job, or 0 when it cannot be bounded. A job without a deadline takes the
  // TIME of its descriptor's last read beat plus its cell's SLACK.
  function automatic bit key_range(job_t job, output logic [TIME_W-1:0] low,
                                   output logic [TIME_W-1:0] high);
    if (job.deadline_valid) begin
      low  = job.deadline;
      high = job.deadline;
      return 1;
    end
    low  = time_at(job.fetch_cycle) + job.slack - TIME_W'(TIME_MARGIN);
    high = time_at(job.fetch_cycle) + job.slack + TIME_W'(TIME_MARGIN);
    return !time_written(job.fetch_cycle - CYCLE_MARGIN, job.fetch_cycle + CYCLE_MARGIN);
  endfunction

  // Head of a cell that was surely staged and eligible when a request left, or -1.
  function automatic int surely_eligible_head(int unsigned cell_id, longint at);
    foreach (cell_jobs[cell_id][i]) begin
      job_t job = jobs[cell_jobs[cell_id][i]];
      if (job.request_cycle >= 0 && job.request_cycle < at) begin
        if (job.request_cycle > at - CYCLE_MARGIN) return -1;
        continue;
      end
      if (job.request_cycle < 0) begin
        if (job.cmpl_cycle >= 0 && job.cmpl_cycle <= at - CYCLE_MARGIN) continue;
        return -1;
      end
      if (job.fetch_cycle > at - STAGING_BOUND - CYCLE_MARGIN) return -1;
      return cell_jobs[cell_id][i];
    end
    return -1;
  endfunction

  function automatic void check_epoch(longint epoch_end);
    int last_index[MAX_CELLS];
    int transfer_job[];
    int previous = -1;
    foreach (last_index[c]) last_index[c] = -1;
    transfer_job = new[transfers.size()];

    // Requests and cancels to jobs, streams to requests
    begin
      int unsigned stream = 0;
      foreach (transfers[t]) begin
        transfer_t transfer = transfers[t];
        int index;
        transfer_job[t] = -1;
        if (!transfer.cancel) begin
          index = find_job(transfer.cell_id, transfer.tag, transfer.cycle, 0);
          if (index < 0) begin
            violation($sformatf(
                      "request at cycle %0d for tag %04h of cell %0d, no such job fetched",
                      transfer.cycle,
                      transfer.tag,
                      transfer.cell_id
                      ));
            continue;
          end
          if (int'(jobs[index].index) <= last_index[transfer.cell_id])
            violation($sformatf(
                      "cell %0d job %0d requested after job %0d",
                      transfer.cell_id,
                      jobs[index].index,
                      last_index[transfer.cell_id]
                      ));
          last_index[transfer.cell_id] = jobs[index].index;
          jobs[index].request_cycle = transfer.cycle;
          transfer_job[t] = index;
          // Ring-order streams of an earlier in-order phase are passed over.
          for (int unsigned k = stream; k < streams.size(); k++) begin
            if (streams[k].tag == transfer.tag && streams[k].first_cycle > transfer.cycle) begin
              jobs[index].first_cycle = streams[k].first_cycle;
              jobs[index].last_cycle = streams[k].last_cycle;
              stream = k + 1;
              break;
            end
          end
        end else begin
          index = find_job(transfer.cell_id, transfer.tag, transfer.cycle, 1);
          if (index < 0) begin
            violation($sformatf(
                      "cancel at cycle %0d for tag %04h of cell %0d, no such job requested",
                      transfer.cycle,
                      transfer.tag,
                      transfer.cell_id
                      ));
            continue;
          end
          jobs[index].cancel_cycle = transfer.cycle;
        end
      end
    end

    // Each request against the heads of the other cells
    foreach (transfers[t]) begin
      transfer_t transfer = transfers[t];
      int index;
      job_t job;
      logic [TIME_W-1:0] low;
      logic [TIME_W-1:0] high;
      bit bounded;
      index = transfer_job[t];
      if (transfer.cancel || index < 0) continue;
      job = jobs[index];

      // One requested job may wait for its stream to begin
      if (previous >= 0 && jobs[previous].cancel_cycle < 0 &&
          (jobs[previous].first_cycle < 0 || jobs[previous].first_cycle > transfer.cycle))
        violation($sformatf(
                  "request for tag %04h at cycle %0d while the stream of tag %04h had not begun",
                  job.tag,
                  transfer.cycle,
                  jobs[previous].tag
                  ));
      previous = index;

      if (!transfer.deadline_mode ||
          time_written(transfer.cycle - STAGING_BOUND - CYCLE_MARGIN, transfer.cycle)) begin
        checks_skipped++;
        continue;
      end
      requests_checked++;

      if (job.deadline_valid &&
          signed_diff(time_at(transfer.cycle), job.deadline) > int'(REQUEST_LATE_MARGIN))
        violation($sformatf(
                  "request for tag %04h at cycle %0d, TIME %08h past its deadline %08h",
                  job.tag,
                  transfer.cycle,
                  time_at(transfer.cycle),
                  job.deadline
                  ));

      bounded = key_range(job, low, high);
      for (int unsigned c = 0; c < MAX_CELLS; c++) begin
        int other;
        logic [TIME_W-1:0] other_low;
        logic [TIME_W-1:0] other_high;
        if (c == transfer.cell_id || !bounded) continue;
        other = surely_eligible_head(c, transfer.cycle);
        if (other < 0) continue;
        if (time_written(transfer.cycle - CYCLE_MARGIN, jobs[other].request_cycle)) continue;
        if (!key_range(jobs[other], other_low, other_high)) continue;
        comparisons++;
        if (signed_diff(other_high, low) < 0)
          violation($sformatf(
                    "request for tag %04h (cell %0d, key %08h) at cycle %0d while tag %04h (cell %0d, key %08h) was eligible",
                    job.tag,
                    job.cell_id,
                    low,
                    transfer.cycle,
                    jobs[other].tag,
                    c,
                    other_high
                    ));
      end
    end

    // Cancels
    foreach (jobs[index]) begin
      job_t job = jobs[index];
      longint due = -1;
      if (job.request_cycle < 0) continue;
      if (job.deadline_valid) begin
        longint late = late_cycle(job.deadline, job.request_cycle, TIME_MARGIN, epoch_end);
        if (late >= 0) due = late + CANCEL_LATE_BOUND + CYCLE_MARGIN;
      end
      foreach (aborts[a]) begin
        if (aborts[a].tag == job.tag && aborts[a].cycle >= job.request_cycle &&
            (due < 0 || aborts[a].cycle + CANCEL_ABORT_BOUND + CYCLE_MARGIN < due))
          due = aborts[a].cycle + CANCEL_ABORT_BOUND + CYCLE_MARGIN;
      end
      if (job.cancel_cycle >= 0) begin
        bit late = job.deadline_valid &&
            signed_diff(time_at(job.cancel_cycle), job.deadline) >= -TIME_MARGIN;
        bit aborted = 0;
        foreach (aborts[a])
          if (aborts[a].tag == job.tag && aborts[a].cycle <= job.cancel_cycle) aborted = 1;
        if (!late && !aborted && !time_written(job.cancel_cycle - CYCLE_MARGIN, job.cancel_cycle))
          violation($sformatf(
                    "cancel of tag %04h at cycle %0d, neither late nor aborted", job.tag,
                    job.cancel_cycle));
      end
      if (due >= 0) due += stalled(due - CANCEL_LATE_BOUND - CYCLE_MARGIN, due);
      if (due < 0 || job.last_cycle >= 0 && job.last_cycle <= due) continue;
      if (due >= epoch_end) continue;
      cancels_checked++;
      if (job.cancel_cycle < 0 || job.cancel_cycle > due)
        violation($sformatf(
                  "tag %04h needed a cancel by cycle %0d, %s",
                  job.tag,
                  due,
                  job.cancel_cycle < 0 ? "none issued" : $sformatf(
                      "issued at %0d", job.cancel_cycle)
                  ));
    end
  endfunction

  // Called once at the end of a run. Returns the errors found over every epoch.
  function automatic int check_run();
    check_epoch(cycle);
    $display(
        "sched order: %0d requests, %0d checked, %0d head comparisons, %0d cancels timed, %0d violations",
        requests_seen, requests_checked, comparisons, cancels_checked, order_violations);
    return errors;
  endfunction

  // LOOKUPS FOR THE TESTBENCH
  function automatic int job_of(int unsigned cell_id, int unsigned index);
    if (index < cell_jobs[cell_id].size()) return cell_jobs[cell_id][index];
    return -1;
  endfunction

endmodule
// verilator lint_on WIDTH
