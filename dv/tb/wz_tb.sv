// Top-level testbench that replays one model vector directory against wz_top.
module wz_tb #(
    parameter int unsigned ENGINES = 2
);

  import wz_pkg::*;
  import wz_tb_pkg::*;

  function automatic wz_cfg_t design_cfg();
    wz_cfg_t cfg = WZ_CFG_DEFAULT;
    cfg.engines = $bits(cfg.engines)'(ENGINES);
    return cfg;
  endfunction

  localparam wz_cfg_t CFG = design_cfg();

  localparam time HALF_PERIOD = 1302ps;
  localparam time QUARTER_PERIOD = 651ps;
  localparam int unsigned POLL_CYCLES = 200;
  localparam int unsigned DRAIN_CYCLES = 2000;

  // REGISTER OFFSETS
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_RESTART = 12'h00C;
  localparam logic [11:0] REG_DESC_BASE_LO = 12'h010;
  localparam logic [11:0] REG_DESC_BASE_HI = 12'h014;
  localparam logic [11:0] REG_RING_LOG2 = 12'h018;
  localparam logic [11:0] REG_DESC_TAIL = 12'h01C;
  localparam logic [11:0] REG_DESC_HEAD = 12'h020;
  localparam logic [11:0] REG_CMPL_BASE_LO = 12'h024;
  localparam logic [11:0] REG_CMPL_BASE_HI = 12'h028;
  localparam logic [11:0] REG_CMPL_HEAD = 12'h02C;
  localparam logic [11:0] REG_CMPL_TAIL = 12'h030;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h040;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h044;
  localparam logic [11:0] REG_FATAL_INDEX = 12'h048;
  localparam logic [11:0] REG_ABORT = 12'h050;
  localparam logic [11:0] REG_ABORT_STATUS = 12'h054;
  localparam logic [11:0] REG_DTX_THRESH = 12'h060;
  localparam logic [11:0] REG_TIMEOUT = 12'h064;
  localparam logic [11:0] REG_CNT_DONE = 12'h070;
  localparam logic [11:0] REG_CNT_REJECTED = 12'h074;
  localparam logic [11:0] REG_CNT_DROPPED = 12'h078;
  localparam logic [11:0] REG_CNT_BLK_FAIL = 12'h07C;
  localparam logic [11:0] REG_CNT_HARQ_ERR = 12'h080;
  localparam logic [11:0] REG_UNMAPPED = 12'h0FC;

  localparam logic [31:0] ID_VALUE = 32'h575A_0100;

  // DOWNLINK REGISTER OFFSETS
  localparam logic [11:0] REG_DL_ID = 12'h800;
  localparam logic [11:0] REG_DL_CTRL = 12'h804;
  localparam logic [11:0] REG_DL_STATUS = 12'h808;
  localparam logic [11:0] REG_DL_RESTART = 12'h80C;
  localparam logic [11:0] REG_DL_DESC_BASE_LO = 12'h810;
  localparam logic [11:0] REG_DL_DESC_BASE_HI = 12'h814;
  localparam logic [11:0] REG_DL_RING_LOG2 = 12'h818;
  localparam logic [11:0] REG_DL_DESC_TAIL = 12'h81C;
  localparam logic [11:0] REG_DL_DESC_HEAD = 12'h820;
  localparam logic [11:0] REG_DL_CMPL_BASE_LO = 12'h824;
  localparam logic [11:0] REG_DL_CMPL_BASE_HI = 12'h828;
  localparam logic [11:0] REG_DL_CMPL_HEAD = 12'h82C;
  localparam logic [11:0] REG_DL_CMPL_TAIL = 12'h830;
  localparam logic [11:0] REG_DL_IRQ_STATUS = 12'h840;
  localparam logic [11:0] REG_DL_IRQ_ENABLE = 12'h844;
  localparam logic [11:0] REG_DL_FATAL_INDEX = 12'h848;
  localparam logic [11:0] REG_DL_ABORT = 12'h850;
  localparam logic [11:0] REG_DL_ABORT_STATUS = 12'h854;
  localparam logic [11:0] REG_DL_CNT_DONE = 12'h870;
  localparam logic [11:0] REG_DL_CNT_REJECTED = 12'h874;
  localparam logic [11:0] REG_DL_CNT_BLOCKS = 12'h878;
  localparam logic [11:0] REG_DL_UNMAPPED = 12'hFFC;

  localparam logic [31:0] DL_ID_VALUE = 32'h575A_D100;

  typedef struct {
    int unsigned first;   // job whose completion response is held
    int unsigned second;  // job whose last descriptor beat is held
    int          offset;  // cycles from that beat to the response
  } meet_t;
  typedef meet_t meet_list_t[$];

  typedef struct {
    int unsigned job;     // overrun job whose write responses are held
    int unsigned beat;    // stream position of its held extra beat
    int          offset;  // cycles from the beat's release to the responses' release
  } flag_meet_t;
  typedef flag_meet_t flag_list_t[$];

  typedef struct {
    int unsigned job;    // job whose first HARQ read is timed
    int unsigned other;  // job whose completion address must come later
  } harq_order_t;
  typedef harq_order_t order_list_t[$];

  // RUN SETTINGS
  string         test_name = "top";
  string         vector_dir;
  bit            reset_mode;
  addr_t         desc_base;
  addr_t         cmpl_base;
  int unsigned   ring_log2;
  int unsigned   dtx_thresh;
  int unsigned   timeout_cycles;
  int unsigned   job_count;
  longint        max_cycles;
  int unsigned   sys_lat_min;
  int unsigned   sys_lat_max;
  int unsigned   harq_lat_min;
  int unsigned   harq_lat_max;
  int unsigned   gap_pct;
  int unsigned   axi_ready_pct = 80;
  int            completion_fault = -1;  // completion entry whose first write fails
  bit            incremental;  // doorbell and CMPL_TAIL advanced during the run
  bit            check_balance;  // config key engine_balance
  int unsigned   sys_write_hold;  // config key, cycles
  int unsigned   sys_w_ready_pct = 100;  // config key, WREADY of the system memory
  int            sys_aw_ready_pct = -1;  // config key, AWREADY of the system memory
  bit            sys_w_before_aw;  // config key, system WREADY before the write address
  bit            ready_pct_given;  // +axi_ready_pct overrides the config key
  meet_list_t    meets;  // config key meet, in ring order
  flag_list_t    flag_meets;  // config key flag_meet
  order_list_t   harq_orders;  // config key harq_before_cmpl

  // TESTBENCH STATE
  logic          clk = 1'b0;
  logic          rst_n = 1'b1;
  logic          stream_enable = 1'b0;
  longint        cycle = 0;
  longint        watchdog_start = 0;
  int            errors = 0;
  bit            aborting;  // a reset was injected and the running sequence must stop
  bit            run_done;
  int unsigned   restarts = 0;
  longint        reset_cycle = -1;

  // DUT PORTS
  llr_req_t      llr_req;
  llr_req_t      ring_stream_req;  // wz_llr_source, ring order
  llr_req_t      sched_stream_req;  // wz_llr_req_source, request order
  llr_rsp_t      llr_rsp;
  llr_cmd_req_t  llr_cmd_req;
  llr_cmd_rsp_t  llr_cmd_rsp;
  axi_sys_req_t  sys_req;
  axi_sys_rsp_t  sys_rsp;
  axi_harq_req_t harq_req;
  axi_harq_rsp_t harq_rsp;
  apb_req_t      apb_req;
  apb_rsp_t      apb_rsp;
  logic          irq;

  always #(HALF_PERIOD) clk = ~clk;

  // DESIGN
  wz_top #(
      .CFG       (CFG),
      .llr_req_t (llr_req_t),
      .llr_rsp_t (llr_rsp_t),
      .sys_req_t (axi_sys_req_t),
      .sys_rsp_t (axi_sys_rsp_t),
      .harq_req_t(axi_harq_req_t),
      .harq_rsp_t(axi_harq_rsp_t),
      .apb_req_t (apb_req_t),
      .apb_rsp_t (apb_rsp_t)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_llr_req_i     (llr_req),
      .s_llr_rsp_o     (llr_rsp),
      .m_llr_req_o     (llr_cmd_req),
      .m_llr_rsp_i     (llr_cmd_rsp),
      .m_axi_sys_req_o (sys_req),
      .m_axi_sys_rsp_i (sys_rsp),
      .m_axi_harq_req_o(harq_req),
      .m_axi_harq_rsp_i(harq_rsp),
      .s_apb_req_i     (apb_req),
      .s_apb_rsp_o     (apb_rsp),
      .irq_o           (irq)
  );

  // MODELS
  wz_apb_master u_apb (
      .clk  (clk),
      .rst_n(rst_n),
      .req_o(apb_req),
      .rsp_i(apb_rsp)
  );

  wz_llr_source u_stream (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable_i (stream_enable),
      .gap_pct_i(gap_pct),
      .req_o    (ring_stream_req),
      .rsp_i    (llr_rsp)
  );

  wz_axi_mem #(
      .NAME     ("sys"),
      .DATA_W   (SYS_DATA_W),
      .ID_W     (SYS_ID_W),
      .axi_req_t(axi_sys_req_t),
      .axi_rsp_t(axi_sys_rsp_t)
  ) u_sys_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(sys_req),
      .rsp_o(sys_rsp)
  );

  wz_axi_mem #(
      .NAME           ("harq"),
      .DATA_W         (HARQ_DATA_W),
      .ID_W           (HARQ_ID_W),
      .axi_req_t      (axi_harq_req_t),
      .axi_rsp_t      (axi_harq_rsp_t),
      .MAX_OUTSTANDING(48)
  ) u_harq_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(harq_req),
      .rsp_o(harq_rsp)
  );

  wz_cmpl_checker u_checker ();

  // DOWNLINK SETTINGS
  bit dl_active;  // the vectors hold downlink jobs
  addr_t dl_desc_base;
  addr_t dl_cmpl_base;
  int unsigned dl_ring_log2 = 3;
  int unsigned dl_job_count;
  longint dl_max_cycles;
  int unsigned dl_restarts_expected;
  int unsigned dl_reset_writes;  // reset after this many coded-bit beats
  int unsigned dl_loop_down[$];  // downlink job whose coded bits feed uplink job dl_loop_up
  int unsigned dl_loop_up[$];
  int unsigned dl_loop_amplitude = 16;
  int unsigned dl_restarts = 0;
  bit dl_finished;
  typedef struct {
    int job;
    int failed;  // payload beat answered with an error
    int last;    // beat of the same block still unrequested at that response
  } dl_error_request_t;
  dl_error_request_t dl_error_requests[$];

  wz_dl_checker u_dl_checker ();

  `include "wz_tb_dl.svh"

  // UCI REGISTER OFFSETS
  localparam logic [11:0] REG_UCI_ID = 12'hC00;
  localparam logic [11:0] REG_UCI_CTRL = 12'hC04;
  localparam logic [11:0] REG_UCI_STATUS = 12'hC08;
  localparam logic [11:0] REG_UCI_RESTART = 12'hC0C;
  localparam logic [11:0] REG_UCI_DESC_BASE_LO = 12'hC10;
  localparam logic [11:0] REG_UCI_DESC_BASE_HI = 12'hC14;
  localparam logic [11:0] REG_UCI_RING_LOG2 = 12'hC18;
  localparam logic [11:0] REG_UCI_DESC_TAIL = 12'hC1C;
  localparam logic [11:0] REG_UCI_DESC_HEAD = 12'hC20;
  localparam logic [11:0] REG_UCI_CMPL_BASE_LO = 12'hC24;
  localparam logic [11:0] REG_UCI_CMPL_BASE_HI = 12'hC28;
  localparam logic [11:0] REG_UCI_CMPL_HEAD = 12'hC2C;
  localparam logic [11:0] REG_UCI_CMPL_TAIL = 12'hC30;
  localparam logic [11:0] REG_UCI_IRQ_STATUS = 12'hC40;
  localparam logic [11:0] REG_UCI_IRQ_ENABLE = 12'hC44;
  localparam logic [11:0] REG_UCI_FATAL_INDEX = 12'hC48;
  localparam logic [11:0] REG_UCI_ABORT = 12'hC50;
  localparam logic [11:0] REG_UCI_ABORT_STATUS = 12'hC54;
  localparam logic [11:0] REG_UCI_DTX_THRESH = 12'hC60;
  localparam logic [11:0] REG_UCI_CNT_DONE = 12'hC70;
  localparam logic [11:0] REG_UCI_CNT_REJECTED = 12'hC74;
  localparam logic [11:0] REG_UCI_CNT_BLOCKS = 12'hC78;
  localparam logic [11:0] REG_UCI_CNT_CRC_FAIL = 12'hC7C;
  localparam logic [11:0] REG_UCI_CNT_DTX = 12'hC80;
  localparam logic [11:0] REG_UCI_UNMAPPED = 12'hCFC;

  localparam logic [31:0] UCI_ID_VALUE = 32'h575A_C100;

  // System port IDs of the UCI requesters (interface specification, UCI system port)
  localparam logic [SYS_ID_W-1:0] UCI_ID_QUEUE = SYS_ID_W'(5);
  localparam logic [SYS_ID_W-1:0] UCI_ID_LLR = SYS_ID_W'(6);
  localparam logic [SYS_ID_W-1:0] UCI_ID_PAYLOAD = SYS_ID_W'(7);

  // UCI SETTINGS
  bit uci_active;  // the vectors hold UCI jobs
  addr_t uci_desc_base;
  addr_t uci_cmpl_base;
  int unsigned uci_ring_log2 = 4;
  int unsigned uci_job_count;
  int unsigned uci_dtx_thresh;
  longint uci_max_cycles;
  int unsigned uci_rejected;
  int unsigned uci_blocks;
  int unsigned uci_crc_fail;
  int unsigned uci_dtx;
  logic [5:1] uci_causes;
  int unsigned uci_restarts_expected;
  longint uci_bound;  // cycles from the first descriptor read to the last completion response
  int unsigned uci_restarts;
  bit uci_finished;

  wz_uci_checker u_uci_checker ();

  `include "wz_tb_uci.svh"
  `include "wz_tb_uci_stage.svh"

  // IRQ MONITOR
  bit irq_seen_since_start = 0;

  always @(posedge clk) begin
    if (!rst_n) irq_seen_since_start <= 0;
    else if (irq) irq_seen_since_start <= 1;
  end

  // WRITE DATA LEAD
  // The W beats of a burst may lead their AW only while every earlier burst's AW has been
  // accepted (interface specification, AXI usage). An AW taken in the same cycle counts as
  // accepted. W beats taken ahead of their own AW are counted for the cover line.
  localparam int unsigned LEAD_REPORTS = 5;

  longint      sys_aw_taken;
  longint      sys_w_bursts;
  longint      sys_w_early;
  int unsigned sys_lead_errors;
  longint      harq_aw_taken;
  longint      harq_w_bursts;
  longint      harq_w_early;
  int unsigned harq_lead_errors;

  task automatic check_w_lead(string port, bit aw_fire, bit w_fire, bit w_last,
                              ref longint aw_taken, ref longint w_bursts, ref longint w_early,
                              ref int unsigned reports);
    if (aw_fire) aw_taken++;
    if (!w_fire) return;
    if (w_bursts > aw_taken) begin
      if (reports < LEAD_REPORTS)
        fail($sformatf(
             "%s W beat of burst %0d at cycle %0d with only %0d write addresses accepted",
             port,
             w_bursts,
             cycle,
             aw_taken
             ));
      else errors++;
      reports++;
    end
    if (w_bursts == aw_taken) w_early++;
    if (w_last) w_bursts++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      sys_aw_taken  = 0;
      sys_w_bursts  = 0;
      harq_aw_taken = 0;
      harq_w_bursts = 0;
    end else begin
      check_w_lead("sys", sys_req.aw_valid && sys_rsp.aw_ready, sys_req.w_valid && sys_rsp.w_ready,
                   sys_req.w.last, sys_aw_taken, sys_w_bursts, sys_w_early, sys_lead_errors);
      check_w_lead("harq", harq_req.aw_valid && harq_rsp.aw_ready,
                   harq_req.w_valid && harq_rsp.w_ready, harq_req.w.last, harq_aw_taken,
                   harq_w_bursts, harq_w_early, harq_lead_errors);
    end
  end

  // SLOT TIME
  // From the first cycle a beat is offered to the last completion write response. System
  // writes share one ID, so responses return in address order.
  longint first_offer_cycle = -1;
  longint last_cmpl_b_cycle = -1;
  bit     cmpl_write_queue       [$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (first_offer_cycle < 0 && llr_req.tvalid) first_offer_cycle <= cycle;
      if (sys_req.aw_valid && sys_rsp.aw_ready)
        cmpl_write_queue.push_back(
            sys_req.aw.addr >= cmpl_base &&
                                   sys_req.aw.addr < cmpl_base + (addr_t'(32) << ring_log2));
      if (sys_rsp.b_valid && sys_req.b_ready && cmpl_write_queue.size() > 0) begin
        if (cmpl_write_queue.pop_front()) last_cmpl_b_cycle <= cycle;
      end
    end else begin
      first_offer_cycle <= -1;
      cmpl_write_queue.delete();
    end
  end

  // CYCLE COUNT AND WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (max_cycles > 0 && cycle - watchdog_start > max_cycles) begin
      $display("ERROR watchdog: run not finished within %0d cycles", max_cycles);
      errors++;
      finish_run(1);
    end
  end

  // TIMING LOG
  // With +timing_log=FILE every accepted beat and every completion address handshake is
  // written as "beat N CYCLE" or "cmpl N CYCLE", for the completion-time check of a campaign.
  int          timing_fd = 0;
  int unsigned beats_logged = 0;

  always @(posedge clk) begin
    if (timing_fd != 0 && rst_n) begin
      if (llr_req.tvalid && llr_rsp.tready) begin
        $fdisplay(timing_fd, "beat %0d %0d", beats_logged, cycle);
        beats_logged++;
      end
      if (sys_req.aw_valid && sys_rsp.aw_ready && sys_req.aw.addr >= cmpl_base &&
          sys_req.aw.addr < cmpl_base + (addr_t'(CMPL_BYTES) << ring_log2))
        $fdisplay(
            timing_fd, "cmpl %0d %0d", (sys_req.aw.addr - cmpl_base) / addr_t'(CMPL_BYTES), cycle
        );
    end
  end

  // RESET WINDOW
  // Mirrors the two-flop release inside the block. Outputs are checked against the
  // mirrored reset, which covers rst_n low and the two synchronizer cycles.
  logic [1:0] release_sync;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_sync <= 2'b00;
    else release_sync <= {release_sync[0], 1'b1};
  end

  // The first two edges are skipped, because flops that start low-reset from time zero
  // only take their reset value at the first edge.
  int unsigned power_on_edges = 0;

  always @(posedge clk) begin
    if (power_on_edges < 2) power_on_edges <= power_on_edges + 1;
    else if (!release_sync[1]) begin
      if (llr_rsp.tready || apb_rsp.pready || irq || sys_req.ar_valid || sys_req.aw_valid ||
          sys_req.w_valid || sys_req.r_ready || sys_req.b_ready || harq_req.ar_valid ||
          harq_req.aw_valid || harq_req.w_valid || harq_req.r_ready || harq_req.b_ready) begin
        $display("ERROR reset: output high at cycle %0d: tready %0b pready %0b irq %0b %s", cycle,
                 llr_rsp.tready, apb_rsp.pready, irq,
                 $sformatf("sys ar/aw/w/r/b %0b%0b%0b%0b%0b harq ar/aw/w/r/b %0b%0b%0b%0b%0b",
                           sys_req.ar_valid, sys_req.aw_valid, sys_req.w_valid, sys_req.r_ready,
                           sys_req.b_ready, harq_req.ar_valid, harq_req.aw_valid, harq_req.w_valid,
                           harq_req.r_ready, harq_req.b_ready));
        errors++;
      end
    end
  end

  // HELPERS
  task automatic fail(string message);
    $display("ERROR %s", message);
    errors++;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) begin
      if (aborting) return;
      @(posedge clk);
    end
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data);
    if (aborting) return;
    u_apb.apb_write(addr, data);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    data = '0;
    if (aborting) return;
    u_apb.apb_read(addr, data);
  endtask

  task automatic reg_expect(logic [11:0] addr, logic [31:0] mask, logic [31:0] value, string name);
    logic [31:0] data;
    reg_read(addr, data);
    if (aborting) return;
    if ((data & mask) !== value)
      fail($sformatf(
           "register %s read 0x%08h, expected 0x%08h under mask 0x%08h", name, data, value, mask));
  endtask

  task automatic finish_run(bit failed);
    int total = errors + u_apb.errors + u_sys_mem.errors + u_harq_mem.errors;
    if (timing_fd != 0) $fclose(timing_fd);
    timing_fd = 0;
    $display("cover: stream gaps %0d, TREADY stalls %0d, restarts %0d, reset at cycle %0d",
             u_stream.gap_cycles, u_stream.stall_cycles, restarts, reset_cycle);
    $display("cover: sys reads open %0d, writes open %0d, SLVERR %0d, R stalls %0d",
             u_sys_mem.max_reads_open, u_sys_mem.max_writes_open, u_sys_mem.errors_injected,
             u_sys_mem.r_backpressure);
    $display("cover: harq reads open %0d, writes open %0d, SLVERR %0d", u_harq_mem.max_reads_open,
             u_harq_mem.max_writes_open, u_harq_mem.errors_injected);
    $display("cover: W beats ahead of their address sys %0d, harq %0d", sys_w_early, harq_w_early);
    if (sched_run && failed)
      $display("ERROR command script %s", sched_command_now < 0 ? "done, completions missing" :
               $sformatf("at line %0d: %s", sched_command_now + 1, sched_commands[sched_command_now]));
    if (failed || total > 0) begin
      $display("FAIL %s (%0d errors, cycle %0d)", test_name, total, cycle);
      $fatal(1, "test failed");
    end
    $display(
        "slot time: first beat offered at cycle %0d, last completion response at cycle %0d, %0d cycles",
        first_offer_cycle, last_cmpl_b_cycle, last_cmpl_b_cycle - first_offer_cycle);
    if (dl_active)
      $display(
          "dl slot time: first descriptor read at cycle %0d, last completion response at cycle %0d, %0d cycles",
          dl_first_read_cycle,
          dl_last_cmpl_b_cycle,
          dl_last_cmpl_b_cycle - dl_first_read_cycle
      );
    $display("PASS %s (cycle %0d)", test_name, cycle);
    $finish;
  endtask

  // VECTOR LOADING
  task automatic read_config(string path);
    int fd;
    string line;
    string key;
    string value;
    bit seen[string];
    string required[$] = '{
        "desc_base",
        "cmpl_base",
        "ring_log2",
        "dtx_thresh",
        "timeout",
        "jobs",
        "max_cycles",
        "sys_lat_min",
        "sys_lat_max",
        "harq_lat_min",
        "harq_lat_max",
        "gap_pct"
    };
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      finish_run(1);
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (skip_line(line)) continue;
      if ($sscanf(line, "%s %s", key, value) != 2) begin
        fail($sformatf("malformed config line '%s'", line));
        continue;
      end
      seen[key] = 1;
      case (key)
        "desc_base": desc_base = addr_t'(value.atohex());
        "cmpl_base": cmpl_base = addr_t'(value.atohex());
        "ring_log2": ring_log2 = value.atoi();
        "dtx_thresh": dtx_thresh = value.atoi();
        "timeout": timeout_cycles = value.atoi();
        "jobs": job_count = value.atoi();
        "max_cycles": max_cycles = longint'(value.atoi());
        "sys_lat_min": sys_lat_min = value.atoi();
        "sys_lat_max": sys_lat_max = value.atoi();
        "harq_lat_min": harq_lat_min = value.atoi();
        "harq_lat_max": harq_lat_max = value.atoi();
        "gap_pct": gap_pct = value.atoi();
        "engine_balance": check_balance = value.atoi() != 0;
        "sys_write_hold": sys_write_hold = value.atoi();
        "sys_w_ready_pct": sys_w_ready_pct = value.atoi();
        "sys_aw_ready_pct": sys_aw_ready_pct = value.atoi();
        "sys_w_before_aw": sys_w_before_aw = value.atoi() != 0;
        "axi_ready_pct": if (!ready_pct_given) axi_ready_pct = value.atoi();
        "meet": begin
          meet_t meet;
          if ($sscanf(line, "meet %d %d %d", meet.first, meet.second, meet.offset) == 3)
            meets.push_back(meet);
          else fail($sformatf("malformed config line '%s'", line));
        end
        "flag_meet": begin
          flag_meet_t meet;
          if ($sscanf(line, "flag_meet %d %d %d", meet.job, meet.beat, meet.offset) == 3)
            flag_meets.push_back(meet);
          else fail($sformatf("malformed config line '%s'", line));
        end
        "harq_before_cmpl": begin
          harq_order_t order;
          if ($sscanf(line, "harq_before_cmpl %d %d", order.job, order.other) == 2)
            harq_orders.push_back(order);
          else fail($sformatf("malformed config line '%s'", line));
        end
        default: ;
      endcase
      read_dl_config(key, value, line);
      read_uci_config(key, value, line);
      read_uci_stage_config(key, value, line);
    end
    $fclose(fd);
    foreach (required[i])
      if (!seen.exists(required[i])) fail({"config key missing: ", required[i]});
    if (ring_log2 < 1 || ring_log2 > 12) fail($sformatf("ring_log2 %0d out of range", ring_log2));
    if (job_count > (1 << ring_log2))
      fail($sformatf("%0d jobs do not fit a ring of %0d", job_count, 1 << ring_log2));
    if (max_cycles <= 0) fail("max_cycles must be positive");
  endtask

  // Loads memories, faults, allowed ranges and the stream. Used again after a reset.
  task automatic load_vectors();
    string faults_path = {vector_dir, "/faults.txt"};
    u_sys_mem.clear();
    u_harq_mem.clear();
    u_sys_mem.configure(sys_lat_min, sys_lat_max, axi_ready_pct);
    u_sys_mem.w_ready_pct  = sys_w_ready_pct;
    u_sys_mem.aw_ready_pct = sys_aw_ready_pct;
    u_sys_mem.w_before_aw  = sys_w_before_aw;
    u_harq_mem.configure(harq_lat_min, harq_lat_max, axi_ready_pct);
    if (u_sys_mem.preload(
            {vector_dir, "/mem_init.txt"}
        ) < 0 || u_harq_mem.preload(
            {vector_dir, "/mem_init.txt"}
        ) < 0)
      fail("cannot load mem_init.txt");
    if (u_harq_mem.load_allowed({vector_dir, "/harq_allowed.txt"}) < 0)
      fail("cannot load harq_allowed.txt");
    if (file_exists(faults_path)) begin
      if (u_sys_mem.load_faults(
              faults_path, "slverr_sys"
          ) < 0 || u_harq_mem.load_faults(
              faults_path, "slverr_harq"
          ) < 0)
        fail("cannot load faults.txt");
    end
    if (completion_fault >= 0) begin
      int unsigned offset = CMPL_BYTES * completion_fault;
      u_sys_mem.faults.push_back(cmpl_base + addr_t'(offset));
    end
    if (u_stream.load({vector_dir, "/stream.txt"}) < 0) fail("cannot load stream.txt");
    if (!file_exists({vector_dir, "/expect.txt"})) fail("expect.txt missing");
    u_checker.learn_jobs(u_sys_mem.mem, desc_base, cmpl_base, 1 << ring_log2, job_count);
    if (u_checker.load_mask({vector_dir, "/expect_mask.txt"}) < 0)
      fail("cannot load expect_mask.txt");
    read_aborts({vector_dir, "/aborts.txt"});
    load_downlink();
    load_uci();
  endtask

  // RESET
  task automatic assert_reset(int unsigned hold_cycles);
    @(posedge clk);
    #(QUARTER_PERIOD);
    rst_n = 1'b0;
    stream_enable = 1'b0;
    repeat (hold_cycles) @(posedge clk);
  endtask

  // The block leaves reset on the second edge after release. A transfer queued after the
  // first edge has its setup phase in the cycle that starts at the second.
  task automatic release_reset();
    #(QUARTER_PERIOD);
    rst_n = 1'b1;
    @(posedge clk);
    if (dl_reset_writes > 0)
      reg_expect(REG_DL_ID, 32'hFFFF_FFFF, DL_ID_VALUE, "DL_ID in the first cycle after reset");
    else reg_expect(REG_ID, 32'hFFFF_FFFF, ID_VALUE, "ID in the first cycle after reset");
    if (u_apb.aborted) fail("first access after reset did not complete");
    reg_expect(REG_CTRL, 32'h0000_0003, 32'h0, "CTRL after reset");
  endtask

  // JOB SET
  task automatic check_head(logic [31:0] head, ref logic [15:0] last_head);
    int unsigned written = u_checker.completions_written(u_sys_mem.write_log);
    if (head[15:0] < last_head)
      fail($sformatf("CMPL_HEAD went back from %0d to %0d", last_head, head[15:0]));
    if (int'(head[15:0]) > written)
      fail($sformatf("CMPL_HEAD %0d ahead of %0d completions written with OKAY", head[15:0], written
           ));
    if (int'(head[15:0]) > job_count)
      fail($sformatf("CMPL_HEAD %0d beyond %0d jobs", head[15:0], job_count));
    last_head = head[15:0];
  endtask

  task automatic handle_halt();
    logic [31:0] status;
    logic [31:0] index;
    logic [31:0] irq_status;
    logic [31:0] head;
    reg_read(REG_STATUS, status);
    if (aborting || !status[1]) return;
    reg_read(REG_FATAL_INDEX, index);
    reg_read(REG_IRQ_STATUS, irq_status);
    reg_read(REG_CMPL_HEAD, head);
    if (aborting) return;
    if (!irq_status[2]) fail("HALTED without IRQ_STATUS.FATAL");
    if (index[15:0] != head[15:0])
      fail($sformatf("FATAL_INDEX %0d differs from CMPL_HEAD %0d", index[15:0], head[15:0]));
    if (status[0]) fail("STATUS shows RUNNING and HALTED together");
    $display("rings halted at completion %0d, restarting", index[15:0]);
    reg_write(REG_IRQ_STATUS, 32'h0000_0004);
    reg_write(REG_RESTART, 32'h0000_0001);
    restarts++;
  endtask

  task automatic run_job_set();
    logic [31:0] data;
    logic [15:0] last_head = 0;
    logic [15:0] tail = 0;
    int unsigned doorbell;
    bit seen_irq = 0;
    int unsigned idle_wait;

    // Identification and an unmapped read
    reg_expect(REG_ID, 32'hFFFF_FFFF, ID_VALUE, "ID");
    reg_expect(REG_UNMAPPED, 32'hFFFF_FFFF, 32'h0, "unmapped offset");
    reg_expect(REG_STATUS, 32'h0000_00F7, 32'h0000_0004, "STATUS after reset");

    // Ring programming
    reg_write(REG_DESC_BASE_LO, desc_base[31:0]);
    reg_write(REG_DESC_BASE_HI, 32'(desc_base[47:32]));
    reg_write(REG_CMPL_BASE_LO, cmpl_base[31:0]);
    reg_write(REG_CMPL_BASE_HI, 32'(cmpl_base[47:32]));
    reg_write(REG_RING_LOG2, ring_log2);
    reg_write(REG_DTX_THRESH, dtx_thresh);
    reg_write(REG_TIMEOUT, timeout_cycles);
    reg_write(REG_CTRL, 32'h0000_0003);
    reg_expect(REG_RING_LOG2, 32'h0000_000F, ring_log2, "RING_LOG2");
    reg_expect(REG_TIMEOUT, 32'h00FF_FFFF, timeout_cycles, "TIMEOUT");
    if (aborting) return;

    stream_enable = 1'b1;
    doorbell = incremental ? 1 : job_count;
    if (first_doorbell > 0 && first_doorbell < job_count) doorbell = first_doorbell;
    reg_write(REG_DESC_TAIL, doorbell);

    // Completion polling
    while (last_head != job_count[15:0] && !aborting) begin
      idle_wait = 0;
      while (!irq && idle_wait < POLL_CYCLES && !aborting) begin
        @(posedge clk);
        idle_wait++;
      end
      if (irq) seen_irq = 1;
      reg_read(REG_CMPL_HEAD, data);
      if (aborting) return;
      check_head(data, last_head);
      if (last_head != tail) begin
        wait_cycles(3);
        if (!irq && !aborting)
          fail($sformatf("irq low with CMPL_HEAD %0d and CMPL_TAIL %0d", last_head, tail));
      end
      handle_halt();

      // Software consumes completions and rings the doorbell a few jobs at a time.
      if (incremental) begin
        if (last_head != tail) begin
          tail = last_head;
          reg_write(REG_CMPL_TAIL, 32'(tail));
        end
        if (doorbell < job_count && $urandom_range(1, 0) == 1) begin
          doorbell += $urandom_range(3, 1);
          if (doorbell > job_count) doorbell = job_count;
          reg_write(REG_DESC_TAIL, doorbell);
        end
      end else if (irq && last_head != job_count[15:0]) begin
        wait_cycles(POLL_CYCLES / 2);
      end
    end
    if (aborting) return;
    // The last completion can land while CMPL_HEAD is being read, after the poll
    // loop last sampled irq, so the interrupt is given a few cycles to show.
    if (!seen_irq) begin
      wait_cycles(4);
      if (irq || irq_seen_since_start) seen_irq = 1;
    end
    if (job_count > 0 && !seen_irq) fail("irq never rose");
    if (completion_fault >= 0 && completion_fault < int'(job_count) && restarts != 1)
      fail($sformatf("%0d restarts after a failed completion write", restarts));

    // Consume and check the interrupt drops
    reg_write(REG_CMPL_TAIL, job_count);
    wait_cycles(4);
    if (aborting) return;
    if (irq) fail("irq still high after CMPL_TAIL caught up with CMPL_HEAD");
    reg_expect(REG_IRQ_STATUS, 32'h0000_0001, 32'h0, "IRQ_STATUS.CMPL");
    reg_expect(REG_DESC_HEAD, 32'h0000_FFFF, job_count, "DESC_HEAD");
    reg_expect(REG_CNT_DONE, 32'hFFFF_FFFF, job_count, "CNT_DONE");
    reg_expect(REG_STATUS, 32'h0000_00F6, 32'h0000_0004, "STATUS at the end");

    // Drain
    while (dl_active && !dl_finished && !aborting) @(posedge clk);
    while (uci_active && !uci_finished && !aborting) @(posedge clk);
    idle_wait = 0;
    while (!(u_sys_mem.idle() && u_harq_mem.idle()) && idle_wait < DRAIN_CYCLES && !aborting) begin
      @(posedge clk);
      idle_wait++;
    end
    if (aborting) return;
    if (idle_wait >= DRAIN_CYCLES) fail("AXI transactions still open after the last completion");
    if (!u_stream.finished())
      $display("note: %0d of %0d stream beats taken", u_stream.accepted, u_stream.beats.size());

    check_registers();
  endtask

  // Counters and error causes against the expected completions, then the interrupt
  // equation with every cause enabled and after write-one-to-clear.
  task automatic check_registers();
    reg_summary_t summary;
    logic [31:0] irq_status;
    u_checker.expected_registers({vector_dir, "/expect.txt"}, job_count, summary);
    if (!u_stream.finished()) summary.causes_known[3] = 1'b0;
    reg_expect(REG_CNT_REJECTED, 32'hFFFF_FFFF, summary.rejected, "CNT_REJECTED");
    reg_expect(REG_CNT_BLK_FAIL, 32'hFFFF_FFFF, summary.blocks_failed, "CNT_BLK_FAIL");
    if (summary.harq_errors_known)
      reg_expect(REG_CNT_HARQ_ERR, 32'hFFFF_FFFF, summary.harq_errors, "CNT_HARQ_ERR");
    if (summary.dropped_recent >= 0 && u_stream.finished())
      reg_expect(REG_CNT_DROPPED, 32'hFFFF_FFFF, summary.dropped_stray, "CNT_DROPPED");
    reg_expect(REG_IRQ_STATUS, 32'(summary.causes_known), 32'(summary.causes), "IRQ_STATUS causes");

    reg_read(REG_IRQ_STATUS, irq_status);
    reg_write(REG_IRQ_ENABLE, 32'h0000_007E);
    wait_cycles(4);
    if (aborting) return;
    if (irq !== (irq_status[6:1] != 0))
      fail($sformatf("irq %0b with IRQ_STATUS 0x%02h and every cause enabled", irq, irq_status));
    reg_write(REG_IRQ_STATUS, 32'h0000_007E);
    wait_cycles(4);
    if (aborting) return;
    if (irq) fail("irq still high after every cause was cleared");
    reg_expect(REG_IRQ_STATUS, 32'h0000_007F, 32'h0, "IRQ_STATUS after clearing");
    reg_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  // Fires at a random accepted beat, or right after the run when the stream has no beats.
  task automatic inject_reset();
    int unsigned beats = u_stream.beats.size();
    int unsigned trigger = beats > 0 ? $urandom_range(beats, 1) : 0;
    int unsigned delay = $urandom_range(31, 0);
    if (dl_reset_writes > 0) begin
      while (!run_done && dl_coded_beats < dl_reset_writes) @(posedge clk);
      trigger = 0;
    end
    if (uci_reset_completions > 0) begin
      wait_uci_reset_trigger();
      trigger = 0;
    end
    while (!run_done && u_stream.accepted < trigger) @(posedge clk);
    repeat (delay) @(posedge clk);
    aborting = 1;
    reset_cycle = cycle;
    $display("reset asserted at cycle %0d after %0d beats", cycle, u_stream.accepted);
    assert_reset($urandom_range(20, 3));
    while (!run_done) @(posedge clk);
    aborting = 0;
    release_reset();
    if (uci_reset_completions > 0) check_uci_after_reset();
  endtask

  // JOB ABORTS
  typedef struct {
    logic [15:0] tag;
    string       trigger;  // beats, harq_reads or harq_writes
    int unsigned count;
    logic [1:0]  status;   // ABORT_STATUS expected after the write
  } abort_request_t;

  localparam int unsigned NO_HOLD = 32'hFFFF_FFFF;

  abort_request_t abort_requests                                                [$];
  int unsigned    stream_hold = NO_HOLD;
  int             release_job = -1;  // the hold also waits for this job's fetch
  int unsigned    release_delay = 0;  // and then this many cycles
  int unsigned    first_doorbell = 0;  // jobs rung at the start, the rest before the release

  task automatic read_aborts(string path);
    int fd;
    string line;
    abort_request_t request;
    abort_requests.delete();
    stream_hold    = NO_HOLD;
    release_job    = -1;
    release_delay  = 0;
    first_doorbell = 0;
    if (!file_exists(path)) return;
    fd = $fopen(path, "r");
    while ($fgets(
        line, fd
    ) != 0) begin
      if (skip_line(line)) continue;
      if ($sscanf(line, "hold %d", stream_hold) == 1) continue;
      if ($sscanf(line, "fetched %d", release_job) == 1) continue;
      if ($sscanf(line, "delay %d", release_delay) == 1) continue;
      if ($sscanf(line, "ring %d", first_doorbell) == 1) continue;
      if ($sscanf(
              line, "abort %h %s %d %h", request.tag, request.trigger, request.count, request.status
          ) == 4 && (request.trigger == "beats" || request.trigger == "harq_reads" ||
                     request.trigger == "harq_writes")) begin
        abort_requests.push_back(request);
        continue;
      end
      fail($sformatf("malformed line '%s' in %s", line, path));
    end
    $fclose(fd);
  endtask

  function automatic int job_of_tag(logic [15:0] tag);
    foreach (u_checker.jobs[index]) if (u_checker.jobs[index].tag == tag) return index;
    return -1;
  endfunction

  function automatic int unsigned harq_bursts(const ref write_log_t log, input int index);
    addr_t base = u_checker.jobs[index].harq_base;
    addr_t limit = u_checker.jobs[index].harq_limit;
    int unsigned total = 0;
    foreach (log[i]) if (log[i].addr >= base && log[i].addr < limit) total++;
    return total;
  endfunction

  function automatic int unsigned trigger_progress(string trigger, int index);
    if (trigger == "beats") return u_stream.accepted;
    if (trigger == "harq_reads") return harq_bursts(u_harq_mem.read_log, index);
    return harq_bursts(u_harq_mem.write_log, index);
  endfunction

  // DESC_HEAD may move when the read is issued, so the descriptor data gets the slowest
  // system latency and its four beats on top before the job counts as fetched.
  task automatic wait_fetched(int index);
    logic [31:0] head;
    do begin
      reg_read(REG_DESC_HEAD, head);
      if (aborting) return;
    end while (int'(head[15:0]) <= index);
    wait_cycles(sys_lat_max + 64);
  endtask

  // Each request waits for a held stream to reach its hold position and for its trigger,
  // then ABORT is written and ABORT_STATUS read back. The stream is released after the last,
  // once the release job has been fetched and the release delay has passed.
  task automatic run_aborts();
    if (abort_requests.size() == 0 && stream_hold == NO_HOLD) return;
    if (abort_requests.size() > 0)
      reg_expect(REG_ABORT_STATUS, 32'h3, 32'h0, "ABORT_STATUS before the first abort");
    foreach (abort_requests[i]) begin
      abort_request_t request = abort_requests[i];
      int index = job_of_tag(request.tag);
      if (index < 0 && request.trigger != "beats") begin
        fail($sformatf("no job with tag 0x%04h for a %s trigger", request.tag, request.trigger));
        break;
      end
      while (stream_hold != NO_HOLD && u_stream.accepted < stream_hold && !aborting) @(posedge clk);
      while (trigger_progress(request.trigger, index) < request.count && !aborting) @(posedge clk);
      if (request.trigger == "beats" && index >= 0) wait_fetched(index);
      if (aborting) return;
      $display("abort of tag 0x%04h at cycle %0d after %0d beats (%s %0d), %0d completions written",
               request.tag, cycle, u_stream.accepted, request.trigger, request.count,
               u_checker.completions_written(u_sys_mem.write_log));
      reg_write(REG_ABORT, {1'b1, 15'h0, request.tag});
      reg_expect(REG_ABORT_STATUS, 32'h3, 32'(request.status), $sformatf(
                 "ABORT_STATUS after the abort of tag 0x%04h", request.tag));
    end
    while (stream_hold != NO_HOLD && u_stream.accepted < stream_hold && !aborting) @(posedge clk);
    if (release_job >= 0) wait_fetched(release_job);
    wait_cycles(release_delay);
    // The jobs behind the first doorbell are rung only now, so they were not current while
    // the stream was held, and the stream resumes once they have been fetched.
    if (first_doorbell > 0 && first_doorbell < job_count) begin
      $display("doorbell to %0d at cycle %0d", job_count, cycle);
      reg_write(REG_DESC_TAIL, job_count);
      wait_fetched(int'(job_count) - 1);
    end
    if (aborting) return;
    $display("stream released at cycle %0d after %0d beats", cycle, u_stream.accepted);
    u_stream.hold_at = NO_HOLD;
  endtask

  // ENGINE BALANCE
  // The one check that looks inside the design: block start and result handshakes of the
  // engines, to see that a two-block job uses both.
  logic        [ENGINES-1:0] engine_start_fire;
  logic        [ENGINES-1:0] engine_result_fire;
  int unsigned               engine_blocks          [ENGINES];
  longint                    engine_started         [ENGINES];
  int unsigned               results_while_held = 0;
  longint                    block_cycles_max = 0;
  longint                    first_beat_cycle = -1;
  longint                    last_beat_cycle = -1;
  longint                    completion_cycle = -1;

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_probe
    assign engine_start_fire[e] = u_dut.g_engine[e].u_engine.start_valid_i &&
        u_dut.g_engine[e].u_engine.start_ready_o;
    assign engine_result_fire[e] = u_dut.g_engine[e].u_engine.res_valid_o &&
        u_dut.g_engine[e].u_engine.res_ready_i;
  end

  always @(posedge clk) begin
    if (release_sync[1]) begin
      for (int e = 0; e < ENGINES; e++) begin
        if (engine_start_fire[e]) begin
          engine_blocks[e]++;
          engine_started[e] = cycle;
        end
        if (engine_result_fire[e]) begin
          if (cycle - engine_started[e] > block_cycles_max)
            block_cycles_max = cycle - engine_started[e];
          if (u_sys_mem.hold_writes) results_while_held++;
        end
      end
      if (llr_req.tvalid && llr_rsp.tready) begin
        if (first_beat_cycle < 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
      end
      if (sys_req.aw_valid && sys_rsp.aw_ready && sys_req.aw.addr == cmpl_base &&
          completion_cycle < 0)
        completion_cycle = cycle;
    end
  end

  // The bound is the stream time plus 1.5 decode times. Both blocks on one engine need
  // two decode times after the first block's LLRs, which exceeds it.
  task automatic check_engine_balance();
    longint stream_cycles = last_beat_cycle - first_beat_cycle;
    longint job_cycles = completion_cycle - first_beat_cycle;
    longint bound = stream_cycles + 3 * block_cycles_max / 2;
    if (ENGINES < 2) begin
      fail("engine_balance needs a build with two engines");
      return;
    end
    $display("cover: engine blocks %0d and %0d, block %0d cycles, stream %0d, job %0d, bound %0d",
             engine_blocks[0], engine_blocks[ENGINES-1], block_cycles_max, stream_cycles,
             job_cycles, bound);
    if (engine_blocks[0] != 1 || engine_blocks[ENGINES-1] != 1)
      fail("the two blocks did not go to different engines");
    if (completion_cycle < 0 || job_cycles >= bound)
      fail($sformatf("completion %0d cycles after the first beat, bound %0d", job_cycles, bound));
  endtask

  // OUTPUT BACK-PRESSURE
  // The system write channel is held from its first address for sys_write_hold cycles,
  // so that finished blocks pile up in the reorder buffer.
  task automatic hold_system_writes();
    if (sys_write_hold == 0) return;
    while (!sys_req.aw_valid && !aborting) @(posedge clk);
    u_sys_mem.hold_writes = 1;
    $display("system writes held at cycle %0d for %0d cycles", cycle, sys_write_hold);
    repeat (sys_write_hold) begin
      if (aborting) break;
      @(posedge clk);
    end
    u_sys_mem.hold_writes = 0;
    $display("cover: %0d block results taken while system writes were held", results_while_held);
  endtask

  // COMPLETION AND VALIDATION MEETING
  // Holds the completion write response of one job and the last descriptor beat of a later
  // one until both are due, then releases them offset cycles apart, to bring the later job's
  // validation close to the cycle the earlier job's slot is freed. The log gives both
  // handshakes and the first beat the later job takes at the port once its descriptor is
  // in. Two of its beats can already sit in the input buffer, so that beat follows the
  // validation by a few cycles.
  localparam longint MEET_WAIT_CYCLES = 200000;

  bit            meet_watch = 0;
  logic   [15:0] meet_tag;
  longint        meet_beat_cycle = -1;

  always @(posedge clk) begin
    if (rst_n && meet_watch && meet_beat_cycle < 0 && llr_req.tvalid && llr_rsp.tready &&
        llr_req.tuser == meet_tag)
      meet_beat_cycle <= cycle;
  end

  task automatic steer_meets();
    foreach (meets[i]) begin
      meet_t meet = meets[i];
      int unsigned size = 1 << ring_log2;
      int unsigned completion_offset = CMPL_BYTES * (meet.first % size);
      int unsigned descriptor_offset = 64 * (meet.second % size) + 48;  // last beat
      longint waited = 0;
      longint clock_skew;
      longint descriptor_cycle;

      u_sys_mem.write_gate_addr = cmpl_base + addr_t'(completion_offset);
      u_sys_mem.read_gate_addr = desc_base + addr_t'(descriptor_offset);
      u_sys_mem.write_gate_open = 0;
      u_sys_mem.read_gate_open = 0;
      u_sys_mem.write_gate_cycle = -1;
      u_sys_mem.read_gate_cycle = -1;
      u_sys_mem.write_gate_armed = 1;
      u_sys_mem.read_gate_armed = 1;
      meet_tag = u_checker.jobs[meet.second].tag;
      meet_beat_cycle = -1;

      // A block that needs the descriptor before it writes the completion would never
      // have both due, so the gates open after a long wait and the run fails.
      while (!(u_sys_mem.write_gate_waiting && u_sys_mem.read_gate_waiting) &&
             waited < MEET_WAIT_CYCLES && !aborting) begin
        @(posedge clk);
        waited++;
      end
      if (aborting) return;
      meet_watch = 1;
      if (meet.offset >= 0) begin
        u_sys_mem.read_gate_open = 1;
        wait_cycles(meet.offset);
        u_sys_mem.write_gate_open = 1;
      end else begin
        u_sys_mem.write_gate_open = 1;
        wait_cycles(-meet.offset);
        u_sys_mem.read_gate_open = 1;
      end
      while ((u_sys_mem.read_gate_cycle < 0 || u_sys_mem.write_gate_cycle < 0 ||
              meet_beat_cycle < 0) && !aborting)
      @(posedge clk);
      if (aborting) return;
      meet_watch = 0;
      u_sys_mem.write_gate_armed = 0;
      u_sys_mem.read_gate_armed = 0;

      clock_skew = cycle - u_sys_mem.cycle;
      descriptor_cycle = u_sys_mem.read_gate_cycle + clock_skew;
      if (waited >= MEET_WAIT_CYCLES) begin
        fail($sformatf("meet %0d/%0d never had both handshakes due", meet.first, meet.second));
      end else begin
        $display("cover: meet %0d/%0d response at %0d (asked %0d), next beat at %0d", meet.first,
                 meet.second, u_sys_mem.write_gate_cycle - u_sys_mem.read_gate_cycle, meet.offset,
                 meet_beat_cycle - descriptor_cycle);
      end
    end
  endtask

  // STREAM FLAG AND RECORD MEETING
  // Holds the stream at the extra beat of an overrun job and the write responses of that job
  // from its first one, lets all of its writes fall due, then releases the beat and the
  // responses offset cycles apart. The record is formed a fixed few cycles after the last
  // response, so the sweep brings the OVERRUN flag into the job queue in each cycle just
  // before it. The model expects the flag, which the interface specification promises for a
  // beat taken before the job's last write response, and the run fails if the beat was not.
  localparam int unsigned FLAG_SETTLE_CYCLES = 100;

  typedef addr_t addr_queue_t[$];

  bit          flag_watch = 0;
  int unsigned flag_job;
  int unsigned flag_beat;
  longint      beats_taken = 0;  // stream handshakes since reset
  longint      flag_beat_cycle = -1;
  longint      flag_last_b_cycle = -1;  // last write response of the job's hard bits and reports
  longint      flag_cmpl_cycle = -1;  // the job's completion address handshake
  addr_queue_t sys_aw_queue;  // addresses of the system writes awaiting their response

  function automatic bit job_output(int unsigned index, addr_t addr);
    return (addr >= u_checker.jobs[index].out_addr && addr < u_checker.jobs[index].out_limit) ||
        (addr >= u_checker.jobs[index].rpt_addr && addr < u_checker.jobs[index].rpt_limit);
  endfunction

  function automatic addr_t completion_addr(int unsigned index);
    int unsigned offset = CMPL_BYTES * (index % (1 << ring_log2));
    return cmpl_base + addr_t'(offset);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_taken <= 0;
      sys_aw_queue.delete();
    end else begin
      if (llr_req.tvalid && llr_rsp.tready) begin
        if (flag_watch && beats_taken == longint'(flag_beat)) flag_beat_cycle <= cycle;
        beats_taken <= beats_taken + 1;
      end
      if (sys_req.aw_valid && sys_rsp.aw_ready) begin
        sys_aw_queue.push_back(sys_req.aw.addr);
        if (flag_watch && sys_req.aw.addr == completion_addr(flag_job)) flag_cmpl_cycle <= cycle;
        if (flag_watch && !u_sys_mem.write_gate_armed && flag_last_b_cycle < 0 && job_output(
                flag_job, sys_req.aw.addr
            )) begin
          u_sys_mem.write_gate_addr  = sys_req.aw.addr;
          u_sys_mem.write_gate_open  = 0;
          u_sys_mem.write_gate_cycle = -1;
          u_sys_mem.write_gate_armed = 1;
        end
      end
      if (sys_rsp.b_valid && sys_req.b_ready && sys_aw_queue.size() > 0) begin
        if (flag_watch && job_output(flag_job, sys_aw_queue[0])) flag_last_b_cycle <= cycle;
        void'(sys_aw_queue.pop_front());
      end
    end
  end

  task automatic steer_flag_meets();
    foreach (flag_meets[i]) begin
      flag_meet_t meet = flag_meets[i];
      longint waited = 0;
      flag_job = meet.job;
      flag_beat = meet.beat;
      flag_beat_cycle = -1;
      flag_last_b_cycle = -1;
      flag_cmpl_cycle = -1;
      u_stream.hold_at = meet.beat;
      flag_watch = 1;
      while (!(u_stream.accepted >= meet.beat && u_sys_mem.write_gate_waiting) &&
             waited < MEET_WAIT_CYCLES && !aborting) begin
        @(posedge clk);
        waited++;
      end
      if (aborting) return;
      if (waited >= MEET_WAIT_CYCLES) begin
        fail($sformatf("flag meet of job %0d never had its beat and its response due", meet.job));
        u_sys_mem.write_gate_open = 1;
        u_stream.hold_at = NO_HOLD;
        continue;
      end
      wait_cycles(FLAG_SETTLE_CYCLES);
      if (meet.offset >= 0) begin
        u_stream.hold_at = NO_HOLD;
        wait_cycles(meet.offset);
        u_sys_mem.write_gate_open = 1;
      end else begin
        u_sys_mem.write_gate_open = 1;
        wait_cycles(-meet.offset);
        u_stream.hold_at = NO_HOLD;
      end
      while ((flag_beat_cycle < 0 || flag_cmpl_cycle < 0) && !aborting) @(posedge clk);
      if (aborting) return;
      flag_watch = 0;
      u_sys_mem.write_gate_armed = 0;
      $display("cover: flag meet of job %0d, extra beat at %0d, last write response %0d later, %s",
               meet.job, flag_beat_cycle, flag_last_b_cycle - flag_beat_cycle,
               $sformatf("completion address %0d later", flag_cmpl_cycle - flag_beat_cycle));
      if (flag_last_b_cycle <= flag_beat_cycle)
        fail($sformatf(
             "flag meet of job %0d: beat at %0d, last write response at %0d",
             meet.job,
             flag_beat_cycle,
             flag_last_b_cycle
             ));
    end
  endtask

  // HARQ READ ORDER
  // The first HARQ read of a job must be issued before the completion address of another.
  task automatic check_harq_orders();
    foreach (harq_orders[i]) begin
      harq_order_t order = harq_orders[i];
      longint first_read = -1;
      longint completion = -1;
      addr_t base = u_checker.jobs[order.job].harq_base;
      addr_t limit = u_checker.jobs[order.job].harq_limit;
      foreach (u_harq_mem.read_log[r]) begin
        if (u_harq_mem.read_log[r].addr >= base && u_harq_mem.read_log[r].addr < limit) begin
          first_read = u_harq_mem.read_log[r].aw_cycle;
          break;
        end
      end
      foreach (u_sys_mem.write_log[w]) begin
        if (u_sys_mem.write_log[w].addr == completion_addr(order.other)) begin
          completion = u_sys_mem.write_log[w].aw_cycle;
          break;
        end
      end
      $display("cover: first HARQ read of job %0d at %0d, completion address of job %0d at %0d",
               order.job, first_read, order.other, completion);
      if (first_read < 0 || completion < 0 || first_read >= completion)
        fail($sformatf(
             "job %0d read its HARQ prior at %0d, job %0d completed at %0d",
             order.job,
             first_read,
             order.other,
             completion
             ));
    end
  endtask

  `include "wz_tb_sched.svh"

  // MAIN SEQUENCE
  initial begin
    string expect_path;
    string timing_path;
    int unsigned engines_asked;

    // Random initial state can leave the synchronized reset low from time zero, so a flop
    // with an asynchronous reset sees no falling edge and keeps its random value until the
    // first clock edge. Assertions are held off until two edges of reset have passed.
    $assertoff;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #(QUARTER_PERIOD);
    $asserton;

    void'($value$plusargs("test=%s", test_name));
    ready_pct_given = $value$plusargs("axi_ready_pct=%d", axi_ready_pct);
    void'($value$plusargs("cmpl_fault=%d", completion_fault));
    if ($value$plusargs("engines=%d", engines_asked) && engines_asked != ENGINES) begin
      fail($sformatf("+engines=%0d given to a build with %0d engines", engines_asked, ENGINES));
      finish_run(1);
    end
    incremental = $test$plusargs("incremental");
    reset_mode  = $test$plusargs("reset_mid_traffic");
    if ($value$plusargs("timing_log=%s", timing_path)) begin
      timing_fd = $fopen(timing_path, "w");
      if (timing_fd == 0) begin
        fail($sformatf("cannot open %s", timing_path));
        finish_run(1);
      end
    end
    if (!$value$plusargs("dir=%s", vector_dir)) begin
      fail("no +dir= given");
      finish_run(1);
    end
    // $finish takes effect at the end of the time step, so a scheduling run parks here
    // rather than falling through to the ring-order sequence.
    sched_run = $test$plusargs("sched");
    if (sched_run) begin
      run_sched();
      forever @(posedge clk);
    end

    read_config({vector_dir, "/config.txt"});
    max_cycles += dl_max_cycles + uci_max_cycles;
    load_vectors();
    if (errors > 0) finish_run(1);
    $display(
        "%s: %0d jobs, ring 2^%0d, gap %0d%%, sys latency %0d..%0d, harq latency %0d..%0d, %0d engines",
        test_name, job_count, ring_log2, gap_pct, sys_lat_min, sys_lat_max, harq_lat_min,
        harq_lat_max, ENGINES);

    assert_reset(8);
    release_reset();

    if (reset_mode) begin
      fork
        begin
          fork
            run_job_set();
            run_dl_job_set();
            run_uci_job_set();
          join
          run_done = 1;
        end
        inject_reset();
      join
      load_vectors();
      watchdog_start = cycle;
      run_done = 0;
    end

    u_stream.hold_at = stream_hold;
    fork
      run_job_set();
      run_aborts();
      hold_system_writes();
      steer_meets();
      steer_flag_meets();
      run_dl_job_set();
      run_dl_aborts();
      run_dl_loopback();
      run_uci_job_set();
      run_uci_aborts();
      run_uci_late_aborts();
      run_uci_stage_aborts();
    join
    if (check_balance) check_engine_balance();
    check_harq_orders();
    errors += u_checker.check_completions(u_sys_mem.write_log, job_count);
    check_downlink();
    check_uci();
    begin
      write_log_t uplink_reads;
      foreach (u_sys_mem.read_log[i]) begin
        addr_t addr;
        addr = u_sys_mem.read_log[i].addr;
        if (dl_active && u_dl_checker.is_dl_read(addr)) continue;
        if (uci_active && u_uci_checker.is_uci_read(addr)) continue;
        uplink_reads.push_back(u_sys_mem.read_log[i]);
      end
      errors += u_checker.check_descriptor_reads(uplink_reads, desc_base, job_count);
    end
    errors += u_checker.check_write_order(u_sys_mem.mem, u_sys_mem.write_log, u_harq_mem.write_log);
    expect_path = {vector_dir, "/expect.txt"};
    errors += u_checker.check_memory(
        expect_path,
        u_sys_mem.mem,
        u_sys_mem.written,
        u_sys_mem.written_okay,
        u_harq_mem.mem,
        u_harq_mem.written
    );
    finish_run(0);
  end

endmodule
