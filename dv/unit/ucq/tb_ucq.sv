// Testbench of the UCI job queue with a memory model and a stub of the decode path.
module tb_ucq;
  import wz_pkg::*;
  import wz_uci_pkg::*;
  import wz_tb_pkg::*;

  localparam longint unsigned WATCHDOG = 3_000_000;

  // UCI REGISTERS
  localparam logic [11:0] R_ID = 12'hC00;
  localparam logic [11:0] R_CTRL = 12'hC04;
  localparam logic [11:0] R_STATUS = 12'hC08;
  localparam logic [11:0] R_RESTART = 12'hC0C;
  localparam logic [11:0] R_DESC_BASE_LO = 12'hC10;
  localparam logic [11:0] R_DESC_BASE_HI = 12'hC14;
  localparam logic [11:0] R_RING_LOG2 = 12'hC18;
  localparam logic [11:0] R_DESC_TAIL = 12'hC1C;
  localparam logic [11:0] R_DESC_HEAD = 12'hC20;
  localparam logic [11:0] R_CMPL_BASE_LO = 12'hC24;
  localparam logic [11:0] R_CMPL_BASE_HI = 12'hC28;
  localparam logic [11:0] R_CMPL_HEAD = 12'hC2C;
  localparam logic [11:0] R_CMPL_TAIL = 12'hC30;
  localparam logic [11:0] R_IRQ_STATUS = 12'hC40;
  localparam logic [11:0] R_IRQ_ENABLE = 12'hC44;
  localparam logic [11:0] R_FATAL_INDEX = 12'hC48;
  localparam logic [11:0] R_ABORT = 12'hC50;
  localparam logic [11:0] R_ABORT_STATUS = 12'hC54;
  localparam logic [11:0] R_DTX_THRESH = 12'hC60;
  localparam logic [11:0] R_CNT_DONE = 12'hC70;
  localparam logic [11:0] R_CNT_REJECTED = 12'hC74;
  localparam logic [11:0] R_CNT_BLOCKS = 12'hC78;
  localparam logic [11:0] R_CNT_CRC_FAIL = 12'hC7C;
  localparam logic [11:0] R_CNT_DTX = 12'hC80;

  localparam addr_t DESC_BASE = 48'h0045_6780_2000;
  localparam addr_t CMPL_BASE = 48'h0000_9900_0FA0;  // only 32-byte aligned

  localparam int unsigned ABORT_FOUND = 1;
  localparam int unsigned ABORT_CLOSING = 2;

  // CASES
  typedef struct {
    int unsigned idx;
    logic [7:0]  desc[64];
    bit          desc_err;
    bit          accepted;
    logic [7:0]  status;
    int unsigned gate;
    int unsigned abort_plan;
    bit          cmpl_fail;
    logic [7:0]  record[32];
    int unsigned job[11];     // two_seg filler a log_n k crc11 pc pc_wm rm e t
    longint      done[11];    // written dtx crc_fail llr_err aborted out_err bits m0 m1 mag0 mag1
  } job_case_t;

  typedef struct {
    int unsigned log2;
    int          reset_after;
    int unsigned first;         // position in the case list
    int unsigned count;
    longint      cnt_done;
    longint      cnt_rejected;
    longint      cnt_blocks;
    longint      cnt_crc_fail;
    longint      cnt_dtx;
    logic [5:0]  irq;
  } group_case_t;

  job_case_t cases[$];
  group_case_t groups[$];

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge

  always #1ns clk = ~clk;

  // DUT AND NEIGHBOURS
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  axi_sys_req_t axi_req;
  axi_sys_rsp_t axi_rsp;
  wz_uci_job_t job;
  logic job_valid;
  logic job_ready;
  wz_uci_slot_state_t slots;
  logic [DTX_THR_W-1:0] dtx_thresh;
  wz_uci_done_t done;
  logic done_valid;
  logic done_ready;
  logic irq;

  wz_apb_master u_apb (
      .clk  (clk),
      .rst_n(rst_n),
      .req_o(apb_req),
      .rsp_i(apb_rsp)
  );

  wz_ucq dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .axi_req_o   (axi_req),
      .axi_rsp_i   (axi_rsp),
      .job_o       (job),
      .job_valid_o (job_valid),
      .job_ready_i (job_ready),
      .slots_o     (slots),
      .dtx_thresh_o(dtx_thresh),
      .done_i      (done),
      .done_valid_i(done_valid),
      .done_ready_o(done_ready),
      .irq_o       (irq)
  );

  wz_axi_mem #(
      .NAME("sys")
  ) u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(axi_req),
      .rsp_o(axi_rsp)
  );

  // RESULTS
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(string what, logic [63:0] got, logic [63:0] want);
    if (got === want) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: got 0x%0h, expected 0x%0h", what, got, want);
    end
  endtask

  task automatic fail(string what);
    failed++;
    $display("FAIL %s at cycle %0d", what, cycle);
  endtask

  initial begin
    wait (cycle == WATCHDOG);
    $display("watchdog: test still running after %0d cycles", WATCHDOG);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  // CASE FILE
  function automatic void hex_bytes(string text, ref logic [7:0] data[], input int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      data[i] = 8'(hex_nibble(text[2*i]) * 16 + hex_nibble(text[2*i+1]));
    end
  endfunction

  task automatic load_cases(string path);
    int fd;
    string line;
    string kind;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("case file %s missing", path));
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (skip_line(line)) continue;
      void'($sscanf(line, "%s", kind));
      if (kind == "group") begin
        group_case_t g;
        void'($sscanf(line, "group %d %d %d", g.log2, g.reset_after, g.count));
        g.first = cases.size();
        groups.push_back(g);
      end else if (kind == "end") begin
        void'($sscanf(
            line,
            "end %d %d %d %d %d %h",
            groups[$].cnt_done,
            groups[$].cnt_rejected,
            groups[$].cnt_blocks,
            groups[$].cnt_crc_fail,
            groups[$].cnt_dtx,
            groups[$].irq
        ));
      end else begin
        job_case_t c;
        string desc_text;
        string record_text;
        int unsigned flags[6];
        int unsigned f[11];
        longint d[11];
        logic [7:0] bytes[];
        int n;
        n = $sscanf(
            line,
            "job %d %s %d %d %h %d %d %d %s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
            c.idx,
            desc_text,
            flags[0],
            flags[1],
            flags[2],
            flags[3],
            flags[4],
            flags[5],
            record_text,
            f[0],
            f[1],
            f[2],
            f[3],
            f[4],
            f[5],
            f[6],
            f[7],
            f[8],
            f[9],
            f[10],
            d[0],
            d[1],
            d[2],
            d[3],
            d[4],
            d[5],
            d[6],
            d[7],
            d[8],
            d[9],
            d[10]
        );
        if (n != 31) fail($sformatf("malformed case line '%s'", line));
        c.desc_err = flags[0][0];
        c.accepted = flags[1][0];
        c.status = 8'(flags[2]);
        c.gate = flags[3];
        c.abort_plan = flags[4];
        c.cmpl_fail = flags[5][0];
        foreach (f[i]) c.job[i] = f[i];
        foreach (d[i]) c.done[i] = d[i];
        bytes = new[64];
        hex_bytes(desc_text, bytes, 64);
        foreach (c.desc[i]) c.desc[i] = bytes[i];
        hex_bytes(record_text, bytes, 32);
        foreach (c.record[i]) c.record[i] = bytes[i];
        cases.push_back(c);
      end
    end
    $fclose(fd);
  endtask

  // RUN STATE
  // Jobs of the running group by ring index, and what the monitors saw of them.
  job_case_t run_jobs[int unsigned];
  int unsigned ring_size = 2;
  int unsigned fetch_count = 0;
  int unsigned cmpl_count = 0;  // completions written with OKAY
  int unsigned issue_next = 0;
  int unsigned occupant[UCI_SLOTS];
  bit validated[int unsigned];
  bit accepted_of[int unsigned];  // every job since reset, for the issue order
  bit abort_done[int unsigned];
  bit cmpl_failed[int unsigned];
  bit halt_seen = 0;
  int unsigned halt_index = 0;
  int unsigned aw_count = 0;
  int unsigned read_seen = 0;  // read log entries checked
  addr_t aw_addr_q[$];
  int unsigned issued[$];
  logic [UCI_SLOTS-1:0] busy_seen = '0;
  logic [UCI_SLOTS-1:0] ready_seen = '0;

  function automatic bit known(int unsigned index);
    return run_jobs.exists(index);
  endfunction

  // Validation is not a port of the queue, so the bench reads it from the table.
  function automatic logic [UCI_SLOTS-1:0] ready_vector();
    logic [UCI_SLOTS-1:0] ready;
    for (int s = 0; s < UCI_SLOTS; s++) ready[s] = dut.table_q[s].ready;
    return ready;
  endfunction

  // Fields of the job the path should get, from the descriptor and the model's code
  task automatic check_job(int unsigned index);
    job_case_t c;
    addr_t llr_addr;
    addr_t payload_addr;
    c = run_jobs[index];
    for (int i = 0; i < 6; i++) begin
      llr_addr[8*i+:8] = c.desc[16+i];
      payload_addr[8*i+:8] = c.desc[24+i];
    end
    check($sformatf("job %0d two_seg filler a", index), {
          16'(job.two_seg), 16'(job.filler), 32'(job.a)}, {
          16'(c.job[0]), 16'(c.job[1]), 32'(c.job[2])});
    check(
        $sformatf("job %0d log_n k crc11 pc pc_wm", index), {
        8'(job.code.log_n), 16'(job.code.k), 8'(job.code.crc11), 8'(job.code.pc), 8'(job.code.pc_wm)
        }, {8'(c.job[3]), 16'(c.job[4]), 8'(c.job[5]), 8'(c.job[6]), 8'(c.job[7])});
    check($sformatf("job %0d rm e t", index), {16'(job.code.rm), 16'(job.code.e), 16'(job.code.t)},
          {16'(c.job[8]), 16'(c.job[9]), 16'(c.job[10])});
    check($sformatf("job %0d llr_addr", index), 64'(job.llr_addr), 64'(llr_addr));
    check($sformatf("job %0d payload_addr", index), 64'(job.payload_addr), 64'(payload_addr));
  endtask

  // SLOT, ISSUE, READ AND COMPLETION MONITOR
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_count = 0;
      cmpl_count  = 0;
      issue_next  = 0;
      busy_seen   = '0;
      ready_seen  = '0;
      halt_seen   = 0;
      validated.delete();
      accepted_of.delete();
      abort_done.delete();
      cmpl_failed.delete();
      aw_addr_q.delete();
      issued.delete();
    end else begin
      logic [UCI_SLOTS-1:0] ready;
      ready = ready_vector();
      for (int unsigned s = 0; s < UCI_SLOTS; s++) begin
        if (slots.busy[s] && !busy_seen[s]) begin
          if (fetch_count % UCI_SLOTS != s)
            fail($sformatf("job %0d fetched into slot %0d", fetch_count, s));
          if (!known(fetch_count)) fail($sformatf("job %0d fetched but never posted", fetch_count));
          occupant[s] = fetch_count;
          fetch_count++;
        end
        if (ready[s] && !ready_seen[s]) validated[occupant[s]] = 1;
        if (slots.abort[s] && !slots.busy[s]) fail($sformatf("abort flag of free slot %0d", s));
      end
      busy_seen  = slots.busy;
      ready_seen = ready;

      // accepted jobs only, in ring order
      if (job_valid && job_ready) begin
        while (accepted_of.exists(issue_next) && !accepted_of[issue_next]) issue_next++;
        check("job index", 64'(job.idx), 64'(issue_next & 16'hFFFF));
        check("job slot", 64'(job.slot), 64'(issue_next % UCI_SLOTS));
        if (!known(issue_next) || !run_jobs[issue_next].accepted)
          fail($sformatf("job %0d handed to the path but not accepted", issue_next));
        else check_job(issue_next);
        issued.push_back(issue_next);
        issue_next++;
      end

      // descriptor reads only, one burst of four beats per fetched job
      while (read_seen < u_mem.read_log.size()) begin
        write_rec_t read;
        read = u_mem.read_log[read_seen];
        if (read.addr < DESC_BASE || read.addr >= DESC_BASE + addr_t'(64 * ring_size) ||
            read.addr[5:0] != '0 || read.beats != 4)
          fail($sformatf(
               "read of %0d beats at 0x%012h is not a descriptor read", read.beats, read.addr));
        read_seen++;
      end

      // completion writes
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        aw_addr_q.push_back(axi_req.aw.addr);
        aw_count++;
        check("completion burst length", 64'(axi_req.aw.len), 64'd1);
      end
      if (axi_req.b_ready && axi_rsp.b_valid) begin
        addr_t addr;
        int unsigned index;
        addr  = aw_addr_q.pop_front();
        index = cmpl_count;
        if (!known(index)) begin
          fail($sformatf("completion at 0x%012h with no job %0d", addr, index));
        end else begin
          check($sformatf("job %0d completion address", index), 64'(addr),
                64'(CMPL_BASE + addr_t'(32 * (index % ring_size))));
          for (int unsigned i = 0; i < 32; i++) begin
            logic [7:0] got;
            got = u_mem.peek(addr + addr_t'(i));
            if (got !== run_jobs[index].record[i]) begin
              fail($sformatf(
                   "job %0d completion byte %0d: got 0x%02h, expected 0x%02h",
                   index,
                   i,
                   got,
                   run_jobs[index].record[i]
                   ));
            end else begin
              passed++;
            end
          end
          if (run_jobs[index].accepted && !validated.exists(index))
            fail($sformatf("job %0d completed before it was seen validated", index));
          if (axi_rsp.b.resp == RESP_OKAY) begin
            if (run_jobs[index].cmpl_fail && !cmpl_failed.exists(index))
              fail($sformatf("job %0d completion written though its write failed", index));
            cmpl_count++;
          end else begin
            if (!run_jobs[index].cmpl_fail || cmpl_failed.exists(index))
              fail($sformatf("job %0d completion write error not planned", index));
            cmpl_failed[index] = 1;
            halt_seen = 1;
            halt_index = index;
          end
        end
      end
    end
  end

  // PATH STUB
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_ready <= 1'b0;
    else job_ready <= ($urandom_range(0, 2) != 0);
  end

  // One done record per issued job, after a random delay and after its gate
  // job is validated and aborted as planned.
  typedef enum {
    D_IDLE,
    D_WAIT,
    D_DRIVE
  } done_state_e;

  done_state_e done_state = D_IDLE;
  longint done_time;
  int unsigned done_index;

  function automatic bit gate_open(int unsigned index);
    int unsigned gate;
    gate = run_jobs[index].gate;
    if (!validated.exists(gate)) return 0;
    if (known(gate) && run_jobs[gate].abort_plan == ABORT_FOUND && !abort_done.exists(gate))
      return 0;
    if (run_jobs[index].abort_plan == ABORT_CLOSING && cmpl_count != index) return 0;
    return 1;
  endfunction

  function automatic wz_uci_done_t done_record(int unsigned index);
    wz_uci_done_t d;
    longint p[11];
    p = run_jobs[index].done;
    d = '0;
    d.slot = UCI_SLOT_W'(index);
    d.dtx = 2'(p[1]);
    d.crc_fail = 2'(p[2]);
    d.llr_err = p[3][0];
    d.aborted = p[4][0];
    d.out_err = p[5][0];
    d.bits_written = UCI_A_W'(p[6]);
    d.metric[0] = POL_PM_W'(p[7]);
    d.metric[1] = POL_PM_W'(p[8]);
    d.mag_sum[0] = UCI_MAG_W'(p[9]);
    d.mag_sum[1] = UCI_MAG_W'(p[10]);
    return d;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done <= '0;
      done_state = D_IDLE;
    end else begin
      case (done_state)
        D_IDLE: begin
          if (issued.size() > 0) begin
            done_index = issued.pop_front();
            done_time  = cycle + longint'($urandom_range(0, 60));
            done_state = D_WAIT;
          end
        end
        D_WAIT: begin
          if (cycle >= done_time && gate_open(done_index)) begin
            if (run_jobs[done_index].abort_plan == ABORT_CLOSING) u_mem.hold_writes = 1;
            if (run_jobs[done_index].abort_plan == ABORT_FOUND &&
                !slots.abort[done_index%UCI_SLOTS])
              fail($sformatf("job %0d aborted but its slot shows no abort", done_index));
            done_valid <= 1'b1;
            done <= done_record(done_index);
            done_state = D_DRIVE;
          end
        end
        default: begin
          if (done_ready) begin
            done_valid <= 1'b0;
            done_state = D_IDLE;
          end
        end
      endcase
    end
  end

  // SOFTWARE
  logic [31:0] value;

  task automatic expect_reg(logic [11:0] addr, logic [31:0] want, string what = "");
    u_apb.apb_read(addr, value);
    check($sformatf("register 0x%03h %s", addr, what), 64'(value), 64'(want));
  endtask

  task automatic place(int unsigned index);
    addr_t addr;
    addr = DESC_BASE + addr_t'(64 * (index % ring_size));
    for (int unsigned i = 0; i < 64; i++) u_mem.mem[addr+addr_t'(i)] = run_jobs[index].desc[i];
    if (run_jobs[index].desc_err) u_mem.faults.push_back(addr + addr_t'(16 * $urandom_range(0, 3)));
    if (run_jobs[index].cmpl_fail)
      u_mem.faults.push_back(CMPL_BASE + addr_t'(32 * (index % ring_size)));
  endtask

  task automatic program_rings();
    u_apb.apb_write(R_DESC_BASE_LO, DESC_BASE[31:0] | 32'h3F);
    u_apb.apb_write(R_DESC_BASE_HI, 32'(DESC_BASE[47:32]) | 32'h1234_0000);
    u_apb.apb_write(R_CMPL_BASE_LO, CMPL_BASE[31:0] | 32'h1F);
    u_apb.apb_write(R_CMPL_BASE_HI, 32'(CMPL_BASE[47:32]));
    u_apb.apb_write(R_CTRL, 32'h1);
    expect_reg(R_DESC_BASE_LO, DESC_BASE[31:0]);
    expect_reg(R_DESC_BASE_HI, 32'(DESC_BASE[47:32]));
    expect_reg(R_CMPL_BASE_LO, CMPL_BASE[31:0]);
  endtask

  // Halt on a failed completion write, checks while halted and the restart.
  task automatic handle_halt();
    logic [31:0] head_before;
    int unsigned aw_before;
    halt_seen = 0;
    u_apb.apb_read(R_DESC_HEAD, head_before);
    aw_before = aw_count;
    repeat (200) @(negedge clk);
    u_apb.apb_read(R_STATUS, value);
    check("RUNNING and HALTED while halted", 64'(value[1:0]), 64'b10);
    expect_reg(R_FATAL_INDEX, halt_index);
    u_apb.apb_read(R_IRQ_STATUS, value);
    check("FATAL cause", 64'(value[2]), 64'd1);
    expect_reg(R_DESC_HEAD, head_before, "no fetch while halted");
    check("no completion while halted", 64'(aw_count), 64'(aw_before));
    check("done records taken while halted", 64'(done_ready), 64'd1);
    u_apb.apb_write(R_RESTART, 32'h1);
  endtask

  task automatic post_and_retire(int unsigned first, int unsigned count, int reset_after);
    int unsigned posted;
    int unsigned consumed;
    posted   = first;
    consumed = first;
    while (consumed != first + count) begin
      if (reset_after >= 0 && cmpl_count >= first + reset_after) return;
      if (halt_seen) handle_halt();
      while (posted < first + count && posted - consumed < ring_size) begin
        place(posted);
        posted++;
        u_apb.apb_write(R_DESC_TAIL, 32'(posted & 16'hFFFF));
      end
      u_apb.apb_read(R_CMPL_HEAD, value);
      if (value[15:0] != 16'(consumed)) begin
        consumed = consumed + 32'(16'(value[15:0] - 16'(consumed)));
        u_apb.apb_write(R_CMPL_TAIL, value);
      end
      repeat ($urandom_range(0, 20)) @(negedge clk);
    end
  endtask

  // Abort requests in ring order, each once its job is validated
  task automatic run_aborts(int unsigned first, int unsigned count);
    for (int unsigned index = first; index < first + count; index++) begin
      job_case_t c;
      c = run_jobs[index];
      if (c.abort_plan == ABORT_FOUND) begin
        while (!validated.exists(index)) @(negedge clk);
        repeat ($urandom_range(0, 5)) @(negedge clk);
        u_apb.apb_write(R_ABORT, 32'h8000_0000 | {16'h0, c.desc[1], c.desc[0]});
        expect_reg(R_ABORT_STATUS, 32'h1, $sformatf("abort of job %0d found", index));
        check($sformatf("abort flag of job %0d", index), 64'(slots.abort[index%UCI_SLOTS]), 64'd1);
        u_apb.apb_write(R_ABORT, 32'h8000_0000 | {16'h0, c.desc[1], c.desc[0]});
        expect_reg(R_ABORT_STATUS, 32'h1, $sformatf("second abort of job %0d", index));
        u_apb.apb_write(R_ABORT, 32'h8000_FFFF);
        expect_reg(R_ABORT_STATUS, 32'h2, "abort of an unknown tag");
        u_apb.apb_write(R_ABORT, {16'h0, c.desc[1], c.desc[0]});
        expect_reg(R_ABORT_STATUS, 32'h2, "write without go bit");
        abort_done[index] = 1;
      end else if (c.abort_plan == ABORT_CLOSING) begin
        while (!(slots.closing[index%UCI_SLOTS] && occupant[index%UCI_SLOTS] == index &&
                 u_mem.hold_writes))
        @(negedge clk);
        u_apb.apb_write(R_ABORT, 32'h8000_0000 | {16'h0, c.desc[1], c.desc[0]});
        expect_reg(R_ABORT_STATUS, 32'h2, $sformatf("abort of closing job %0d ignored", index));
        check($sformatf("no abort flag on closing job %0d", index),
              64'(slots.abort[index%UCI_SLOTS]), 64'd0);
        u_mem.hold_writes = 0;
      end
    end
  endtask

  // Registers, causes and irq at the end of a group
  task automatic end_checks(group_case_t g, int unsigned end_index);
    int unsigned limit;
    limit = 0;
    do begin
      u_apb.apb_read(R_STATUS, value);
      limit++;
    end while (value != 32'h5 && limit < 200);
    check("status at group end", 64'(value), 64'h5);
    expect_reg(R_DESC_HEAD, end_index & 16'hFFFF);
    expect_reg(R_CMPL_HEAD, end_index & 16'hFFFF);
    expect_reg(R_CNT_DONE, 32'(g.cnt_done));
    expect_reg(R_CNT_REJECTED, 32'(g.cnt_rejected));
    expect_reg(R_CNT_BLOCKS, 32'(g.cnt_blocks));
    expect_reg(R_CNT_CRC_FAIL, 32'(g.cnt_crc_fail));
    expect_reg(R_CNT_DTX, 32'(g.cnt_dtx));
    expect_reg(R_IRQ_STATUS, {26'd0, g.irq[5:1], 1'b0});
    check("irq with causes disabled", 64'(irq), 64'd0);
    check("R channel never held", 64'(u_mem.r_backpressure), 64'd0);

    u_apb.apb_write(R_IRQ_ENABLE, 32'h3F);
    expect_reg(R_IRQ_ENABLE, 32'h3E);
    repeat (2) @(negedge clk);
    check("irq with causes enabled", 64'(irq), 64'(g.irq[5:1] != 0));
    u_apb.apb_write(R_IRQ_STATUS, 32'h3F);
    expect_reg(R_IRQ_STATUS, 32'h0, "after write-one-to-clear");
    repeat (2) @(negedge clk);
    check("irq after clearing", 64'(irq), 64'd0);
    u_apb.apb_write(R_IRQ_ENABLE, 32'h0);

    // completion level
    u_apb.apb_write(R_CTRL, 32'h3);
    u_apb.apb_write(R_CMPL_TAIL, 32'((end_index - 1) & 16'hFFFF));
    expect_reg(R_IRQ_STATUS, 32'h1, "CMPL level");
    repeat (2) @(negedge clk);
    check("irq on CMPL with CMPL_IE", 64'(irq), 64'd1);
    u_apb.apb_write(R_CMPL_TAIL, 32'(end_index & 16'hFFFF));
    repeat (2) @(negedge clk);
    check("irq after the tail catches up", 64'(irq), 64'd0);
    u_apb.apb_write(R_CTRL, 32'h1);
  endtask

  task automatic dtx_thresh_checks();
    logic [31:0] pick;
    pick = $urandom();
    u_apb.apb_write(R_DTX_THRESH, pick);
    expect_reg(R_DTX_THRESH, {25'd0, pick[6:0]}, "DTX threshold");
    check("DTX threshold to the path", 64'(dtx_thresh), 64'(pick[6:0]));
  endtask

  task automatic reset_checks();
    logic [11:0] zero_regs[$] = '{
        R_CTRL,
        R_DESC_BASE_LO,
        R_DESC_BASE_HI,
        R_RING_LOG2,
        R_DESC_TAIL,
        R_DESC_HEAD,
        R_CMPL_BASE_LO,
        R_CMPL_BASE_HI,
        R_CMPL_HEAD,
        R_CMPL_TAIL,
        R_IRQ_STATUS,
        R_IRQ_ENABLE,
        R_FATAL_INDEX,
        R_ABORT_STATUS,
        R_DTX_THRESH,
        R_CNT_DONE,
        R_CNT_REJECTED,
        R_CNT_BLOCKS,
        R_CNT_CRC_FAIL,
        R_CNT_DTX,
        12'hC84,
        12'hC64,
        12'hFFC
    };
    expect_reg(R_STATUS, 32'h4, "after reset");
    foreach (zero_regs[i]) expect_reg(zero_regs[i], 32'h0, "after reset");
    check("irq after reset", 64'(irq), 64'd0);
    check("DTX threshold after reset", 64'(dtx_thresh), 64'd0);
  endtask

  // Reset while jobs are in flight. It is released just after a clock edge so
  // that the next APB setup phase falls in the first cycle out of reset.
  task automatic mid_traffic_reset();
    @(negedge clk);
    rst_n = 1'b0;
    u_mem.hold_writes = 0;
    u_mem.faults.delete();
    repeat (3) @(negedge clk);
    check("pready in reset", 64'(apb_rsp.pready), 64'd0);
    check("AXI valid and ready in reset", 64'({
          axi_req.ar_valid, axi_req.r_ready, axi_req.aw_valid, axi_req.w_valid, axi_req.b_ready}),
          64'd0);
    check("job and done handshakes in reset", 64'({job_valid, done_ready}), 64'd0);
    check("slot state in reset", 64'(slots), 64'd0);
    check("irq in reset", 64'(irq), 64'd0);
    @(posedge clk);
    #0.2ns rst_n = 1'b1;
    read_seen = u_mem.read_log.size();
    fork
      begin
        u_apb.apb_read(R_ID, value);
        check("UCI_ID read in the first cycle out of reset", 64'(value), 64'h575A_C100);
      end
      begin
        @(posedge clk);
        #0.1ns;
        check("setup phase in the first cycle out of reset", 64'({apb_req.psel, apb_req.penable}),
              64'b10);
        @(posedge clk);
        #0.1ns;
        check("PREADY in the access phase after it", 64'({apb_req.penable, apb_rsp.pready}),
              64'b11);
      end
    join
    reset_checks();
  endtask

  // SEQUENCE
  initial begin
    string path;
    int unsigned index;
    done_valid = 1'b0;
    done = '0;
    if (!$value$plusargs("cases=%s", path)) path = "cases.txt";
    load_cases(path);

    #100ps rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check("reset pready", 64'(apb_rsp.pready), 0);
    check("reset AXI", 64'({axi_req.ar_valid, axi_req.aw_valid, axi_req.w_valid}), 0);
    @(posedge clk);
    #0.2ns rst_n = 1'b1;
    expect_reg(R_ID, 32'h575A_C100, "in the first cycle out of reset");
    reset_checks();
    u_mem.configure(5, 100, 80);
    u_mem.id_map.push_back('{base: '0, limit: '1, read_id: SYS_ID_UCQ, write_id: SYS_ID_UCQ});
    program_rings();

    index = 0;
    foreach (groups[n]) begin
      group_case_t g;
      g = groups[n];
      run_jobs.delete();
      for (int unsigned i = 0; i < g.count; i++) begin
        run_jobs[cases[g.first+i].idx] = cases[g.first+i];
        accepted_of[cases[g.first+i].idx] = cases[g.first+i].accepted;
      end
      index = cases[g.first].idx;
      ring_size = (g.log2 == 0 || g.log2 > 12) ? 2 : (1 << g.log2);
      u_apb.apb_write(R_RING_LOG2, g.log2);
      dtx_thresh_checks();
      $display("group %0d: %0d jobs from index %0d, ring of %0d", n, g.count, index, ring_size);
      if (g.reset_after >= 0) begin
        fork
          run_aborts(index, g.count);
        join_none
        post_and_retire(index, g.count, g.reset_after);
        disable fork;
        mid_traffic_reset();
        run_jobs.delete();
        program_rings();
        continue;
      end
      fork
        run_aborts(index, g.count);
        post_and_retire(index, g.count, -1);
      join
      end_checks(g, index + g.count);
    end

    repeat (20) @(negedge clk);
    failed += u_apb.errors + u_mem.errors;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
