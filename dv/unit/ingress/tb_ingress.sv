// Directed testbench of the stream front end, driven by one generated case file.
module tb_ingress;
  import wz_pkg::*;

  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned DRAIN = 400;
  localparam int unsigned ABORT_HOLD = 20;
  // The tail guard is set far below the TAIL_GUARD_BEATS of wz_top, so that a case reaches it
  // in a few hundred beats.
  localparam int unsigned TAIL_LIMIT = 256;

  logic                           clk;
  logic                           rst_n;
  llr_req_t                       llr_req;
  llr_rsp_t                       llr_rsp;
  wz_job_t        [NUM_SLOTS-1:0] job_table;
  wz_slot_state_t                 slots;
  wz_slot_tags_t                  tags;
  logic           [   SLOT_W-1:0] ctx_slot;
  wz_ing_ctx_t                    ctx;
  logic           [   SLOT_W-1:0] pack_ctx_slot;
  wz_ing_ctx_t                    pack_ctx;
  wz_regs_t                       regs;
  wz_beat_t                       beat;
  logic                           beat_valid;
  logic                           beat_ready;
  wz_ing_flags_t                  flags;
  logic                           flags_valid;
  logic                           stray;
  wz_ing_stream_t                 progress;
  logic                           progress_valid;

  wz_ingress #(
      .TAIL_LIMIT(TAIL_LIMIT)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .llr_req_i         (llr_req),
      .llr_rsp_o         (llr_rsp),
      .slots_i           (slots),
      .tags_i            (tags),
      .ctx_slot_o        (ctx_slot),
      .ctx_i             (ctx),
      .pack_ctx_slot_o   (pack_ctx_slot),
      .pack_ctx_i        (pack_ctx),
      .regs_i            (regs),
      .beat_o            (beat),
      .beat_valid_o      (beat_valid),
      .beat_ready_i      (beat_ready),
      .ing_flags_o       (flags),
      .ing_flags_valid_o (flags_valid),
      .stray_o           (stray),
      .ing_stream_o      (progress),
      .ing_stream_valid_o(progress_valid)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // JOB TABLE MODEL
  // Slot state and tags follow the table in the same cycle, and each context
  // read is answered from a register one cycle after its slot.
  function automatic wz_ing_ctx_t context_of(wz_job_t job);
    wz_ing_ctx_t entry;
    entry.idx       = job.idx;
    entry.g         = job.desc.g_raw[G_W-1:0];
    entry.c_init    = job.desc.c_init;
    entry.descr_off = job.desc.descr_off;
    entry.c         = job.seg.c;
    entry.n_e0      = job.seg.n_e0;
    entry.e0        = job.seg.e0;
    entry.e1        = job.seg.e1;
    return entry;
  endfunction

  logic [RING_IDX_W-1:0] fetch_head = '0;  // one past the newest job placed in the table
  logic                  deadline_mode;
  logic [ NUM_SLOTS-1:0] requested;
  logic [ NUM_SLOTS-1:0] cancelled;

  always_comb begin
    slots = '0;
    slots.head = fetch_head;
    slots.deadline_mode = deadline_mode;
    slots.requested = requested;
    slots.cancelled = cancelled;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      slots.busy[slot] = job_table[slot].busy;
      slots.ready[slot] = job_table[slot].ready;
      slots.accepted[slot] = job_table[slot].accepted;
      slots.abort[slot] = job_table[slot].abort;
      slots.closing[slot] = job_table[slot].closing;
      slots.lap[slot] = job_table[slot].idx[SLOT_W];
      slots.takes_beats[slot] = job_table[slot].ready &&
          !(job_table[slot].status inside {ST_DESC_ERR, ST_DUP_TAG});
      tags[slot] = job_table[slot].desc.tag;
    end
  end

  always @(posedge clk) begin
    ctx      <= context_of(job_table[ctx_slot]);
    pack_ctx <= context_of(job_table[pack_ctx_slot]);
  end

  // EXPECTED RESULTS
  typedef struct {
    int unsigned slot;
    int unsigned idx;
    int unsigned blk;
    int unsigned tag_last;
    int unsigned count;
    int unsigned first;
    int unsigned last;
    logic [BEAT_W-1:0] data;
    int unsigned e;
    int unsigned flags;
    int unsigned sat;
    int unsigned mag;
  } exp_beat_t;

  typedef struct {
    int unsigned slot;
    int unsigned truncated;
    int unsigned overrun;
    int unsigned timeout;
  } exp_flag_t;

  typedef struct {
    int unsigned slot;
    int unsigned first;
    int unsigned last;
  } exp_progress_t;

  exp_beat_t     exp_beats                                                    [$];
  exp_flag_t     exp_flags                                                    [$];
  exp_progress_t exp_progress                                                 [$];
  int unsigned   exp_stray;
  int unsigned   progress_seen;
  int unsigned   beats_seen;
  int unsigned   flags_seen;
  int unsigned   stray_seen;
  int unsigned   idle_ready;  // cycles with TREADY high and no beat presented
  int unsigned   errors;
  int unsigned   cycle;
  int unsigned   stall_pct;
  int unsigned   sink_hold;
  int unsigned   max_gap;
  int            jobs_done                                                    [int unsigned];
  int unsigned   handshakes                                                   [$];
  string         case_name;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic read_expected(string path);
    int fd;
    int unsigned n_beats, n_flags, n_progress;
    string kind;
    exp_beat_t b;
    exp_flag_t f;
    exp_progress_t p;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(fd, "%s %d %d %d %d", kind, n_beats, n_flags, exp_stray, n_progress));
    for (int unsigned n = 0; n < n_beats; n++) begin
      void'($fscanf(
          fd,
          "%s %d %d %d %d %d %d %d %h %d %d %d %d",
          kind,
          b.slot,
          b.idx,
          b.blk,
          b.tag_last,
          b.count,
          b.first,
          b.last,
          b.data,
          b.e,
          b.flags,
          b.sat,
          b.mag
      ));
      exp_beats.push_back(b);
    end
    for (int unsigned n = 0; n < n_flags; n++) begin
      void'($fscanf(fd, "%s %d %d %d %d", kind, f.slot, f.truncated, f.overrun, f.timeout));
      exp_flags.push_back(f);
    end
    for (int unsigned n = 0; n < n_progress; n++) begin
      void'($fscanf(fd, "%s %d %d %d", kind, p.slot, p.first, p.last));
      exp_progress.push_back(p);
    end
    $fclose(fd);
  endtask

  // OUTPUT CHECKS
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (beat_valid && beat_ready) begin
        beats_seen++;
        if (exp_beats.size() == 0) begin
          fail($sformatf(
               "unexpected beat slot %0d idx %0d blk %0d", beat.tag.slot, beat.tag.idx, beat.tag.blk
               ));
        end else begin
          exp_beat_t b;
          b = exp_beats.pop_front();
          if (beat.tag.slot != b.slot || beat.tag.idx != RING_IDX_W'(b.idx) ||
              beat.tag.blk != CB_W'(b.blk) || beat.tag.last != b.tag_last[0] ||
              beat.count != 5'(b.count) || beat.first != b.first[0] || beat.last != b.last[0]) begin
            fail($sformatf(
                 "beat %0d tag %0d/%0d/%0d/%0d count %0d first %0d last %0d, expected %0d/%0d/%0d/%0d count %0d first %0d last %0d",
                 beats_seen - 1,
                 beat.tag.slot,
                 beat.tag.idx,
                 beat.tag.blk,
                 beat.tag.last,
                 beat.count,
                 beat.first,
                 beat.last,
                 b.slot,
                 b.idx,
                 b.blk,
                 b.tag_last,
                 b.count,
                 b.first,
                 b.last
                 ));
          end
          if (beat.data != b.data) begin
            fail($sformatf("beat %0d data %h, expected %h", beats_seen - 1, beat.data, b.data));
          end
          if (b.last != 0) begin
            if (beat.info.tag != beat.tag || beat.info.e != E_W'(b.e) ||
                beat.info.flags != BLK_FLAGS_W'(b.flags) || beat.info.sat_cnt != SAT_CNT_W'(b.sat) ||
                beat.info.mag_sum != MAG_SUM_W'(b.mag)) begin
              fail($sformatf(
                   "block %0d/%0d info e %0d flags %h sat %0d mag %0d, expected e %0d flags %h sat %0d mag %0d",
                   b.idx,
                   b.blk,
                   beat.info.e,
                   beat.info.flags,
                   beat.info.sat_cnt,
                   beat.info.mag_sum,
                   b.e,
                   b.flags,
                   b.sat,
                   b.mag
                   ));
            end
            if (b.tag_last != 0) jobs_done[b.idx] = 1;
          end
        end
      end
      if (flags_valid) begin
        flags_seen++;
        if (exp_flags.size() == 0) begin
          fail($sformatf("unexpected flags slot %0d", flags.slot));
        end else begin
          exp_flag_t f;
          f = exp_flags.pop_front();
          if (flags.slot != SLOT_W'(f.slot) || flags.truncated != f.truncated[0] ||
              flags.overrun != f.overrun[0] || flags.timeout != f.timeout[0]) begin
            fail($sformatf(
                 "flags slot %0d t/o/to %0d%0d%0d, expected slot %0d t/o/to %0d%0d%0d",
                 flags.slot,
                 flags.truncated,
                 flags.overrun,
                 flags.timeout,
                 f.slot,
                 f.truncated,
                 f.overrun,
                 f.timeout
                 ));
          end
        end
      end
      if (progress_valid) begin
        progress_seen++;
        if (exp_progress.size() == 0) begin
          fail($sformatf(
               "unexpected stream progress slot %0d first %0d last %0d",
               progress.slot,
               progress.first,
               progress.last
               ));
        end else begin
          exp_progress_t p;
          p = exp_progress.pop_front();
          if (progress.slot != SLOT_W'(p.slot) || progress.first != p.first[0] ||
              progress.last != p.last[0]) begin
            fail($sformatf(
                 "stream progress slot %0d first %0d last %0d, expected slot %0d first %0d last %0d",
                 progress.slot,
                 progress.first,
                 progress.last,
                 p.slot,
                 p.first,
                 p.last
                 ));
          end
        end
      end
      if (stray) stray_seen++;
      if (!llr_req.tvalid && llr_rsp.tready) idle_ready++;
      if (llr_req.tvalid && llr_rsp.tready) handshakes.push_back(cycle);
      if (cycle > WATCHDOG) begin
        fail("watchdog expired");
        finish_case();
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n && (llr_rsp.tready || beat_valid || flags_valid || stray || progress_valid)) begin
      fail("output active in reset");
    end
  end

  // SINK
  always @(negedge clk) begin
    if (sink_hold != 0) begin
      sink_hold  <= sink_hold - 1;
      beat_ready <= 1'b0;
    end else begin
      beat_ready <= $urandom_range(99) >= stall_pct;
    end
  end

  // SOURCE
  function automatic wz_job_t make_job(
      int unsigned idx, int unsigned tag, int unsigned accepted, int unsigned status,
      int unsigned c, int unsigned e0, int unsigned e1, int unsigned n_e0, int unsigned g,
      int unsigned c_init, int unsigned ready, int unsigned descr_off);
    wz_job_t job;
    job                = '0;
    job.busy           = 1'b1;
    job.ready          = ready[0];
    job.accepted       = ready[0] && accepted[0];
    job.idx            = RING_IDX_W'(idx);
    job.status         = status_e'(status);
    job.desc.tag       = TAG_W'(tag);
    job.desc.g_raw     = g;
    job.desc.c_init    = 31'(c_init);
    job.desc.descr_off = descr_off[0];
    job.seg.c          = (CB_W + 2)'(c);
    job.seg.e0         = E_W'(e0);
    job.seg.e1         = E_W'(e1);
    job.seg.n_e0       = CB_W'(n_e0);
    return job;
  endfunction

  task automatic idle_source(int unsigned cycles);
    llr_req.tvalid = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  // A timeout counts only cycles with TREADY high, so a pause in which the
  // current job must time out needs at least that many of them.
  task automatic idle_timeout(int unsigned cycles, int unsigned timeout);
    int unsigned first;
    first = idle_ready;
    idle_source(cycles);
    if (idle_ready - first < timeout) begin
      fail($sformatf(
           "TREADY high in %0d idle cycles of %0d, the timeout needs %0d",
           idle_ready - first,
           cycles,
           timeout
           ));
    end
  endtask

  task automatic send_beat(int unsigned tag, int unsigned tlast, logic [BEAT_W-1:0] data);
    llr_req.tvalid = 1'b1;
    llr_req.tuser  = TAG_W'(tag);
    llr_req.tlast  = tlast[0];
    llr_req.tdata  = data;
    do @(posedge clk); while (!llr_rsp.tready);
    @(negedge clk);
    llr_req.tvalid = 1'b0;
    idle_source($urandom_range(max_gap));
  endtask

  task automatic validate_later(int unsigned slot, int unsigned delay);
    fork
      begin
        repeat (delay) @(negedge clk);
        job_table[slot].ready = 1'b1;
        job_table[slot].accepted = job_table[slot].status == ST_OK;
      end
    join_none
  endtask

  // The last n beats taken at the stream must span at most max_cycles cycles.
  task automatic check_rate(int unsigned n, int unsigned max_cycles);
    int unsigned span;
    if (handshakes.size() < n) begin
      fail($sformatf("rate check over %0d beats, only %0d taken", n, handshakes.size()));
      return;
    end
    span = handshakes[handshakes.size()-1] - handshakes[handshakes.size()-n] + 1;
    $display("rate: %0d beats in %0d cycles", n, span);
    if (span > max_cycles)
      fail($sformatf("%0d beats took %0d cycles, limit %0d", n, span, max_cycles));
  endtask

  task automatic run_stimulus(string path);
    int fd;
    string kind;
    int unsigned a, b, c, d, e, f, g, h, i, j, k, l, m, n;
    logic [BEAT_W-1:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      case (kind)
        "C": begin
          void'($fscanf(fd, "%d %d %d %d %d", a, b, c, d, e));
          regs.timeout    = TIMEOUT_W'(a);
          regs.dtx_thresh = DTX_THR_W'(b);
          max_gap         = c;
          stall_pct       = d;
          void'($urandom(e));
        end
        "J": begin
          void'($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              a,
              b,
              c,
              d,
              e,
              f,
              g,
              h,
              i,
              j,
              k,
              l,
              m,
              n
          ));
          @(negedge clk);
          job_table[a] = make_job(b, c, d, e, f, g, h, i, j, k, l, m);
          // The requested bit is set as the job takes its slot.
          requested[a] = n[0];
          cancelled[a] = 1'b0;
          // Jobs are placed in ring order, so the fetch index follows the newest one.
          if (16'(b + 1 - fetch_head) != 0 && 16'(b + 1 - fetch_head) < 16'h8000) begin
            fetch_head = 16'(b + 1);
          end
        end
        "B": begin
          void'($fscanf(fd, "%d %d %h", a, b, data));
          send_beat(a, b, data);
        end
        "P": begin
          void'($fscanf(fd, "%d", a));
          idle_source(a);
        end
        "I": begin
          void'($fscanf(fd, "%d %d", a, b));
          idle_timeout(a, b);
        end
        "S": begin
          void'($fscanf(fd, "%d", a));
          sink_hold = a;
        end
        "A": begin
          void'($fscanf(fd, "%d", a));
          job_table[a].abort = 1'b1;
          idle_source(ABORT_HOLD);
        end
        "K": begin
          // A cancel follows the abort of a requested job, or comes on its own.
          void'($fscanf(fd, "%d %d", a, b));
          if (b != 0) job_table[a].abort = 1'b1;
          cancelled[a] = 1'b1;
          idle_source(ABORT_HOLD);
        end
        "M": begin
          void'($fscanf(fd, "%d", a));
          deadline_mode = a[0];
        end
        "L": begin
          void'($fscanf(fd, "%d", a));
          if (a != TAIL_LIMIT)
            $fatal(1, "case expects a tail guard of %0d, bench has %0d", a, TAIL_LIMIT);
        end
        "V": begin
          void'($fscanf(fd, "%d %d", a, b));
          validate_later(a, b);
        end
        "W": begin
          void'($fscanf(fd, "%d", a));
          while (!jobs_done.exists(a)) @(negedge clk);
        end
        "X": begin
          void'($fscanf(fd, "%d", a));
          @(negedge clk);
          job_table[a] = '0;
          requested[a] = 1'b0;
          cancelled[a] = 1'b0;
        end
        "R": begin
          void'($fscanf(fd, "%d %d", a, b));
          check_rate(a, b);
        end
        "E": break;
        default: $fatal(1, "unknown command %s", kind);
      endcase
    end
    $fclose(fd);
  endtask

  task automatic finish_case();
    if (exp_beats.size() != 0) fail($sformatf("%0d expected beats missing", exp_beats.size()));
    if (exp_flags.size() != 0)
      fail($sformatf("%0d expected flag pulses missing", exp_flags.size()));
    if (exp_progress.size() != 0)
      fail($sformatf("%0d expected stream progress reports missing", exp_progress.size()));
    if (stray_seen != exp_stray) fail($sformatf("stray %0d, expected %0d", stray_seen, exp_stray));
    $display("beats %0d flags %0d stray %0d progress %0d cycles %0d", beats_seen, flags_seen,
             stray_seen, progress_seen, cycle);
    if (errors == 0) $display("CASE %s PASS", case_name);
    else $display("CASE %s FAIL (%0d errors)", case_name, errors);
    $finish;
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("case=%s", case_name)) $fatal(1, "no +case given");
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    errors         = 0;
    cycle          = 0;
    beats_seen     = 0;
    flags_seen     = 0;
    stray_seen     = 0;
    progress_seen  = 0;
    deadline_mode  = 1'b0;
    requested      = '0;
    cancelled      = '0;
    idle_ready     = 0;
    sink_hold      = 0;
    stall_pct      = 0;
    max_gap        = 0;
    job_table      = '0;
    regs           = '0;
    llr_req        = '0;
    beat_ready     = 1'b0;
    rst_n          = 1'b1;
    llr_req.tvalid = 1'b1;
    read_expected({dir, "/", case_name, ".exp"});
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    llr_req.tvalid = 1'b0;
    rst_n = 1'b1;
    run_stimulus({dir, "/", case_name, ".stim"});
    while (exp_beats.size() != 0) @(negedge clk);
    idle_source(DRAIN);
    finish_case();
  end

endmodule
