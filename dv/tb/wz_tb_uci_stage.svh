// UCI REQUESTS TIMED BY JOB PROGRESS
typedef struct {
  logic [15:0] tag;
  string       stage;  // decode, payload, unknown or done
  int unsigned job;    // job whose progress times the request
  int unsigned beats;  // LLR beats the job reads
} uci_stage_abort_t;

uci_stage_abort_t uci_stage_aborts[$];
int unsigned uci_reset_completions = 0;  // reset once this many UCI completions are written
longint uci_payload_aw_cycle[int];  // first payload burst accepted, per job
longint uci_cmpl_aw_cycle[int];  // first completion burst accepted, per job
bit uci_abort_busy = 0;

function automatic void read_uci_stage_config(string key, string value, string line);
  uci_stage_abort_t request;
  case (key)
    "uci_stage_abort": begin
      if ($sscanf(
              line,
              "uci_stage_abort %h %s %d %d",
              request.tag,
              request.stage,
              request.job,
              request.beats
          ) == 4)
        uci_stage_aborts.push_back(request);
      else begin
        $display("ERROR malformed config line '%s'", line);
        errors++;
      end
    end
    "uci_reset_completions": uci_reset_completions = value.atoi();
    default: ;
  endcase
endfunction

// Progress monitor
always @(posedge clk) begin
  if (rst_n && uci_active && sys_req.aw_valid && sys_rsp.aw_ready) begin
    foreach (u_uci_checker.jobs[index]) begin
      if (!uci_payload_aw_cycle.exists(
              index
          ) && u_uci_checker.accepted(
              index
          ) && sys_req.aw.addr >= u_uci_checker.jobs[index].payload_addr &&
              sys_req.aw.addr < u_uci_checker.payload_limit(
              index
          ))
        uci_payload_aw_cycle[index] = cycle;
      if (!uci_cmpl_aw_cycle.exists(index) && sys_req.aw.addr == u_uci_checker.entry_addr(index))
        uci_cmpl_aw_cycle[index] = cycle;
    end
  end
end

function automatic int unsigned uci_llr_beats_requested(int index);
  int unsigned total = 0;
  foreach (u_sys_mem.read_log[i]) begin
    if (u_sys_mem.read_log[i].addr >= u_uci_checker.jobs[index].llr_addr &&
        u_sys_mem.read_log[i].addr < u_uci_checker.llr_limit(
            index
        ))
      total += u_sys_mem.read_log[i].beats;
  end
  return total;
endfunction

// UCI ABORTS AT JOB STAGES
// An abort that finds its job must land before the job's completion starts. A payload
// abort holds the system write channel from the job's first payload burst until after
// UCI_ABORT_STATUS is read, so no completion can start in between.
task automatic uci_stage_abort(uci_stage_abort_t request);
  int unsigned job = request.job;
  bit found = request.stage == "decode" || request.stage == "payload";
  if (job >= u_uci_checker.jobs.size()) begin
    fail($sformatf("UCI abort timed by job %0d of %0d", job, u_uci_checker.jobs.size()));
    return;
  end

  // Trigger
  case (request.stage)
    "decode": begin
      while (uci_llr_beats_requested(job) < request.beats && !aborting) wait_cycles(16);
      wait_cycles(sys_lat_max + 64);
    end
    "payload": while (!uci_payload_aw_cycle.exists(job) && !aborting) @(posedge clk);
    "unknown": while (uci_llr_beats_requested(job) == 0 && !aborting) wait_cycles(4);
    "done": begin
      while (u_uci_checker.completions_written(u_sys_mem.write_log) <= job &&
             !aborting) wait_cycles(16);
    end
    default: begin
      fail($sformatf("unknown UCI abort stage '%s'", request.stage));
      return;
    end
  endcase
  if (aborting) return;
  if (request.stage == "payload") u_sys_mem.hold_writes = 1;

  // Abort
  while (uci_abort_busy && !aborting) @(posedge clk);
  uci_abort_busy = 1;
  if (found && uci_cmpl_aw_cycle.exists(job))
    fail($sformatf(
         "UCI abort at the %s of job %0d came after its completion started", request.stage, job));
  if (request.stage == "decode" && u_uci_checker.jobs[job].c == 1 && uci_payload_aw_cycle.exists(
          job
      ))
    fail($sformatf("UCI abort at the decode of job %0d came after its payload started", job));
  $display("UCI abort of tag 0x%04h at the %s of job %0d, cycle %0d, %0d LLR beats requested, %s",
           request.tag, request.stage, job, cycle, uci_llr_beats_requested(job),
           uci_payload_aw_cycle.exists(job) ? "payload started" : "no payload burst yet");
  reg_write(REG_UCI_ABORT, {1'b1, 15'h0, request.tag});
  reg_expect(REG_UCI_ABORT_STATUS, 32'h3, found ? 32'h1 : 32'h2, $sformatf(
             "UCI_ABORT_STATUS after the abort of tag 0x%04h", request.tag));
  uci_abort_busy = 0;

  if (request.stage == "payload") begin
    wait_cycles(64);
    if (uci_cmpl_aw_cycle.exists(job))
      fail($sformatf("completion of job %0d started while its payload writes were held", job));
    u_sys_mem.hold_writes = 0;
  end
endtask

task automatic run_uci_stage_aborts();
  if (!uci_active || uci_stage_aborts.size() == 0) return;
  uci_payload_aw_cycle.delete();
  uci_cmpl_aw_cycle.delete();
  reg_expect(REG_UCI_ABORT_STATUS, 32'h3, 32'h0, "UCI_ABORT_STATUS before the first abort");
  for (int i = 0; i < uci_stage_aborts.size(); i++) begin
    automatic uci_stage_abort_t request = uci_stage_aborts[i];
    fork
      uci_stage_abort(request);
    join_none
  end
  wait fork;
endtask

// UCI RESET
task automatic wait_uci_reset_trigger();
  while (!run_done && u_uci_checker.completions_written(
      u_sys_mem.write_log
  ) < uci_reset_completions)
    @(posedge clk);
  $display("%0d UCI completions written", u_uci_checker.completions_written(u_sys_mem.write_log));
endtask

// After the reset the block must stay silent on the system port until its rings are
// programmed again, so nothing of a job from before the reset reaches memory.
task automatic check_uci_after_reset();
  int unsigned span = 4 * sys_lat_max + 2000;
  int unsigned busy = 0;
  repeat (span) begin
    @(posedge clk);
    if (sys_req.ar_valid || sys_req.aw_valid || sys_req.w_valid) busy++;
  end
  if (busy > 0)
    fail($sformatf(
         "%0d cycles of system port requests in the %0d cycles after the reset", busy, span));
  if (irq) fail("irq high after the reset");
  reg_expect(REG_UCI_STATUS, 32'h0000_0077, 32'h0000_0004, "UCI_STATUS after the reset");
  reg_expect(REG_UCI_DESC_HEAD, 32'h0000_FFFF, 32'h0, "UCI_DESC_HEAD after the reset");
  reg_expect(REG_UCI_CMPL_HEAD, 32'h0000_FFFF, 32'h0, "UCI_CMPL_HEAD after the reset");
  reg_expect(REG_UCI_CNT_DONE, 32'hFFFF_FFFF, 32'h0, "UCI_CNT_DONE after the reset");
  reg_expect(REG_UCI_IRQ_STATUS, 32'h0000_003F, 32'h0, "UCI_IRQ_STATUS after the reset");
  $display("system port quiet for %0d cycles after the reset", span);
endtask
