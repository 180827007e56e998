// Directed testbench of wz_harq against a scripted AXI memory and soft buffer.
`timescale 1ns / 1ps

module tb_harq;

  import wz_pkg::*;

  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned CASE_LIMIT = 200_000;
  localparam int unsigned STRIDE = HARQ_STRIDE;
  localparam int unsigned NUM_BUFS = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge
  int unsigned cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  wz_slot_state_t                 slots;
  wz_slot_state_t                 table_state;
  logic           [   SLOT_W-1:0] ctx_slot;
  wz_harq_ctx_t                   ctx;
  axi_harq_req_t                  axi_req;
  axi_harq_rsp_t                  axi_rsp;
  wz_blk_alloc_t                  pf_req;
  logic                           pf_req_valid;
  logic                           pf_req_ready;
  logic                           pf_wr_valid;
  wz_sb_gaddr_t                   pf_wr_addr;
  logic           [   BANK_W-1:0] pf_wr_data;
  wz_pf_done_t                    pf_done;
  logic                           pf_done_valid;
  logic                           pf_done_ready;
  wz_blk_ready_t                  wb_req;
  logic                           wb_req_valid;
  logic                           wb_req_ready;
  logic                           wb_rd_valid;
  wz_sb_gaddr_t                   wb_rd_addr;
  logic                           wb_rd_ready;
  logic           [   BANK_W-1:0] wb_rd_data;
  logic                           wb_rd_data_valid;
  logic           [BUF_IDX_W-1:0] wb_rd_done;
  logic                           wb_rd_done_valid;
  wz_harq_done_t                  done;
  logic                           done_valid;
  logic                           done_ready;
  logic                           harq_err;

  wz_harq #(
      .CFG      (WZ_CFG_DEFAULT),
      .axi_req_t(axi_harq_req_t),
      .axi_rsp_t(axi_harq_rsp_t)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .slots_i           (slots),
      .ctx_slot_o        (ctx_slot),
      .ctx_i             (ctx),
      .axi_req_o         (axi_req),
      .axi_rsp_i         (axi_rsp),
      .pf_req_i          (pf_req),
      .pf_req_valid_i    (pf_req_valid),
      .pf_req_ready_o    (pf_req_ready),
      .pf_wr_valid_o     (pf_wr_valid),
      .pf_wr_addr_o      (pf_wr_addr),
      .pf_wr_data_o      (pf_wr_data),
      .pf_done_o         (pf_done),
      .pf_done_valid_o   (pf_done_valid),
      .pf_done_ready_i   (pf_done_ready),
      .wb_req_i          (wb_req),
      .wb_req_valid_i    (wb_req_valid),
      .wb_req_ready_o    (wb_req_ready),
      .wb_rd_valid_o     (wb_rd_valid),
      .wb_rd_addr_o      (wb_rd_addr),
      .wb_rd_ready_i     (wb_rd_ready),
      .wb_rd_data_i      (wb_rd_data),
      .wb_rd_data_valid_i(wb_rd_data_valid),
      .wb_rd_done_o      (wb_rd_done),
      .wb_rd_done_valid_o(wb_rd_done_valid),
      .done_o            (done),
      .done_valid_o      (done_valid),
      .done_ready_i      (done_ready),
      .harq_err_o        (harq_err)
  );

  // JOB TABLE MODEL
  // Each slot keeps the older jobs in flight on the same 4 KB HARQ page, taken
  // when the job is entered, and the wait is their OR gated by busy. A context
  // read is answered one cycle later from the table as it stood.
  wz_harq_ctx_t [NUM_SLOTS-1:0] job_ctx;
  logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] same_base;
  logic [NUM_SLOTS-1:0] wait_forced;

  always @(posedge clk) begin
    ctx <= job_ctx[ctx_slot];
  end

  always_comb begin
    slots = table_state;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slots.harq_wait[s] = |(same_base[s] & table_state.busy) || wait_forced[s];
    end
  end

  // CASE STATE
  string case_name;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int lat_lo = 2;
  int lat_hi = 30;
  bit memory_fixed = 0;  // AR always ready and R beats sent as soon as due
  int busy_min = 0;  // percent of R cycles the case requires, 0 for none
  int reads_required = 0;  // reads outstanding the case must reach, 0 for none

  task automatic fail(string msg);
    $display("[%0d] %s: FAIL %s", cycle, case_name, msg);
    errors++;
  endtask

  // MEMORY MODEL
  logic [HARQ_DATA_W-1:0] mem[logic [ADDR_W-1:0]];
  bit rerr[logic [ADDR_W-1:0]];
  bit werr[logic [ADDR_W-1:0]];
  int werr_nth[logic [ADDR_W-1:0]];  // only this write to the address fails, counted from 1
  int write_number[logic [ADDR_W-1:0]];

  // Images of the case with their write-ordering state
  int image_hdr[logic [ADDR_W-1:0]];  // 0 none, 1 invalid answered, 2 valid answered
  int image_lines[logic [ADDR_W-1:0]];  // line writes not yet answered
  logic [ADDR_W-1:0] watch_image;
  bit watch_on = 0;

  function automatic logic [ADDR_W-1:0] image_of(logic [ADDR_W-1:0] addr, output bit found);
    found = 0;
    image_of = '0;
    foreach (image_hdr[base]) begin
      if (addr >= base && addr < base + STRIDE) begin
        found = 1;
        image_of = base;
      end
    end
  endfunction

  task automatic check_access(logic [ADDR_W-1:0] addr, string kind);
    bit found;
    logic [ADDR_W-1:0] image;
    image = image_of(addr, found);
    if (!found) fail($sformatf("%s at %h outside every image of the case", kind, addr));
    if (watch_on && image == watch_image) begin
      fail($sformatf("%s at %h while an earlier job with the same base is busy", kind, addr));
    end
  endtask

  // READ CHANNEL
  typedef struct {
    logic [ADDR_W-1:0] addr;
    int                beats;
    int unsigned       due;
    bit                err;
  } burst_t;

  burst_t rd_q[$];
  int rd_beat = 0;
  logic ar_ready;
  logic r_valid;
  harq_r_t r_beat;
  int rd_outstanding_max = 0;

  // Read-channel use from the first header beat to the last line beat
  bit window_open = 0;
  int unsigned issue_start = 0;  // first header read issued
  int unsigned window_start = 0;
  int unsigned window_end = 0;
  int unsigned busy_count = 0;
  int unsigned busy_at_end = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_ready <= 1'b0;
      r_valid  <= 1'b0;
      r_beat   <= '0;
      rd_q.delete();
      rd_beat = 0;
    end else begin
      if (r_valid && axi_req.r_ready) begin
        if (!window_open && issue_start != 0) begin
          window_open  = 1;
          window_start = cycle;
        end
        if (window_open) begin
          busy_count++;
          if (rd_q.size() > 0 && rd_q[0].beats > 1) begin
            window_end  = cycle;
            busy_at_end = busy_count;
          end
        end
        if (r_beat.last) begin
          void'(rd_q.pop_front());
          rd_beat = 0;
        end else begin
          rd_beat++;
        end
      end
      if (axi_req.ar_valid && ar_ready) begin
        burst_t burst;
        if (axi_req.ar.id != 0 || axi_req.ar.size != 3'd5 || axi_req.ar.burst != BURST_INCR)
          fail("AR attributes");
        if ((axi_req.ar.addr[11:0] + 32 * (axi_req.ar.len + 1)) > 4096) fail("read crosses 4 KB");
        check_access(axi_req.ar.addr, "read");
        burst.addr  = axi_req.ar.addr;
        burst.beats = int'(axi_req.ar.len) + 1;
        burst.due   = cycle + $urandom_range(lat_hi, lat_lo);
        burst.err   = rerr.exists(axi_req.ar.addr);
        if (issue_start == 0 && axi_req.ar.len == 0) issue_start = cycle;
        rd_q.push_back(burst);
        if (rd_q.size() > rd_outstanding_max) rd_outstanding_max = rd_q.size();
        if (rd_q.size() > 32) fail("more than 32 reads outstanding");
      end
      ar_ready <= memory_fixed || ($urandom_range(3, 0) != 0);
      if (!(r_valid && !axi_req.r_ready)) begin
        bit send;
        send = rd_q.size() > 0 && rd_q[0].due <= cycle;
        if (send && !memory_fixed) send = ($urandom_range(4, 0) != 0);
        if (send) begin
          logic [ADDR_W-1:0] addr;
          addr = rd_q[0].addr + ADDR_W'(32 * rd_beat);
          r_valid     <= 1'b1;
          r_beat.id   <= '0;
          r_beat.data <= mem.exists(addr) ? mem[addr] : {8{32'hDEAD_BEEF}};
          r_beat.resp <= rd_q[0].err ? RESP_SLVERR : RESP_OKAY;
          r_beat.last <= (rd_beat == rd_q[0].beats - 1);
        end else begin
          r_valid <= 1'b0;
        end
      end
    end
  end

  // WRITE CHANNEL
  typedef struct {
    logic [HARQ_DATA_W-1:0] data;
    bit                     last;
  } wbeat_t;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int unsigned       due;
    bit                err;
    bit                header;
    bit                valid;
  } bresp_t;

  burst_t aw_q[$];
  wbeat_t w_q[$];
  bresp_t b_q[$];
  logic aw_ready;
  logic w_ready;
  logic b_valid;
  harq_b_t b_beat;
  bresp_t b_cur;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      b_valid  <= 1'b0;
      b_beat   <= '0;
      aw_q.delete();
      w_q.delete();
      b_q.delete();
    end else begin
      if (b_valid && axi_req.b_ready) begin
        bit found;
        logic [ADDR_W-1:0] image;
        image = image_of(b_cur.addr, found);
        if (found) begin
          if (b_cur.header) image_hdr[image] = b_cur.valid ? 2 : 1;
          else image_lines[image]--;
        end
        b_valid <= 1'b0;
      end
      if (axi_req.aw_valid && aw_ready) begin
        burst_t burst;
        bit found;
        logic [ADDR_W-1:0] image;
        if (axi_req.aw.id != 1 || axi_req.aw.size != 3'd5 || axi_req.aw.burst != BURST_INCR)
          fail("AW attributes");
        if ((axi_req.aw.addr[11:0] + 32 * (axi_req.aw.len + 1)) > 4096) fail("write crosses 4 KB");
        check_access(axi_req.aw.addr, "write");
        image = image_of(axi_req.aw.addr, found);
        if (found && axi_req.aw.addr != image) begin
          if (image_hdr[image] != 1)
            fail($sformatf("line %h before an answered invalid header", axi_req.aw.addr));
          image_lines[image]++;
        end
        burst.addr = axi_req.aw.addr;
        burst.beats = int'(axi_req.aw.len) + 1;
        write_number[axi_req.aw.addr] = write_number.exists(axi_req.aw.addr) ?
            write_number[axi_req.aw.addr] + 1 : 1;
        burst.err = werr.exists(axi_req.aw.addr) ||
            (werr_nth.exists(axi_req.aw.addr) &&
             werr_nth[axi_req.aw.addr] == write_number[axi_req.aw.addr]);
        aw_q.push_back(burst);
      end
      if (axi_req.w_valid && w_ready) begin
        wbeat_t beat;
        if (axi_req.w.strb != '1) fail("write strobes not all set");
        beat.data = axi_req.w.data;
        beat.last = axi_req.w.last;
        w_q.push_back(beat);
      end
      aw_ready <= ($urandom_range(3, 0) != 0);
      w_ready  <= ($urandom_range(5, 0) != 0);

      // Commit a burst once its address and all its beats are in
      if (aw_q.size() > 0 && w_q.size() >= aw_q[0].beats) begin
        burst_t burst;
        bresp_t resp;
        bit found;
        logic [ADDR_W-1:0] image;
        burst = aw_q.pop_front();
        image = image_of(burst.addr, found);
        resp.header = found && (burst.addr == image);
        resp.valid = 1'b0;
        for (int k = 0; k < burst.beats; k++) begin
          wbeat_t beat;
          beat = w_q.pop_front();
          if (beat.last != (k == burst.beats - 1)) fail("WLAST misplaced");
          if (k == 0 && resp.header) resp.valid = beat.data[49];
          if (!burst.err) mem[burst.addr+ADDR_W'(32*k)] = beat.data;
        end
        if (resp.header && resp.valid && image_lines[image] != 0) begin
          fail("valid header written with line responses outstanding");
        end
        resp.addr = burst.addr;
        resp.err  = burst.err;
        resp.due  = cycle + $urandom_range(lat_hi, lat_lo);
        b_q.push_back(resp);
      end
      if (!b_valid || axi_req.b_ready) begin
        if (b_q.size() > 0 && b_q[0].due <= cycle && !(b_valid && !axi_req.b_ready)) begin
          b_cur = b_q.pop_front();
          b_valid     <= 1'b1;
          b_beat.id   <= HARQ_ID_W'(1);
          b_beat.resp <= b_cur.err ? RESP_SLVERR : RESP_OKAY;
        end
      end
    end
  end

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.ar_ready = ar_ready;
    axi_rsp.r_valid  = r_valid;
    axi_rsp.r        = r_beat;
    axi_rsp.aw_ready = aw_ready;
    axi_rsp.w_ready  = w_ready;
    axi_rsp.b_valid  = b_valid;
    axi_rsp.b        = b_beat;
  end

  // SOFT BUFFER MODEL
  logic [BANK_W-1:0] sb[NUM_BUFS][SB_COLS][MAX_BANKS];
  bit pf_seen[NUM_BUFS];
  bit released[NUM_BUFS];
  bit wb_sent[NUM_BUFS];
  int released_count = 0;
  logic rd_p1_valid;
  logic rd_p2_valid;
  logic [BANK_W-1:0] rd_p1_data;
  logic [BANK_W-1:0] rd_p2_data;

  task automatic clear_buffer(int b);
    for (int c = 0; c < SB_COLS; c++) for (int k = 0; k < MAX_BANKS; k++) sb[b][c][k] = '0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_rd_ready <= 1'b0;
      rd_p1_valid <= 1'b0;
      rd_p2_valid <= 1'b0;
    end else begin
      if (pf_wr_valid) begin
        if (pf_seen[pf_wr_addr.buf_idx]) fail("prefill write after pf_done");
        sb[pf_wr_addr.buf_idx][pf_wr_addr.addr.col][pf_wr_addr.addr.bank] = pf_wr_data;
      end
      rd_p1_valid <= wb_rd_valid && wb_rd_ready;
      if (wb_rd_valid && wb_rd_ready) begin
        if (released[wb_rd_addr.buf_idx]) fail("buffer read after its release");
        rd_p1_data <= sb[wb_rd_addr.buf_idx][wb_rd_addr.addr.col][wb_rd_addr.addr.bank];
      end
      rd_p2_valid <= rd_p1_valid;
      rd_p2_data  <= rd_p1_data;
      wb_rd_ready <= ($urandom_range(4, 0) != 0);
      if (wb_rd_done_valid) begin
        if (released[wb_rd_done]) fail("buffer released twice");
        released[wb_rd_done] = 1;
        released_count++;
      end
    end
  end

  assign wb_rd_data_valid = rd_p2_valid;
  assign wb_rd_data = rd_p2_data;

  // PREFILL AND DONE MONITORS
  typedef struct {
    int buf_idx;
    int clear;
  } pf_exp_t;

  typedef struct {
    int rob;
    int prior_absent;
    int integrity;
    int wr_err;
  } done_exp_t;

  pf_exp_t pf_exp[$];
  done_exp_t done_exp[$];
  int harq_err_count = 0;
  int done_count = 0;  // done handshakes of the case
  int harq_err_expected = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_done_ready <= 1'b0;
      done_ready    <= 1'b0;
    end else begin
      if (pf_done_valid && pf_done_ready) begin
        if (pf_exp.size() == 0) begin
          fail("unexpected pf_done");
        end else begin
          pf_exp_t exp;
          exp = pf_exp.pop_front();
          if (pf_done.buf_idx != exp.buf_idx || pf_done.clear != exp.clear) begin
            fail($sformatf(
                 "pf_done buf %0d clear %0d, expected buf %0d clear %0d",
                 pf_done.buf_idx,
                 pf_done.clear,
                 exp.buf_idx,
                 exp.clear
                 ));
          end
          if (pf_done.clear) clear_buffer(int'(pf_done.buf_idx));
          pf_seen[pf_done.buf_idx] = 1;
        end
      end
      if (done_valid && done_ready) begin
        if (done_exp.size() == 0) begin
          fail("unexpected done");
        end else begin
          done_exp_t exp;
          done_count++;
          exp = done_exp.pop_front();
          if (done.rob != exp.rob || done.flags.prior_absent != exp.prior_absent ||
              done.flags.integrity != exp.integrity || done.flags.wr_err != exp.wr_err) begin
            fail($sformatf(
                 "done rob %0d flags %b, expected rob %0d flags %0d%0d%0d",
                 done.rob,
                 done.flags,
                 exp.rob,
                 exp.prior_absent,
                 exp.integrity,
                 exp.wr_err
                 ));
          end
        end
      end
      if (harq_err) harq_err_count++;
      pf_done_ready <= ($urandom_range(2, 0) != 0);
      done_ready    <= ($urandom_range(2, 0) != 0);
    end
  end

  // DRIVERS
  task automatic send_pf(int rob, int buf_idx, int slot, int idx, int blk);
    @(negedge clk);
    pf_req.tag.slot = SLOT_W'(slot);
    pf_req.tag.idx  = RING_IDX_W'(idx);
    pf_req.tag.blk  = CB_W'(blk);
    pf_req.tag.last = 1'b0;
    pf_req.rob      = ROB_W'(rob);
    pf_req.buf_idx  = BUF_IDX_W'(buf_idx);
    pf_req_valid    = 1'b1;
    do @(posedge clk); while (!pf_req_ready);
    @(negedge clk);
    pf_req_valid = 1'b0;
  endtask

  task automatic send_wb(int rob, int buf_idx, int slot, int idx, int blk, int flags,
                         logic [SB_COLS-1:0] touched);
    @(negedge clk);
    wb_req                = '0;
    wb_req.alloc.tag.slot = SLOT_W'(slot);
    wb_req.alloc.tag.idx  = RING_IDX_W'(idx);
    wb_req.alloc.tag.blk  = CB_W'(blk);
    wb_req.alloc.rob      = ROB_W'(rob);
    wb_req.alloc.buf_idx  = BUF_IDX_W'(buf_idx);
    wb_req.info.flags     = BLK_FLAGS_W'(flags);
    wb_req.touched        = touched;
    wb_req.has_data       = touched;
    wb_req_valid          = 1'b1;
    do @(posedge clk); while (!wb_req_ready);
    @(negedge clk);
    wb_req_valid = 1'b0;
  endtask

  task automatic wait_pf(int b);
    int unsigned start;
    start = cycle;
    while (!pf_seen[b]) begin
      @(posedge clk);
      if (cycle - start > CASE_LIMIT) begin
        fail($sformatf("no pf_done for buffer %0d", b));
        return;
      end
    end
  endtask

  // SCRIPT
  int fd;
  int wb_count;
  int release_slot;
  int release_delay;
  int hold_slot;
  int hold_delay;
  logic [ADDR_W-1:0] job_base[NUM_SLOTS];

  task automatic end_case();
    int unsigned start;
    int final_count;
    string line;
    logic [ADDR_W-1:0] addr;
    logic [HARQ_DATA_W-1:0] data;
    logic [HARQ_DATA_W-1:0] expected[logic [ADDR_W-1:0]];
    start = cycle;
    while (done_exp.size() != 0 || pf_exp.size() != 0 || released_count != wb_count ||
           b_q.size() != 0 || b_valid || watch_on) begin
      @(posedge clk);
      if (cycle - start > CASE_LIMIT) begin
        fail($sformatf(
             "timeout with %0d done and %0d pf_done missing, %0d of %0d released",
             done_exp.size(),
             pf_exp.size(),
             released_count,
             wb_count
             ));
        break;
      end
    end
    repeat (20) @(posedge clk);
    if (harq_err_count != harq_err_expected) begin
      fail($sformatf("harq_err pulsed %0d times, expected %0d", harq_err_count, harq_err_expected));
    end
    forever begin
      if ($fscanf(fd, "%s", line) != 1) break;
      if (line == "endcase") break;
      void'($fscanf(fd, "%h %h", addr, data));
      expected[addr] = data;
    end
    foreach (expected[a]) begin
      if (!mem.exists(a)) fail($sformatf("memory %h never written", a));
      else if (mem[a] != expected[a])
        fail($sformatf("memory %h is %h, expected %h", a, mem[a], expected[a]));
    end
    foreach (mem[a]) begin
      if (!expected.exists(a)) fail($sformatf("unexpected write at %h", a));
    end
    final_count = expected.num();
    if (reads_required != 0 && rd_outstanding_max < reads_required) begin
      fail($sformatf(
           "%0d reads outstanding at most, expected %0d", rd_outstanding_max, reads_required));
    end
    if (busy_min != 0) begin
      int unsigned window;
      int unsigned span;
      window = window_end - window_start + 1;
      span   = window_end - issue_start;
      if (!window_open || window_end <= window_start) begin
        fail("no line read after the first header read");
      end else begin
        $display(
            "%s: read channel busy %0d of %0d cycles (%0d.%0d %%), %0d cycles from the first AR",
            case_name, busy_at_end, window, busy_at_end * 100 / window,
            (busy_at_end * 1000 / window) % 10, span);
        if (busy_at_end * 100 < busy_min * window) begin
          fail($sformatf("read channel busy below %0d %%", busy_min));
        end
      end
    end
    if (errors == 0) begin
      $display("%s: PASS (%0d memory beats, %0d reads outstanding at most)", case_name,
               final_count, rd_outstanding_max);
      passed++;
    end else begin
      failed++;
    end
  endtask

  task automatic clear_table();
    table_state = '0;
    job_ctx     = '0;
    same_base   = '0;
    wait_forced = '0;
  endtask

  function automatic bit hold_reached(int stage, logic [ADDR_W-1:0] image);
    case (stage)
      0: return 1;
      1: return image_hdr[image] == 1;
      default: return image_lines[image] != 0;
    endcase
  endfunction

  task automatic begin_case(string name);
    case_name = name;
    errors = 0;
    mem.delete();
    rerr.delete();
    werr.delete();
    werr_nth.delete();
    write_number.delete();
    image_hdr.delete();
    image_lines.delete();
    pf_exp.delete();
    done_exp.delete();
    watch_on = 0;
    wb_count = 0;
    released_count = 0;
    harq_err_count = 0;
    done_count = 0;
    harq_err_expected = 0;
    rd_outstanding_max = 0;
    lat_lo = 2;
    lat_hi = 30;
    memory_fixed = 0;
    busy_min = 0;
    reads_required = 0;
    window_open = 0;
    issue_start = 0;
    busy_count = 0;
    window_end = 0;
    busy_at_end = 0;
    for (int b = 0; b < NUM_BUFS; b++) begin
      pf_seen[b]  = 0;
      released[b] = 0;
      wb_sent[b]  = 0;
      clear_buffer(b);
    end
    clear_table();
  endtask

  task automatic run_script(string path);
    string cmd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("cannot open %s", path);
      failed++;
      return;
    end
    forever begin
      if ($fscanf(fd, "%s", cmd) != 1) break;
      if (cmd == "end") break;
      else if (cmd == "case") begin
        string name;
        void'($fscanf(fd, "%s", name));
        begin_case(name);
      end else if (cmd == "mem") begin
        logic [ADDR_W-1:0] addr;
        logic [HARQ_DATA_W-1:0] data;
        void'($fscanf(fd, "%h %h", addr, data));
        mem[addr] = data;
      end else if (cmd == "rerr") begin
        logic [ADDR_W-1:0] addr;
        void'($fscanf(fd, "%h", addr));
        rerr[addr] = 1;
      end else if (cmd == "werr") begin
        logic [ADDR_W-1:0] addr;
        void'($fscanf(fd, "%h", addr));
        werr[addr] = 1;
      end else if (cmd == "werr_nth") begin
        logic [ADDR_W-1:0] addr;
        int number;
        void'($fscanf(fd, "%h %d", addr, number));
        werr_nth[addr] = number;
      end else if (cmd == "abort") begin
        // Abort the job once the block's invalid header is answered, so that
        // its lines and final header are still to come.
        int slot;
        logic [ADDR_W-1:0] image;
        int unsigned start;
        void'($fscanf(fd, "%d %h", slot, image));
        start = cycle;
        while (image_hdr[image] != 1 && cycle - start < CASE_LIMIT) @(posedge clk);
        if (image_hdr[image] != 1) fail($sformatf("invalid header of %h never answered", image));
        @(negedge clk);
        table_state.abort[slot] = 1'b1;
        if (done_exp.size() == 0) fail("abort after every write-back had finished");
      end else if (cmd == "check_held") begin
        if (!watch_on) fail("the earlier job left the job table before this point");
      end else if (cmd == "latency") begin
        void'($fscanf(fd, "%d %d", lat_lo, lat_hi));
      end else if (cmd == "memory_fixed") begin
        memory_fixed = 1;
      end else if (cmd == "reads_required") begin
        void'($fscanf(fd, "%d", reads_required));
      end else if (cmd == "busy_min") begin
        void'($fscanf(fd, "%d", busy_min));
      end else if (cmd == "job") begin
        int slot, idx, busy, accepted, combine, bg2, harq_id, zc, ncb, kp;
        logic [ADDR_W-1:0] base;
        void'($fscanf(
            fd,
            "%d %h %d %d %d %d %h %h %h %h %h",
            slot,
            idx,
            busy,
            accepted,
            combine,
            bg2,
            harq_id,
            base,
            zc,
            ncb,
            kp
        ));
        @(negedge clk);
        for (int s = 0; s < NUM_SLOTS; s++) same_base[s][slot] = 1'b0;
        same_base[slot] = '0;
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (s != slot && table_state.busy[s] && table_state.ready[s] &&
              job_ctx[s].page == base[ADDR_W-1:12]) begin
            same_base[slot][s] = 1'b1;
          end
        end
        table_state.busy[slot]        = busy[0];
        table_state.ready[slot]       = 1'b1;
        table_state.accepted[slot]    = accepted[0];
        table_state.takes_beats[slot] = 1'b1;
        table_state.lap[slot]         = idx[SLOT_W];
        job_base[slot]                = base;
        job_ctx[slot].page            = base[ADDR_W-1:12];
        job_ctx[slot].harq_id         = 16'(harq_id);
        job_ctx[slot].combine         = combine[0];
        job_ctx[slot].bg2             = bg2[0];
        job_ctx[slot].zc              = ZC_W'(zc);
        job_ctx[slot].ncb             = NCB_W'(ncb);
        job_ctx[slot].kp              = KP_W'(kp);
      end else if (cmd == "release") begin
        logic [ADDR_W-1:0] image;
        void'($fscanf(fd, "%d %d %h", release_slot, release_delay, image));
        watch_image = image;
        watch_on = 1;
        fork
          begin
            repeat (release_delay) @(posedge clk);
            @(negedge clk);
            table_state.busy[release_slot] = 1'b0;
            @(posedge clk);
            watch_on = 0;
          end
        join_none
      end else if (cmd == "release_done") begin
        // The job of a slot leaves the table once the case has seen a number of done reports,
        // as wz_jobq frees a slot after the job's last block.
        int slot;
        int count;
        void'($fscanf(fd, "%d %d", slot, count));
        fork
          begin
            while (done_count < count) @(posedge clk);
            @(negedge clk);
            table_state.busy[slot] = 1'b0;
          end
        join_none
      end else if (cmd == "hold") begin
        // Hold the wait of a slot high for a number of cycles, from now (stage
        // 0), from the answer to the block's invalid header (1) or from its
        // first line write (2). No access to the image may be issued meanwhile,
        // which also covers a wait that rises in the middle of a block.
        int stage;
        logic [ADDR_W-1:0] image;
        int unsigned start;
        void'($fscanf(fd, "%d %d %d %h", hold_slot, hold_delay, stage, image));
        start = cycle;
        while (!hold_reached(stage, image) && cycle - start < CASE_LIMIT) @(posedge clk);
        if (!hold_reached(stage, image))
          fail($sformatf("image %h never reached stage %0d", image, stage));
        @(negedge clk);
        if (stage == 1 && image_lines[image] != 0) fail("lines written before the hold");
        wait_forced[hold_slot] = 1'b1;
        watch_image = image;
        watch_on = 1;
        fork
          begin
            repeat (hold_delay) @(posedge clk);
            @(negedge clk);
            wait_forced[hold_slot] = 1'b0;
            @(posedge clk);
            watch_on = 0;
          end
        join_none
      end else if (cmd == "pf") begin
        int rob, buf_idx, slot, idx, blk, clear;
        pf_exp_t exp;
        void'($fscanf(fd, "%d %d %d %h %h %d", rob, buf_idx, slot, idx, blk, clear));
        // Like dispatch, reuse a buffer only once write-back has released it
        while (wb_sent[buf_idx] && !released[buf_idx]) @(posedge clk);
        wb_sent[buf_idx] = 0;
        image_hdr[job_base[slot]+ADDR_W'(STRIDE*blk)] = 0;
        image_lines[job_base[slot]+ADDR_W'(STRIDE*blk)] = 0;
        pf_seen[buf_idx] = 0;
        released[buf_idx] = 0;
        clear_buffer(buf_idx);
        exp.buf_idx = buf_idx;
        exp.clear   = clear;
        pf_exp.push_back(exp);
        send_pf(rob, buf_idx, slot, idx, blk);
      end else if (cmd == "sb_expect") begin
        int buf_idx, col, bank;
        logic [BANK_W-1:0] data;
        void'($fscanf(fd, "%d %h %h %h", buf_idx, col, bank, data));
        wait_pf(buf_idx);
        if (sb[buf_idx][col][bank] != data) begin
          fail($sformatf(
               "buffer %0d col %0d bank %0d is %h, expected %h",
               buf_idx,
               col,
               bank,
               sb[buf_idx][col][bank],
               data
               ));
        end
      end else if (cmd == "sb_write") begin
        int buf_idx, col, bank;
        logic [BANK_W-1:0] data;
        void'($fscanf(fd, "%d %h %h %h", buf_idx, col, bank, data));
        wait_pf(buf_idx);
        sb[buf_idx][col][bank] = data;
      end else if (cmd == "wb") begin
        int rob, buf_idx, slot, idx, blk, flags;
        logic [SB_COLS-1:0] touched;
        void'($fscanf(fd, "%d %d %d %h %h %h %h", rob, buf_idx, slot, idx, blk, flags, touched));
        wait_pf(buf_idx);
        wb_sent[buf_idx] = 1;
        wb_count++;
        send_wb(rob, buf_idx, slot, idx, blk, flags, touched);
      end else if (cmd == "done") begin
        done_exp_t exp;
        void'($fscanf(fd, "%d %d %d %d", exp.rob, exp.prior_absent, exp.integrity, exp.wr_err));
        if (exp.integrity != 0 || exp.wr_err != 0) harq_err_expected++;
        done_exp.push_back(exp);
      end else if (cmd == "wait_done") begin
        end_case();
      end else begin
        $display("unknown script command %s", cmd);
        failed++;
        break;
      end
    end
    $fclose(fd);
  endtask

  // MAIN
  initial begin
    string path;
    pf_req_valid = 1'b0;
    pf_req       = '0;
    wb_req_valid = 1'b0;
    wb_req       = '0;
    clear_table();
    if (!$value$plusargs("cases=%s", path)) path = "cases.txt";
    #100ps rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    run_script(path);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("watchdog expired in %s", case_name);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  // Reset behaviour of every handshake output
  always @(posedge clk) begin
    if (!rst_n && (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid || axi_req.r_ready ||
                   axi_req.b_ready || pf_req_ready || wb_req_ready || pf_done_valid ||
                   done_valid || wb_rd_valid || wb_rd_done_valid || pf_wr_valid)) begin
      $display("handshake output high in reset");
      failed++;
    end
  end

endmodule
