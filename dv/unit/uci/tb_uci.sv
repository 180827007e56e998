// Subsystem testbench of wz_uci: jobs from the model through the register page, the system port and memory.
module tb_uci;
  import wz_pkg::*;
  import wz_uci_pkg::*;
  import wz_tb_pkg::*;

  localparam longint WATCHDOG = 400_000;

  // UCI REGISTERS
  localparam logic [11:0] R_ID = 12'hC00;
  localparam logic [11:0] R_CTRL = 12'hC04;
  localparam logic [11:0] R_STATUS = 12'hC08;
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
  localparam logic [11:0] R_DTX_THRESH = 12'hC60;
  localparam logic [11:0] R_CNT_DONE = 12'hC70;
  localparam logic [11:0] R_CNT_REJECTED = 12'hC74;
  localparam logic [11:0] R_CNT_BLOCKS = 12'hC78;
  localparam logic [11:0] R_CNT_CRC_FAIL = 12'hC7C;
  localparam logic [11:0] R_CNT_DTX = 12'hC80;

  // CASES
  typedef struct {
    int unsigned index;
    int unsigned batch;
    addr_t       llr_addr;
    int unsigned llr_bytes;
    int unsigned llr_beats;
    addr_t       payload_addr;
    logic [7:0]  record[32];
    logic [7:0]  payload[$];
    addr_t       llr_faults[$];  // beats answered with SLVERR
    bit          out_fault;      // the first payload burst answered with SLVERR
    bit          abort;          // aborted while queued
    int          hold;           // job whose LLR reads wait until the abort is found
  } job_case_t;

  job_case_t jobs[$];
  int unsigned ring_log2;
  addr_t desc_base;
  addr_t cmpl_base;
  int unsigned dtx_threshold;
  int unsigned exp_done;
  int unsigned exp_rejected;
  int unsigned exp_blocks;
  int unsigned exp_crc_fail;
  int unsigned exp_dtx;
  logic [31:0] exp_irq;
  bit reach[string];  // cases the run must reach

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge

  always #1ns clk = ~clk;

  // DUT, SYSTEM PORT AND MEMORY
  // The UCI requesters sit at their own indices of an arbiter with the
  // other five ports idle, as in wz_top.
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  axi_sys_req_t [SYS_REQUESTERS-1:0] sys_req;
  axi_sys_rsp_t [SYS_REQUESTERS-1:0] sys_rsp;
  axi_sys_req_t mem_req;
  axi_sys_rsp_t mem_rsp;
  logic busy;
  logic irq;

  wz_apb_master u_apb (
      .clk  (clk),
      .rst_n(rst_n),
      .req_o(apb_req),
      .rsp_i(apb_rsp)
  );

  wz_uci u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp),
      .ucq_axi_req_o(sys_req[SYS_ID_UCQ]),
      .ucq_axi_rsp_i(sys_rsp[SYS_ID_UCQ]),
      .src_axi_req_o(sys_req[SYS_ID_POL_SRC]),
      .src_axi_rsp_i(sys_rsp[SYS_ID_POL_SRC]),
      .out_axi_req_o(sys_req[SYS_ID_POL_OUT]),
      .out_axi_rsp_i(sys_rsp[SYS_ID_POL_OUT]),
      .busy_o       (busy),
      .irq_o        (irq)
  );

  for (genvar k = 0; k < SYS_REQUESTERS; k++) begin : g_idle
    if (k != SYS_ID_UCQ && k != SYS_ID_POL_SRC && k != SYS_ID_POL_OUT) begin : g_port
      assign sys_req[k] = '0;
    end
  end

  wz_sys_arb u_arb (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (sys_req),
      .rsp_o  (sys_rsp),
      .m_req_o(mem_req),
      .m_rsp_i(mem_rsp)
  );

  wz_axi_mem #(
      .NAME("sys")
  ) u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(mem_req),
      .rsp_o(mem_rsp)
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
  function automatic void hex_bytes(string text, ref logic [7:0] data[$]);
    data.delete();
    if (text == "-") return;
    for (int i = 0; i + 1 < text.len(); i += 2) begin
      data.push_back(8'(hex_nibble(text[i]) * 16 + hex_nibble(text[i+1])));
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
      if (kind == "ring") begin
        if ($sscanf(line, "ring %d %h %h %d", ring_log2, desc_base, cmpl_base, dtx_threshold) != 4)
          fail($sformatf("malformed ring line '%s'", line));
      end else if (kind == "job") begin
        job_case_t c;
        string record_text;
        string payload_text;
        logic [7:0] bytes[$];
        if ($sscanf(
                line,
                "job %d %d %h %d %d %h %s %s",
                c.index,
                c.batch,
                c.llr_addr,
                c.llr_bytes,
                c.llr_beats,
                c.payload_addr,
                record_text,
                payload_text
            ) != 8)
          fail($sformatf("malformed job line '%s'", line));
        hex_bytes(record_text, bytes);
        if (bytes.size() != 32)
          fail($sformatf("job %0d record of %0d bytes", c.index, bytes.size()));
        foreach (c.record[i]) c.record[i] = bytes[i];
        hex_bytes(payload_text, c.payload);
        c.out_fault = 0;
        c.abort = 0;
        c.hold = -1;
        jobs.push_back(c);
      end else if (kind == "llr_fault" || kind == "out_fault" || kind == "abort") begin
        int unsigned index;
        int unsigned value;
        if ($sscanf(line, "%s %d %d", kind, index, value) != 3 || index >= jobs.size())
          fail($sformatf("malformed line '%s'", line));
        else if (kind == "llr_fault")
          jobs[index].llr_faults.push_back(jobs[index].llr_addr + 16 * value);
        else if (kind == "out_fault") jobs[index].out_fault = 1;
        else begin
          jobs[index].abort = 1;
          jobs[index].hold  = value;
        end
      end else if (kind == "reach") begin
        string names;
        string name;
        names = line.substr(6, line.len() - 1);
        name  = "";
        for (int i = 0; i < names.len(); i++) begin
          if (names[i] == " " || names[i] == "\n") begin
            if (name != "") reach[name] = 1;
            name = "";
          end else begin
            name = {name, names[i]};
          end
        end
        if (name != "") reach[name] = 1;
      end else if (kind == "end") begin
        if ($sscanf(
                line,
                "end %d %d %d %d %d %h",
                exp_done,
                exp_rejected,
                exp_blocks,
                exp_crc_fail,
                exp_dtx,
                exp_irq
            ) != 6)
          fail($sformatf("malformed end line '%s'", line));
      end else begin
        fail($sformatf("unknown line '%s'", line));
      end
    end
    $fclose(fd);
  endtask

  // MEMORY MAP
  // Each region expects the ID of the one requester that may touch it, and
  // writes are allowed only on the completion ring and each job's payload.
  task automatic map_memory();
    addr_t ring_bytes;
    ring_bytes = addr_t'(1) << ring_log2;
    u_mem.id_map.push_back('{base: desc_base, limit: desc_base + 64 * ring_bytes,
                           read_id: SYS_ID_UCQ, write_id: SYS_ID_UCQ});
    u_mem.id_map.push_back('{base: cmpl_base, limit: cmpl_base + 32 * ring_bytes,
                           read_id: SYS_ID_UCQ, write_id: SYS_ID_UCQ});
    u_mem.allowed.push_back('{base: cmpl_base, limit: cmpl_base + 32 * ring_bytes});
    foreach (jobs[j]) begin
      addr_t span;
      span = addr_t'((jobs[j].llr_bytes + 15) / 16 * 16);
      u_mem.id_map.push_back('{base: jobs[j].llr_addr, limit: jobs[j].llr_addr + span,
                             read_id: SYS_ID_POL_SRC, write_id: SYS_ID_POL_SRC});
      span = addr_t'((jobs[j].payload.size() + 15) / 16 * 16);
      u_mem.id_map.push_back('{base: jobs[j].payload_addr, limit: jobs[j].payload_addr + span,
                             read_id: SYS_ID_POL_OUT, write_id: SYS_ID_POL_OUT});
      u_mem.allowed.push_back('{base: jobs[j].payload_addr, limit: jobs[j].payload_addr + span});
    end
    u_mem.check_allowed = 1;
  endtask

  // CHECKS
  task automatic expect_reg(logic [11:0] addr, logic [31:0] want, string what = "");
    logic [31:0] value;
    u_apb.apb_read(addr, value);
    check($sformatf("register 0x%03h %s", addr, what), 64'(value), 64'(want));
  endtask

  // Payload bytes and the completion record of one job, against the model
  task automatic check_job(job_case_t c);
    addr_t record_addr;
    addr_t last_beat_end;
    int unsigned errors;
    errors = 0;
    record_addr = cmpl_base + addr_t'(32 * (c.index % (1 << ring_log2)));
    for (int i = 0; i < 32; i++) begin
      logic [7:0] got;
      got = u_mem.peek(record_addr + addr_t'(i));
      if (got !== c.record[i]) begin
        errors++;
        if (errors <= 8)
          $display(
              "FAIL job %0d completion byte %0d: got 0x%02h, expected 0x%02h",
              c.index,
              i,
              got,
              c.record[i]
          );
      end
    end
    foreach (c.payload[i]) begin
      logic [7:0] got;
      got = u_mem.peek(c.payload_addr + addr_t'(i));
      if (!u_mem.written.exists(
              c.payload_addr + addr_t'(i)
          ) || (!c.out_fault && !u_mem.written_okay.exists(
              c.payload_addr + addr_t'(i)
          )) || got !== c.payload[i]) begin
        errors++;
        if (errors <= 8)
          $display(
              "FAIL job %0d payload byte %0d: got 0x%02h, expected 0x%02h",
              c.index,
              i,
              got,
              c.payload[i]
          );
      end
    end
    // bytes of the last beat past ceil(W / 8) stay unwritten
    last_beat_end = c.payload_addr + addr_t'((c.payload.size() + 15) / 16 * 16);
    for (addr_t a = c.payload_addr + addr_t'(c.payload.size()); a < last_beat_end; a++) begin
      if (u_mem.written.exists(a)) begin
        errors++;
        $display("FAIL job %0d wrote byte 0x%012h past its payload", c.index, a);
      end
    end
    if (errors == 0) passed++;
    else failed++;
  endtask

  // LLR beats read per job, a beat shared by two segments once for each
  function automatic int unsigned llr_beats_read(job_case_t c);
    int unsigned beats;
    beats = 0;
    foreach (u_mem.read_log[i]) begin
      if (u_mem.read_log[i].addr >= c.llr_addr &&
          u_mem.read_log[i].addr < c.llr_addr + addr_t'(c.llr_bytes))
        beats += u_mem.read_log[i].beats;
    end
    return beats;
  endfunction

  // PATH MONITOR
  // Largest number of jobs in the path at once, and the most blocks held
  // between rate recovery and the payload writer, to show that the second
  // batch overlapped.
  int unsigned max_jobs_in_path = 0;
  int unsigned max_slots_busy = 0;
  int unsigned ar_by_id[SYS_REQUESTERS];
  int unsigned aw_by_id[SYS_REQUESTERS];

  always @(posedge clk) begin
    if (rst_n) begin
      if (32'(u_dut.order_count) > max_jobs_in_path) max_jobs_in_path = 32'(u_dut.order_count);
      if ($countones(u_dut.slots.busy) > max_slots_busy)
        max_slots_busy = $countones(u_dut.slots.busy);
      if (mem_req.ar_valid && mem_rsp.ar_ready) ar_by_id[mem_req.ar.id]++;
      if (mem_req.aw_valid && mem_rsp.aw_ready) aw_by_id[mem_req.aw.id]++;
    end
  end

  // CASES REACHED
  // Decoded blocks by kind at the decoder's intake, and channel reads of a
  // repetition sum past +127, so the run shows it reached what it is for.
  typedef enum int {
    K_N32,
    K_N1024,
    K_REPEAT,
    K_PUNCTURE,
    K_SHORTEN,
    K_SEG1,
    K_FILLER,
    K_PC,
    K_PC_WM,
    K_E_8192,
    K_CRC6,
    K_DTX_THRESHOLD,
    K_CRC_FAIL,
    K_ACC_OVER,
    K_DTX_ZERO,
    K_LLR_ERR,
    K_ABORTED,
    K_OUT_ERR,
    K_KINDS
  } kind_e;

  int unsigned reached[K_KINDS];

  always @(posedge clk) begin
    if (rst_n) begin
      wz_pol_blk_t b;
      b = u_dut.blk;
      if (u_dut.blk_valid && u_dut.blk_ready) begin
        if (b.dtx && b.mag_sum != '0) reached[K_DTX_THRESHOLD]++;
        if (b.dtx && b.mag_sum == '0) reached[K_DTX_ZERO]++;
        if (b.llr_err) reached[K_LLR_ERR]++;
        if (b.aborted) reached[K_ABORTED]++;
        if (!b.dtx && !b.llr_err && !b.aborted) begin
          if (b.code.log_n == 5) reached[K_N32]++;
          if (b.code.log_n == 10) reached[K_N1024]++;
          if (b.code.rm == RM_REPEAT) reached[K_REPEAT]++;
          if (b.code.rm == RM_PUNCTURE) reached[K_PUNCTURE]++;
          if (b.code.rm == RM_SHORTEN) reached[K_SHORTEN]++;
          if (b.tag.seg) reached[K_SEG1]++;
          if (b.filler && !b.tag.seg) reached[K_FILLER]++;
          if (b.code.pc) reached[K_PC]++;
          if (b.code.pc && b.code.pc_wm) reached[K_PC_WM]++;
          if (b.code.e == UCI_E_W'(UCI_E_MAX)) reached[K_E_8192]++;
          if (!b.code.crc11) reached[K_CRC6]++;
        end
      end
      if (u_dut.dout_valid && u_dut.dout_ready && u_dut.dout.last && u_dut.dout.res.decoded &&
          !u_dut.dout.res.crc_ok)
        reached[K_CRC_FAIL]++;
      if (u_dut.done_valid && u_dut.done_ready && u_dut.done.out_err) reached[K_OUT_ERR]++;
      if (u_dut.u_chbuf.rd_pending_q) begin
        for (int p = 0; p < POL_WORD_LLRS; p++) begin
          if (u_dut.u_chbuf.bank_written[p%2][p/2] && $signed(
                  u_dut.u_chbuf.bank_acc[p%2][p/2]
              ) > 127)
            reached[K_ACC_OVER]++;
        end
      end
    end
  end

  // SOFTWARE
  // The held LLR reads of the job before keep the LLR reader from starting
  // the job, so the abort finds it queued. The reads are released once the
  // abort is found.
  task automatic abort_queued(job_case_t c);
    logic [UCI_SLOT_W-1:0] slot;
    logic [31:0] value;
    slot = UCI_SLOT_W'(c.index);
    while (!(u_dut.u_ucq.table_q[slot].busy && u_dut.u_ucq.table_q[slot].ready &&
             u_dut.u_ucq.table_q[slot].idx == RING_IDX_W'(c.index)))
      @(negedge clk);
    u_apb.apb_write(12'hC50, 32'h8000_0000 | 32'(c.record[0]) | (32'(c.record[1]) << 8));
    u_apb.apb_read(12'hC54, value);
    check($sformatf("abort of job %0d found", c.index), 64'(value), 64'd1);
    foreach (u_mem.read_holds[i]) u_mem.read_holds[i].armed = 0;
  endtask

  task automatic run_batch(int unsigned batch, ref int unsigned posted);
    logic [31:0] value;
    int unsigned first;
    first = posted;
    foreach (jobs[j]) begin
      if (jobs[j].batch != batch) continue;
      posted++;
      foreach (jobs[j].llr_faults[i]) u_mem.beat_faults.push_back(jobs[j].llr_faults[i]);
      if (jobs[j].out_fault) u_mem.faults.push_back(jobs[j].payload_addr);
      if (jobs[j].abort) begin
        u_mem.read_holds.push_back(
            '{base: jobs[jobs[j].hold].llr_addr,
            limit: jobs[jobs[j].hold].llr_addr + addr_t'(jobs[jobs[j].hold].llr_bytes), beats: 0,
            returned: 0, armed: 1});
      end
    end
    u_apb.apb_write(R_DESC_TAIL, 32'(posted));
    foreach (jobs[j]) begin
      if (jobs[j].batch == batch && jobs[j].abort) abort_queued(jobs[j]);
    end
    do begin
      repeat (50) @(negedge clk);
      u_apb.apb_read(R_CMPL_HEAD, value);
    end while (value[15:0] != 16'(posted));
    u_apb.apb_write(R_CMPL_TAIL, 32'(posted));
    $display("batch %0d: jobs %0d to %0d completed by cycle %0d", batch, first, posted - 1, cycle);
  endtask

  initial begin
    string dir;
    int unsigned posted;
    int unsigned batches;
    longint loaded;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    load_cases({dir, "/cases.txt"});
    loaded = u_mem.preload({dir, "/mem.txt"});
    if (loaded <= 0) fail($sformatf("memory file %s/mem.txt not loaded", dir));
    if (jobs.size() == 0) fail("no jobs in the case file");
    map_memory();
    u_mem.configure(4, 40, 70);

    #100ps rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    expect_reg(R_ID, 32'h575A_C100, "UCI_ID");
    expect_reg(R_STATUS, 32'h4, "idle after reset");
    check("busy after reset", 64'(busy), 64'd0);

    u_apb.apb_write(R_DESC_BASE_LO, desc_base[31:0]);
    u_apb.apb_write(R_DESC_BASE_HI, 32'(desc_base[47:32]));
    u_apb.apb_write(R_CMPL_BASE_LO, cmpl_base[31:0]);
    u_apb.apb_write(R_CMPL_BASE_HI, 32'(cmpl_base[47:32]));
    u_apb.apb_write(R_RING_LOG2, 32'(ring_log2));
    u_apb.apb_write(R_DTX_THRESH, 32'(dtx_threshold));
    u_apb.apb_write(R_CTRL, 32'h1);

    posted  = 0;
    batches = 0;
    foreach (jobs[j]) if (jobs[j].batch + 1 > batches) batches = jobs[j].batch + 1;
    for (int unsigned b = 0; b < batches; b++) run_batch(b, posted);

    foreach (jobs[j]) begin
      check_job(jobs[j]);
      if (jobs[j].llr_faults.size() != 0)
        check($sformatf("job %0d LLR beats read within the model's bound", j), 64'(llr_beats_read(
              jobs[j]) <= jobs[j].llr_beats), 64'd1);
      else
        check($sformatf("job %0d LLR beats read", j), 64'(llr_beats_read(jobs[j])),
              64'(jobs[j].llr_beats));
    end

    expect_reg(R_STATUS, 32'h5, "running and idle at the end");
    expect_reg(R_DESC_HEAD, 32'(posted));
    expect_reg(R_CNT_DONE, 32'(exp_done));
    expect_reg(R_CNT_REJECTED, 32'(exp_rejected));
    expect_reg(R_CNT_BLOCKS, 32'(exp_blocks));
    expect_reg(R_CNT_CRC_FAIL, 32'(exp_crc_fail));
    expect_reg(R_CNT_DTX, 32'(exp_dtx));
    expect_reg(R_IRQ_STATUS, exp_irq & 32'h3E, "causes");
    check("busy at the end", 64'(busy), 64'd0);

    // completion level and the irq output
    u_apb.apb_write(R_CTRL, 32'h3);
    u_apb.apb_write(R_CMPL_TAIL, 32'(posted - 1));
    repeat (3) @(negedge clk);
    check("irq on CMPL with CMPL_IE", 64'(irq), 64'd1);
    u_apb.apb_write(R_CMPL_TAIL, 32'(posted));
    repeat (3) @(negedge clk);
    check("irq after the tail catches up", 64'(irq), 64'd0);

    check("memory model errors", 64'(u_mem.errors), 64'd0);
    check("R channel never held", 64'(u_mem.r_backpressure), 64'd0);
    check("second batch overlapped in the path", 64'(max_jobs_in_path >= 2), 64'd1);
    for (int k = 0; k < K_KINDS; k++) begin
      kind_e kind;
      kind = kind_e'(k);
      $display("cover: %s %0d", kind.name(), reached[k]);
      if (reach.exists(kind.name())) begin
        check($sformatf("%s reached", kind.name()), 64'(reached[k] != 0), 64'd1);
        reach.delete(kind.name());
      end
    end
    foreach (reach[name]) fail($sformatf("unknown case %s to reach", name));
    $display("jobs %0d, most jobs in the path %0d, most slots busy %0d", jobs.size(),
             max_jobs_in_path, max_slots_busy);
    $display("bursts by ID: AR %0d %0d %0d, AW %0d %0d %0d (UCQ, POL_SRC, POL_OUT)",
             ar_by_id[SYS_ID_UCQ], ar_by_id[SYS_ID_POL_SRC], ar_by_id[SYS_ID_POL_OUT],
             aw_by_id[SYS_ID_UCQ], aw_by_id[SYS_ID_POL_SRC], aw_by_id[SYS_ID_POL_OUT]);
    for (int k = 0; k < SYS_REQUESTERS; k++) begin
      if (k != SYS_ID_UCQ && k != SYS_ID_POL_SRC && k != SYS_ID_POL_OUT &&
          (ar_by_id[k] != 0 || aw_by_id[k] != 0))
        fail($sformatf("bursts with ID %0d", k));
    end
    $display("finished at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
