// SCHEDULING REGISTER OFFSETS
localparam logic [11:0] REG_MODE = 12'h0A0;
localparam int unsigned MODE_IDLE_BIT = 8;
localparam longint PREEMPT_BOUND = 64;
localparam longint PREEMPT_TOLERANCE = 2;  // TIME copy of the checker, one tick each side
localparam longint SCHED_DRAIN_BOUND = 1000;

// SCHEDULING SETTINGS
bit sched_run;  // +sched, the vectors come from gen_sched
int unsigned sched_cells;
addr_t sched_desc_base[MAX_CELLS];
addr_t sched_cmpl_base[MAX_CELLS];
int unsigned sched_ring_log2[MAX_CELLS];
int unsigned sched_jobs[MAX_CELLS];
int unsigned source_lat_min;
int unsigned source_lat_max;
int unsigned source_cancel_max = 63;
bit sched_requests_on;  // MODE.DEADLINE as read back after the last MODE write
string sched_commands[$];
int sched_command_now = -1;  // script line being executed, for a watchdog report

typedef struct {
  int unsigned      cell_id;
  int unsigned      index;
  logic [15:0]      tag;
  string            kind;  // exact, preempt or any
  logic [7:0]       status;
  logic [15:0]      flags;
  bit               deadline_valid;
  logic [31:0]      deadline;
} sched_job_t;

typedef struct {
  logic [1:0]  cell_id;
  logic [15:0] tag;
  bit          cancel;
} sched_transfer_t;

sched_job_t sched_job_list[$];
sched_transfer_t sched_expected_transfers[$];
bit sched_transfers_given;
sched_transfer_t sched_transfers[$];  // taken on m_llr_req since the last reset
longint sched_reset_cycle = 0;

// The source follows m_llr_req and replaces the ring-order source in sched runs.
assign llr_req = sched_run ? sched_stream_req : ring_stream_req;

wz_llr_req_source u_req_source (
    .clk          (clk),
    .rst_n        (rst_n),
    .enable_i     (sched_run && stream_enable),
    .requests_on_i(sched_requests_on),
    .gap_pct_i    (gap_pct),
    .ready_pct_i  (axi_ready_pct),
    .cmd_i        (llr_cmd_req),
    .cmd_o        (llr_cmd_rsp),
    .req_o        (sched_stream_req),
    .rsp_i        (llr_rsp)
);

wz_sched_checker u_sched_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .deadline_mode_i(sched_requests_on),
    .apb_req_i      (apb_req),
    .apb_rsp_i      (apb_rsp),
    .sys_req_i      (sys_req),
    .sys_rsp_i      (sys_rsp),
    .cmd_req_i      (llr_cmd_req),
    .cmd_rsp_i      (llr_cmd_rsp),
    .llr_req_i      (llr_req),
    .llr_rsp_i      (llr_rsp)
);

always @(posedge clk) begin
  if (!rst_n) sched_transfers.delete();
  else if (llr_cmd_req.tvalid && llr_cmd_rsp.tready)
    sched_transfers.push_back('{cell_id: llr_cmd_req.tdest, tag: llr_cmd_req.tdata,
                              cancel: llr_cmd_req.tuser});
end

// PREEMPTION MONITOR
// Block results that were not decoded, from the engines' result handshakes inside the design.
// The gate-level stand-in of wz_top has none of these nets, so run_top.sh alone defines
// WZ_DESIGN_PROBES.
typedef struct {
  int unsigned engine;
  longint      start;  // start handshake of the block
  longint      cycle;
  logic [15:0] idx;  // job sequence
} cut_result_t;

cut_result_t cut_results[$];

`ifdef WZ_DESIGN_PROBES
for (genvar e = 0; e < ENGINES; e++) begin : g_cut_probe
  longint started = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      cut_results.delete();
      started = -1;
    end else if (release_sync[1]) begin
      if (engine_start_fire[e]) started = cycle;
      if (u_dut.res_valid[e] && u_dut.res_ready[e] && !u_dut.res[e].decoded)
        cut_results.push_back('{engine: e, start: started, cycle: cycle,
                              idx: u_dut.res[e].info.tag.idx});
    end
  end
end
`endif

// FILES
function automatic void sched_fail(string message);
  $display("ERROR %s", message);
  errors++;
endfunction

function automatic void read_sched_config(string path);
  int fd;
  string line;
  string key;
  string value;
  int unsigned cell_id;
  bit seen[string];
  string required[$] = '{
      "dtx_thresh",
      "timeout",
      "max_cycles",
      "sys_lat_min",
      "sys_lat_max",
      "harq_lat_min",
      "harq_lat_max",
      "gap_pct",
      "cells",
      "source_lat_min",
      "source_lat_max"
  };
  fd = $fopen(path, "r");
  if (fd == 0) begin
    sched_fail($sformatf("cannot open %s", path));
    return;
  end
  while ($fgets(
      line, fd
  ) != 0) begin
    if (skip_line(line)) continue;
    if ($sscanf(line, "%s %s", key, value) != 2) begin
      sched_fail($sformatf("malformed config line '%s'", line));
      continue;
    end
    seen[key] = 1;
    case (key)
      "dtx_thresh": dtx_thresh = value.atoi();
      "timeout": timeout_cycles = value.atoi();
      "max_cycles": max_cycles = longint'(value.atoi());
      "sys_lat_min": sys_lat_min = value.atoi();
      "sys_lat_max": sys_lat_max = value.atoi();
      "harq_lat_min": harq_lat_min = value.atoi();
      "harq_lat_max": harq_lat_max = value.atoi();
      "gap_pct": gap_pct = value.atoi();
      "axi_ready_pct": if (!ready_pct_given) axi_ready_pct = value.atoi();
      "cells": sched_cells = value.atoi();
      "source_lat_min": source_lat_min = value.atoi();
      "source_lat_max": source_lat_max = value.atoi();
      "cancel_beats_max": source_cancel_max = value.atoi();
      "cell": begin
        addr_t desc;
        addr_t cmpl;
        int unsigned log2;
        int unsigned count;
        if ($sscanf(line, "cell %d %h %h %d %d", cell_id, desc, cmpl, log2, count) != 5 ||
            cell_id >= MAX_CELLS) begin
          sched_fail($sformatf("malformed config line '%s'", line));
        end else begin
          sched_desc_base[cell_id] = desc;
          sched_cmpl_base[cell_id] = cmpl;
          sched_ring_log2[cell_id] = log2;
          sched_jobs[cell_id] = count;
        end
      end
      default: ;
    endcase
  end
  $fclose(fd);
  foreach (required[i]) if (!seen.exists(required[i])) sched_fail({"config key missing: ", required[i]});
  if (max_cycles <= 0) sched_fail("max_cycles must be positive");
endfunction

function automatic void read_sched_lines(string path, ref string lines[$]);
  int fd;
  string line;
  lines.delete();
  fd = $fopen(path, "r");
  if (fd == 0) begin
    sched_fail($sformatf("cannot open %s", path));
    return;
  end
  while ($fgets(
      line, fd
  ) != 0) begin
    if (skip_line(line)) continue;
    if (line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
    lines.push_back(line);
  end
  $fclose(fd);
endfunction

function automatic void read_sched_jobs(string path);
  string lines[$];
  read_sched_lines(path, lines);
  sched_job_list.delete();
  foreach (lines[i]) begin
    sched_job_t job;
    int unsigned valid;
    if ($sscanf(lines[i], "%d %d %h %s %h %h %d %h", job.cell_id, job.index, job.tag, job.kind,
                job.status, job.flags, valid, job.deadline) != 8 ||
        !(job.kind inside {"exact", "preempt", "any"})) begin
      sched_fail($sformatf("malformed line '%s' in %s", lines[i], path));
      continue;
    end
    job.deadline_valid = valid != 0;
    sched_job_list.push_back(job);
  end
endfunction

function automatic void read_sched_requests(string path);
  string lines[$];
  sched_expected_transfers.delete();
  sched_transfers_given = file_exists(path);
  if (!sched_transfers_given) return;
  read_sched_lines(path, lines);
  foreach (lines[i]) begin
    int unsigned cell_id;
    logic [15:0] tag;
    int unsigned cancel;
    if ($sscanf(lines[i], "%d %h %d", cell_id, tag, cancel) != 3) begin
      sched_fail($sformatf("malformed line '%s' in %s", lines[i], path));
      continue;
    end
    sched_expected_transfers.push_back('{cell_id: 2'(cell_id), tag: tag, cancel: cancel != 0});
  end
endfunction

// Memories, ranges and streams. The written-byte records start again at every reset.
task automatic sched_load();
  string faults_path = {vector_dir, "/faults.txt"};
  string holds_path = {vector_dir, "/source.txt"};
  u_sys_mem.clear();
  u_harq_mem.clear();
  u_sys_mem.configure(sys_lat_min, sys_lat_max, axi_ready_pct);
  u_harq_mem.configure(harq_lat_min, harq_lat_max, axi_ready_pct);
  if (u_sys_mem.preload({vector_dir, "/mem_init.txt"}) < 0 ||
      u_harq_mem.preload({vector_dir, "/mem_init.txt"}) < 0)
    sched_fail("cannot load mem_init.txt");
  if (u_harq_mem.load_allowed({vector_dir, "/harq_allowed.txt"}) < 0)
    sched_fail("cannot load harq_allowed.txt");
  if (file_exists(faults_path)) begin
    if (u_sys_mem.load_faults(faults_path, "slverr_sys") < 0 ||
        u_harq_mem.load_faults(faults_path, "slverr_harq") < 0)
      sched_fail("cannot load faults.txt");
  end
  if (u_req_source.load({vector_dir, "/streams.txt"}) < 0) sched_fail("cannot load streams.txt");
  if (file_exists(holds_path) && u_req_source.load_holds(holds_path) < 0)
    sched_fail("cannot load source.txt");
  u_req_source.configure(source_lat_min, source_lat_max, source_cancel_max);
  if (!file_exists({vector_dir, "/expect.txt"})) sched_fail("expect.txt missing");
  u_checker.learn_jobs(u_sys_mem.mem, sched_desc_base[0], sched_cmpl_base[0],
                       1 << sched_ring_log2[0], sched_jobs[0]);
  if (u_checker.load_mask({vector_dir, "/expect_mask.txt"}) < 0)
    sched_fail("cannot load expect_mask.txt");
  read_sched_lines({vector_dir, "/commands.txt"}, sched_commands);
  read_sched_jobs({vector_dir, "/sched_jobs.txt"});
  read_sched_requests({vector_dir, "/requests.txt"});
  read_outcomes({vector_dir, "/outcomes.txt"});
endtask

// JOB LOOKUPS
function automatic addr_t sched_desc_addr(int unsigned cell_id, int unsigned index);
  int unsigned position = index & ((1 << sched_ring_log2[cell_id]) - 1);
  return sched_desc_base[cell_id] + addr_t'(DESC_BYTES * position);
endfunction

function automatic addr_t sched_cmpl_addr(int unsigned cell_id, int unsigned index);
  int unsigned position = index & ((1 << sched_ring_log2[cell_id]) - 1);
  return sched_cmpl_base[cell_id] + addr_t'(CMPL_BYTES * position);
endfunction

function automatic int sched_job_of_tag(logic [15:0] tag);
  foreach (sched_job_list[i]) if (sched_job_list[i].tag == tag) return i;
  return -1;
endfunction

// HARQ images of a job, from its descriptor in the preloaded ring
function automatic void sched_harq_range(int job, output addr_t base, output addr_t limit);
  addr_t desc = sched_desc_addr(sched_job_list[job].cell_id, sched_job_list[job].index);
  logic [31:0] word0 = u_checker.word_at(u_sys_mem.mem, desc);
  int unsigned crc_bits = word0[17:16] == 2'd0 ? 24 : word0[17:16] == 2'd1 ? 16 : 0;
  int unsigned kcb = word0[18] ? KCB_BG2 : KCB_BG1;
  int unsigned b_bits = u_checker.word_at(u_sys_mem.mem, desc + 8) + crc_bits;
  int unsigned blocks = b_bits <= kcb ? 1 : (b_bits + kcb - 25) / (kcb - 24);
  int unsigned span = HARQ_STRIDE * blocks;
  base  = u_checker.addr_at(u_sys_mem.mem, desc + 32);
  limit = base + addr_t'(span);
endfunction

function automatic int unsigned sched_harq_bursts(int job, bit writes);
  addr_t base;
  addr_t limit;
  int unsigned total = 0;
  sched_harq_range(job, base, limit);
  if (writes) begin
    foreach (u_harq_mem.write_log[i])
    if (u_harq_mem.write_log[i].addr >= base && u_harq_mem.write_log[i].addr < limit) total++;
  end else begin
    foreach (u_harq_mem.read_log[i])
    if (u_harq_mem.read_log[i].addr >= base && u_harq_mem.read_log[i].addr < limit) total++;
  end
  return total;
endfunction

function automatic int unsigned sched_completions(int unsigned cell_id);
  int unsigned total = 0;
  int unsigned span = CMPL_BYTES << sched_ring_log2[cell_id];
  addr_t limit = sched_cmpl_base[cell_id] + addr_t'(span);
  foreach (u_sys_mem.write_log[i]) begin
    if (u_sys_mem.write_log[i].resp == RESP_OKAY && u_sys_mem.write_log[i].addr >= sched_cmpl_base[cell_id] &&
        u_sys_mem.write_log[i].addr < limit)
      total += u_sys_mem.write_log[i].beats * SYS_STRB_W;
  end
  return total / CMPL_BYTES;
endfunction

function automatic bit sched_written(addr_t addr);
  foreach (u_sys_mem.write_log[i]) begin
    int unsigned span = u_sys_mem.write_log[i].beats * SYS_STRB_W;
    if (addr >= u_sys_mem.write_log[i].addr && addr < u_sys_mem.write_log[i].addr + addr_t'(span))
      return 1;
  end
  foreach (u_harq_mem.write_log[i]) begin
    int unsigned span = u_harq_mem.write_log[i].beats * HARQ_STRB_W;
    if (addr >= u_harq_mem.write_log[i].addr && addr < u_harq_mem.write_log[i].addr + addr_t'(span))
      return 1;
  end
  return 0;
endfunction

function automatic bit sched_requested(int unsigned cell_id, logic [15:0] tag, bit cancel);
  foreach (sched_transfers[i])
  if (32'(sched_transfers[i].cell_id) == cell_id && sched_transfers[i].tag == tag &&
      sched_transfers[i].cancel == cancel)
    return 1;
  return 0;
endfunction

// COMMAND SCRIPT
task automatic sched_reset(int unsigned hold_cycles);
  @(posedge clk);
  #(QUARTER_PERIOD);
  rst_n = 1'b0;
  sched_requests_on = 0;
  repeat (hold_cycles) @(posedge clk);
  #(QUARTER_PERIOD);
  rst_n = 1'b1;
  u_sys_mem.written.delete();
  u_sys_mem.written_okay.delete();
  u_sys_mem.write_log.delete();
  u_sys_mem.read_log.delete();
  u_harq_mem.written.delete();
  u_harq_mem.write_log.delete();
  u_harq_mem.read_log.delete();
  reset_cycle = cycle;
  @(posedge clk);
endtask

task automatic run_commands();
  longint script_start = cycle;
  foreach (sched_commands[i]) begin
    string line = sched_commands[i];
    string op;
    logic [31:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    int unsigned count;
    int unsigned cell_id;
    logic [15:0] tag;
    if ($sscanf(line, "%s", op) != 1) continue;
    sched_command_now = i;
    case (op)
      "wr": begin
        void'($sscanf(line, "wr %h %h", addr, data));
        reg_write(addr[11:0], data);
        if (addr[11:0] == REG_MODE) begin
          logic [31:0] mode;
          reg_read(REG_MODE, mode);
          sched_requests_on = mode[0];
          $display("MODE written with %0h at cycle %0d, reads %08h", data, cycle, mode);
        end
      end
      "rd": begin
        if ($sscanf(line, "rd %h %h %h", addr, data, mask) != 3) sched_fail({"malformed command ", line});
        else reg_expect(addr[11:0], mask, data & mask, $sformatf("0x%03h (command %0d)", addr[11:0], i));
      end
      "irq": begin
        void'($sscanf(line, "irq %d", count));
        if (irq !== 1'(count)) sched_fail($sformatf("irq_o %0b at command %0d, expected %0d", irq, i, count));
      end
      "at": begin
        void'($sscanf(line, "at %d", count));
        while (cycle - script_start < longint'(count)) @(posedge clk);
      end
      "delay": begin
        void'($sscanf(line, "delay %d", count));
        repeat (count) @(posedge clk);
      end
      "wait_fetched": begin
        void'($sscanf(line, "wait_fetched %d %d", cell_id, count));
        while (u_sched_checker.cell_jobs[cell_id].size() <= count) @(posedge clk);
      end
      "wait_requested": begin
        void'($sscanf(line, "wait_requested %d %h", cell_id, tag));
        while (!sched_requested(cell_id, tag, 0)) @(posedge clk);
      end
      "wait_cancelled": begin
        void'($sscanf(line, "wait_cancelled %d %h", cell_id, tag));
        while (!sched_requested(cell_id, tag, 1)) @(posedge clk);
      end
      "wait_beats": begin
        void'($sscanf(line, "wait_beats %h %d", tag, count));
        while (u_req_source.beats_taken_of(tag) < count) @(posedge clk);
      end
      "wait_written": begin
        addr_t target;
        void'($sscanf(line, "wait_written %h", target));
        while (!sched_written(target)) @(posedge clk);
      end
      "wait_harq_reads", "wait_harq_writes": begin
        int job;
        void'($sscanf(line, "%s %h %d", op, tag, count));
        job = sched_job_of_tag(tag);
        if (job < 0) sched_fail({"no job for command ", line});
        else while (sched_harq_bursts(job, op == "wait_harq_writes") < count) @(posedge clk);
      end
      "wait_cmpl": begin
        void'($sscanf(line, "wait_cmpl %d %d", cell_id, count));
        while (sched_completions(cell_id) < count) @(posedge clk);
      end
      "wait_rd": begin
        logic [31:0] value;
        if ($sscanf(line, "wait_rd %h %h %h", addr, data, mask) != 3) begin
          sched_fail({"malformed command ", line});
        end else begin
          do begin
            reg_read(addr[11:0], value);
          end while ((value & mask) != (data & mask));
        end
      end
      "wait_idle": begin
        logic [31:0] mode;
        do begin
          reg_read(REG_MODE, mode);
        end while (!mode[MODE_IDLE_BIT]);
      end
      "release": begin
        void'($sscanf(line, "release %h", tag));
        u_req_source.release_hold(tag);
      end
      "reset": begin
        void'($sscanf(line, "reset %d", count));
        $display("reset at cycle %0d for %0d cycles (command %0d)", cycle, count, i);
        sched_reset(count);
        script_start = cycle;
      end
      default: sched_fail({"unknown command ", line});
    endcase
  end
  sched_command_now = -1;
  $display("command script ended at cycle %0d", cycle);
endtask

task automatic wait_sched_completions();
  for (int unsigned c = 0; c < MAX_CELLS; c++)
  while (sched_completions(c) < sched_jobs[c]) @(posedge clk);
endtask

// COMPLETION RINGS
function automatic int check_sched_rings();
  int failures = 0;
  for (int unsigned c = 0; c < MAX_CELLS; c++) begin
    int unsigned size = 1 << sched_ring_log2[c];
    int unsigned okay_bytes[];
    int unsigned order[$];
    int unsigned span = CMPL_BYTES * size;
    addr_t base = sched_cmpl_base[c];
    addr_t limit = base + addr_t'(span);
    if (sched_jobs[c] == 0 && c >= sched_cells) continue;
    okay_bytes = new[size];
    foreach (u_sys_mem.write_log[i]) begin
      addr_t first = u_sys_mem.write_log[i].addr;
      int unsigned bytes = u_sys_mem.write_log[i].beats * SYS_STRB_W;
      addr_t last = first + addr_t'(bytes) - 1;
      if (last < base || first >= limit || u_sys_mem.write_log[i].resp != RESP_OKAY) continue;
      ring_tally(first, last, base, CMPL_BYTES, okay_bytes, order);
    end
    failures += ring_order_errors($sformatf("cell %0d", c), sched_jobs[c], CMPL_BYTES, okay_bytes,
                                  order);
  end
  return failures;
endfunction

// REQUEST LIST
function automatic int check_sched_transfers();
  if (!sched_transfers_given) return 0;
  foreach (sched_expected_transfers[i]) begin
    sched_transfer_t want = sched_expected_transfers[i];
    if (i >= sched_transfers.size()) begin
      sched_fail($sformatf("m_llr_req made %0d transfers, %0d expected", sched_transfers.size(),
                           sched_expected_transfers.size()));
      return 1;
    end
    if (sched_transfers[i].cell_id != want.cell_id || sched_transfers[i].tag != want.tag ||
        sched_transfers[i].cancel != want.cancel) begin
      sched_fail($sformatf(
                 "m_llr_req transfer %0d is cell %0d tag %04h cancel %0b, expected cell %0d tag %04h cancel %0b",
                 i,
                 sched_transfers[i].cell_id,
                 sched_transfers[i].tag,
                 sched_transfers[i].cancel,
                 want.cell_id,
                 want.tag,
                 want.cancel
                 ));
      return 1;
    end
  end
  if (sched_transfers.size() != sched_expected_transfers.size()) begin
    sched_fail($sformatf("m_llr_req made %0d transfers, %0d expected", sched_transfers.size(),
                         sched_expected_transfers.size()));
    return 1;
  end
  $display("cover: %0d m_llr_req transfers as listed", sched_transfers.size());
  return 0;
endfunction

// OUTCOMES OF PREEMPTED JOBS
typedef struct {
  addr_t      addr;
  logic [7:0] bytes[$];
  logic [7:0] mask [$];
  int unsigned pass;
  bit         given;
} outcome_range_t;

typedef struct {
  int unsigned    cell_id;
  int unsigned    index;
  logic [15:0]    tag;
  string          kind;
  int unsigned    blocks;
  outcome_range_t hard      [$];
  outcome_range_t report_d  [$];
  outcome_range_t report_a  [$];
  outcome_range_t record_all [$];  // the record must match one line of its form
  outcome_range_t record_some[$];
} outcome_job_t;

outcome_job_t outcome_jobs[$];

function automatic bit parse_hex_bytes(string digits, ref logic [7:0] data[$]);
  data.delete();
  if (digits.len() % 2 != 0) return 0;
  for (int i = 0; i < digits.len(); i += 2) begin
    int unsigned high = hex_nibble(digits[i]);
    int unsigned low = hex_nibble(digits[i+1]);
    if (high > 15 || low > 15) return 0;
    data.push_back(8'(high * 16 + low));
  end
  return 1;
endfunction

function automatic void read_outcomes(string path);
  string lines[$];
  outcome_jobs.delete();
  if (!file_exists(path)) return;
  read_sched_lines(path, lines);
  foreach (lines[i]) begin
    string op;
    int unsigned cell_id;
    int unsigned index;
    int unsigned block;
    string form;
    string digits;
    string mask_digits;
    outcome_range_t range;
    int current = outcome_jobs.size() - 1;
    bit ok = 1;
    void'($sscanf(lines[i], "%s", op));
    range.given = 1;
    case (op)
      "job": begin
        outcome_job_t job;
        if ($sscanf(lines[i], "job %d %d %h %s %d", job.cell_id, job.index, job.tag, job.kind,
                    job.blocks) != 5)
          ok = 0;
        outcome_jobs.push_back(job);
        current++;
        for (int r = 0; r < int'(job.blocks); r++) begin
          outcome_range_t empty;
          empty.given = 0;
          outcome_jobs[current].hard.push_back(empty);
          outcome_jobs[current].report_d.push_back(empty);
          outcome_jobs[current].report_a.push_back(empty);
        end
      end
      "hard": begin
        ok = $sscanf(lines[i], "hard %d %d %d %h %s", cell_id, index, block, range.addr, digits) == 5
            && parse_hex_bytes(digits, range.bytes) && current >= 0 &&
            block < outcome_jobs[current].blocks;
        if (ok) outcome_jobs[current].hard[block] = range;
      end
      "report": begin
        ok = $sscanf(lines[i], "report %d %d %d %s %d %h %s %s", cell_id, index, block, form,
                     range.pass, range.addr, digits, mask_digits) == 8 &&
            parse_hex_bytes(digits, range.bytes) && parse_hex_bytes(mask_digits, range.mask) &&
            current >= 0 && block < outcome_jobs[current].blocks;
        if (ok && form == "d") outcome_jobs[current].report_d[block] = range;
        else if (ok && form == "a") outcome_jobs[current].report_a[block] = range;
        else ok = 0;
      end
      "record": begin
        ok = $sscanf(lines[i], "record %d %d %s %h %s %s", cell_id, index, form, range.addr,
                     digits, mask_digits) == 6 && parse_hex_bytes(digits, range.bytes) &&
            parse_hex_bytes(mask_digits, range.mask) && current >= 0;
        if (ok && form == "all") outcome_jobs[current].record_all.push_back(range);
        else if (ok && form == "some") outcome_jobs[current].record_some.push_back(range);
        else ok = 0;
      end
      default: ok = 0;
    endcase
    if (!ok) sched_fail($sformatf("malformed line '%s' in %s", lines[i], path));
    else if (op != "job") begin
      range_t span;
      span.base  = range.addr;
      span.limit = range.addr + addr_t'(range.bytes.size());
      u_checker.unchecked.push_back(span);
    end
  end
endfunction

function automatic int compare_range(outcome_range_t range, string what);
  int wrong = 0;
  foreach (range.bytes[b]) begin
    addr_t addr = range.addr + addr_t'(b);
    logic [7:0] actual = u_sys_mem.peek(addr);
    logic [7:0] mask = range.mask.size() > b ? range.mask[b] : 8'hFF;
    if (((actual ^ range.bytes[b]) & mask) != 0) begin
      if (wrong == 0)
        $display("MISMATCH 0x%012h expected %02h got %02h under mask %02h: %s byte %0d", addr,
                 range.bytes[b], actual, mask, what, b);
      wrong++;
    end
  end
  return wrong;
endfunction

function automatic bit range_matches(outcome_range_t range);
  foreach (range.bytes[b]) begin
    logic [7:0] mask = range.mask.size() > b ? range.mask[b] : 8'hFF;
    if (((u_sys_mem.peek(range.addr + addr_t'(b)) ^ range.bytes[b]) & mask) != 0) return 0;
  end
  return 1;
endfunction

function automatic int check_outcomes(output int unsigned cut_blocks);
  int failures = 0;
  cut_blocks = 0;
  foreach (outcome_jobs[j]) begin
    outcome_job_t job = outcome_jobs[j];
    int unsigned aborted = 0;
    int unsigned not_passed = 0;
    outcome_range_t record;
    outcome_range_t records[$];
    string name = $sformatf("cell %0d job %0d (tag %04h, %s)", job.cell_id, job.index, job.tag,
                            job.kind);
    for (int unsigned r = 0; r < job.blocks; r++) begin
      addr_t report_addr = job.report_d[r].given ? job.report_d[r].addr : job.report_a[r].addr;
      logic [7:0] block_flags = u_sys_mem.peek(report_addr + 1);
      bit cut = block_flags[BF_ABORTED];
      outcome_range_t form_line = cut ? job.report_a[r] : job.report_d[r];
      if (!job.report_d[r].given && !job.report_a[r].given) begin
        sched_fail($sformatf("%s block %0d has no outcome lines", name, r));
        failures++;
        continue;
      end
      if (!form_line.given) begin
        sched_fail($sformatf("%s block %0d in form %s, which is not legal for it", name, r,
                             cut ? "a" : "d"));
        failures++;
        continue;
      end
      if (cut) begin
        aborted++;
        cut_blocks++;
        if (job.hard[r].given) begin
          outcome_range_t zeros = job.hard[r];
          foreach (zeros.bytes[b]) zeros.bytes[b] = 8'h00;
          failures += compare_range(zeros, $sformatf("%s block %0d hard bits (form a)", name, r));
        end
      end else begin
        if (form_line.pass == 0) not_passed++;
        if (job.hard[r].given)
          failures += compare_range(job.hard[r], $sformatf("%s block %0d hard bits", name, r));
      end
      failures += compare_range(form_line, $sformatf("%s block %0d report (form %s)", name, r,
                                                     cut ? "a" : "d"));
    end
    records = aborted > 0 ? job.record_some : job.record_all;
    if (records.size() == 0) begin
      sched_fail($sformatf("%s completion record form %s not legal", name, aborted > 0 ? "some" : "all"));
      failures++;
      continue;
    end
    record = records[0];
    foreach (records[k]) if (range_matches(records[k])) record = records[k];
    failures += compare_range(record, $sformatf("%s completion record", name));
    if (aborted > 0 && u_sys_mem.peek(record.addr + 8) != 8'(aborted + not_passed)) begin
      sched_fail($sformatf("%s record counts %0d blocks not passed, %0d cut and %0d failed", name,
                           u_sys_mem.peek(record.addr + 8), aborted, not_passed));
      failures++;
    end
  end
  return failures;
endfunction

// FIGURES
// A job misses when its record says DEADLINE or LATE, or when its completion address
// was taken at or after its deadline, which also counts misses in in-order mode.
function automatic void sched_misses(output int unsigned with_deadline, output int unsigned missed,
                                     output int unsigned exact_missed, output int closest);
  with_deadline = 0;
  missed = 0;
  exact_missed = 0;
  closest = 32'h7FFF_FFFF;
  foreach (sched_job_list[i]) begin
    sched_job_t job = sched_job_list[i];
    addr_t record = sched_cmpl_addr(job.cell_id, job.index);
    logic [7:0] status = u_sys_mem.peek(record + 2);
    logic [15:0] flags = {u_sys_mem.peek(record + 5), u_sys_mem.peek(record + 4)};
    int checker_job = u_sched_checker.job_of(job.cell_id, job.index);
    bit late_done = 0;
    if (!job.deadline_valid) continue;
    with_deadline++;
    if (checker_job >= 0 && u_sched_checker.jobs[checker_job].cmpl_cycle >= 0) begin
      int margin = u_sched_checker.signed_diff(
          job.deadline, u_sched_checker.time_at(u_sched_checker.jobs[checker_job].cmpl_cycle));
      late_done = margin <= 0;
      if (margin < closest) closest = margin;
    end
    if (status == ST_DEADLINE || flags[JF_LATE] || late_done) begin
      missed++;
      if (job.kind == "exact") exact_missed++;
    end
  end
endfunction

// Undecoded results of jobs that no ABORT write named. A block that was in its engine
// when the job became late is timed from that TIME change, and one that started later
// from its own start. The job's completion is timed from the later of that change and
// the last completion write of the job before it.
function automatic int check_preemption(output longint worst, output int unsigned measured,
                                        output longint worst_started,
                                        output int unsigned started_late);
  int failures = 0;
  worst = -1;
  measured = 0;
  worst_started = -1;
  started_late = 0;
  foreach (cut_results[i]) begin
    int unsigned position = int'(cut_results[i].idx);
    int index;
    longint late;
    longint latency;
    longint previous;
    bit software = 0;
    if (position >= u_sched_checker.cmpl_order.size()) continue;
    index = u_sched_checker.cmpl_order[position];
    if (!u_sched_checker.jobs[index].deadline_valid) continue;
    foreach (u_sched_checker.aborts[a])
    if (u_sched_checker.aborts[a].tag == u_sched_checker.jobs[index].tag) software = 1;
    if (software) continue;
    late = u_sched_checker.late_cycle(u_sched_checker.jobs[index].deadline,
                                      u_sched_checker.jobs[index].fetch_cycle, 0,
                                      cut_results[i].cycle + 1);
    if (late < 0) continue;
    if (cut_results[i].start > late) begin
      latency = cut_results[i].cycle - cut_results[i].start;
      started_late++;
      if (latency > worst_started) worst_started = latency;
    end else begin
      latency = cut_results[i].cycle - late;
      measured++;
      if (latency > worst) worst = latency;
    end
    if (latency > PREEMPT_BOUND + PREEMPT_TOLERANCE) begin
      sched_fail($sformatf(
                 "engine %0d free %0d cycles after tag %04h became late at cycle %0d (block started at %0d)",
                 cut_results[i].engine,
                 latency,
                 u_sched_checker.jobs[index].tag,
                 late,
                 cut_results[i].start
                 ));
      failures++;
    end
    previous = position > 0 ?
        u_sched_checker.jobs[u_sched_checker.cmpl_order[position-1]].cmpl_last_cycle : late;
    if (previous < late) previous = late;
    if (u_sched_checker.jobs[index].cmpl_cycle - previous > SCHED_DRAIN_BOUND) begin
      sched_fail($sformatf(
                 "tag %04h completed %0d cycles after it became late or its predecessor completed",
                 u_sched_checker.jobs[index].tag,
                 u_sched_checker.jobs[index].cmpl_cycle - previous
                 ));
      failures++;
    end
  end
  return failures;
endfunction

// HARQ images that expect.txt leaves out (jobs of class any, and every job of the slot
// tests) are not compared. Their writes still have to fall inside harq_allowed.txt.
function automatic void skip_uncompared_images(string expect_path);
  byte_mem_t expected;
  int unsigned skipped_jobs = 0;
  void'(load_bytes_file(expect_path, expected));
  foreach (sched_job_list[i]) begin
    addr_t base;
    addr_t limit;
    addr_t key;
    bit compared = 0;
    sched_harq_range(i, base, limit);
    key = base;
    if (expected.exists(key) || expected.next(key) != 0 && key < limit) compared = 1;
    if (compared) continue;
    skipped_jobs++;
    key = base;
    if (!u_harq_mem.written.exists(key) && u_harq_mem.written.next(key) == 0) continue;
    while (key < limit) begin
      addr_t next = key;
      bit more = u_harq_mem.written.next(next) != 0;
      if (!expected.exists(key)) u_harq_mem.written.delete(key);
      if (!more) break;
      key = next;
    end
  end
  if (skipped_jobs > 0) $display("cover: HARQ images of %0d jobs not compared", skipped_jobs);
endfunction

// SCHEDULING RUN
task automatic run_sched();
  int unsigned with_deadline;
  int unsigned missed;
  int unsigned exact_missed;
  int closest;
  int unsigned cut_blocks;
  int unsigned measured;
  int unsigned started_late;
  longint worst;
  longint worst_started;
  string expect_path = {vector_dir, "/expect.txt"};

  read_sched_config({vector_dir, "/config.txt"});
  sched_load();
  if (errors > 0) finish_run(1);
  $display("%s: %0d cells, jobs %0d/%0d/%0d/%0d, %0d commands, %0d engines", test_name, sched_cells,
           sched_jobs[0], sched_jobs[1], sched_jobs[2], sched_jobs[3], sched_commands.size(),
           ENGINES);

  assert_reset(8);
  #(QUARTER_PERIOD);
  rst_n = 1'b1;
  @(posedge clk);
  stream_enable = 1'b1;
  u_req_source.start();
  run_commands();
  wait_sched_completions();

  begin
    int unsigned idle_wait = 0;
    while (!(u_sys_mem.idle() && u_harq_mem.idle()) && idle_wait < DRAIN_CYCLES) begin
      @(posedge clk);
      idle_wait++;
    end
    if (idle_wait >= DRAIN_CYCLES) sched_fail("AXI transactions still open after the last completion");
  end

  errors += u_req_source.errors + u_req_source.check_end();
  errors += u_sched_checker.check_run();
  errors += check_sched_transfers();
  errors += check_sched_rings();
  errors += check_outcomes(cut_blocks);
  errors += check_preemption(worst, measured, worst_started, started_late);
  skip_uncompared_images(expect_path);
  errors += u_checker.check_memory(expect_path, u_sys_mem.mem, u_sys_mem.written,
                                   u_sys_mem.written_okay, u_harq_mem.mem, u_harq_mem.written);

  sched_misses(with_deadline, missed, exact_missed, closest);
  $display("sched source: %0d requests, %0d cancels (%0d before the stream, %0d in it, %0d after it), %0d beats at most after a cancel",
           u_req_source.requests_taken, u_req_source.cancels_taken,
           u_req_source.cancels_before_begin, u_req_source.cancels_mid_stream,
           u_req_source.cancels_after_end, u_req_source.cancel_beats_seen);
  $display("sched misses: %0d of %0d jobs with a deadline, %0d of them predicted on time, closest completion %0d ticks before its deadline",
           missed, with_deadline, exact_missed, closest);
  $display("sched preemption: %0d undecoded blocks timed, worst %0d cycles, bound %0d, %0d cut blocks in outcomes, %0d blocks started after the change, worst %0d cycles from their start",
           measured, worst, PREEMPT_BOUND, cut_blocks, started_late, worst_started);
  finish_run(0);
endtask
