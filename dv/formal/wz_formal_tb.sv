// Random simulation of the formal harnesses, with their properties as concurrent assertions.
module wz_formal_tb;
  import wz_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG = CYCLES + 1000;
  localparam int unsigned ENGINES = 2;

  logic clk;
  // verilator lint_off SYNCASYNCNET
  // The harness properties sample the reset in their disable condition.
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  initial clk = 1'b0;
  always #5 clk = !clk;

  // FIFO STIMULUS
  logic [3:0] fifo_data;
  logic fifo_valid;
  logic fifo_ready;
  logic fifo_tag;

  wz_formal_fifo u_fifo (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_data_i  (fifo_data),
      .in_valid_i (fifo_valid),
      .out_ready_i(fifo_ready),
      .tag_i      (fifo_tag)
  );

  // BIT PACKER STIMULUS
  logic       pack_valid;
  logic [3:0] pack_data;
  logic [2:0] pack_count;
  logic       pack_last;
  logic       pack_ready;
  logic       pack_tag;
  logic [1:0] pack_offset;

  wz_formal_bitpack u_bitpack (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_valid_i  (pack_valid),
      .in_data_i   (pack_data),
      .in_count_i  (pack_count),
      .in_last_i   (pack_last),
      .out_ready_i (pack_ready),
      .tag_i       (pack_tag),
      .tag_offset_i(pack_offset)
  );

  // DIVIDER STIMULUS
  logic       div_start;
  logic [5:0] div_dividend;
  logic [3:0] div_divisor;
  logic [2:0] div_qbits;

  wz_formal_seg_div u_seg_div (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .start_i   (div_start),
      .dividend_i(div_dividend),
      .divisor_i (div_divisor),
      .qbits_i   (div_qbits)
  );

  // DISPATCH STIMULUS
  logic [NUM_SLOTS-1:0]      job_busy;
  logic [NUM_SLOTS-1:0]      job_ready;
  logic [NUM_SLOTS-1:0]      job_accepted;
  logic [NUM_SLOTS-1:0]      job_here;
  logic [NUM_SLOTS-1:0][1:0] job_blocks;
  logic                      rob_release;
  logic                      rr_blk_ready;
  logic                      rr_done;
  logic                      pf_req_ready;
  logic                      pf_done;
  logic [BUF_IDX_W-1:0]      pf_done_buf;
  logic                      pf_clear;
  logic                      wb_req_ready;
  logic                      wb_done;
  logic [BUF_IDX_W-1:0]      wb_done_buf;
  logic [  ENGINES-1:0]      eng_start_ready;
  logic [  ENGINES-1:0]      eng_load_done;
  logic [  ENGINES-1:0]      eng_blk_done;

  wz_formal_dispatch u_dispatch (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_busy_i       (job_busy),
      .job_ready_i      (job_ready),
      .job_accepted_i   (job_accepted),
      .job_here_i       (job_here),
      .job_blocks_i     (job_blocks),
      .rob_release_i    (rob_release),
      .rr_blk_ready_i   (rr_blk_ready),
      .rr_done_i        (rr_done),
      .pf_req_ready_i   (pf_req_ready),
      .pf_done_i        (pf_done),
      .pf_done_buf_i    (pf_done_buf),
      .pf_clear_i       (pf_clear),
      .wb_req_ready_i   (wb_req_ready),
      .wb_done_i        (wb_done),
      .wb_done_buf_i    (wb_done_buf),
      .eng_start_ready_i(eng_start_ready),
      .eng_load_done_i  (eng_load_done),
      .eng_blk_done_i   (eng_blk_done)
  );

  // SAME-PAGE MASK STIMULUS
  logic                 hmask_fetch;
  logic                 hmask_validate;
  logic                 hmask_accept;
  logic                 hmask_done;
  logic [   SLOT_W-1:0] hmask_done_slot;
  logic [NUM_SLOTS-1:0] hmask_same_page;

  wz_formal_hmask u_hmask (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .fetch_i    (hmask_fetch),
      .validate_i (hmask_validate),
      .accept_i   (hmask_accept),
      .done_i     (hmask_done),
      .done_slot_i(hmask_done_slot),
      .same_page_i(hmask_same_page)
  );

  // POLAR SELECTION STIMULUS
  // Four-bit metrics over 16 candidates tie often.
  logic             sel_valid;
  logic [15:0]      sel_active;
  logic [15:0][3:0] sel_metric;

  wz_formal_pol_sel u_pol_sel (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (sel_valid),
      .in_active_i(sel_active),
      .in_metric_i(sel_metric)
  );

  // POLAR POINTER STIMULUS
  logic                            ptr_start;
  logic                            ptr_long;
  wz_uci_pkg::pol_bit_e            ptr_kind;
  logic                 [7:0][2:0] ptr_parent;

  wz_formal_pol_ptr u_pol_ptr (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .start_i (ptr_start),
      .long_i  (ptr_long),
      .kind_i  (ptr_kind),
      .parent_i(ptr_parent)
  );

  // RANDOM DRIVE
  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic drive_hmask();
    hmask_fetch     = chance(40);
    hmask_validate  = chance(40);
    hmask_accept    = chance(70);
    hmask_done      = chance(30);
    hmask_done_slot = SLOT_W'($urandom);
    hmask_same_page = NUM_SLOTS'($urandom) | NUM_SLOTS'($urandom);
  endtask

  task automatic drive();
    fifo_data    = 4'($urandom);
    fifo_valid   = chance(60);
    fifo_ready   = chance(50);
    fifo_tag     = chance(20);

    pack_valid   = chance(60);
    pack_data    = 4'($urandom);
    pack_count   = 3'($urandom);
    pack_last    = chance(15);
    pack_ready   = chance(60);
    pack_tag     = chance(30);
    pack_offset  = 2'($urandom);

    div_start    = chance(40);
    div_dividend = 6'($urandom);
    div_divisor  = 4'($urandom);
    div_qbits    = 3'($urandom);

    job_busy     = NUM_SLOTS'($urandom) | NUM_SLOTS'($urandom);
    job_ready    = NUM_SLOTS'($urandom) | NUM_SLOTS'($urandom);
    job_accepted = NUM_SLOTS'($urandom) | NUM_SLOTS'($urandom);
    job_here     = NUM_SLOTS'($urandom);
    job_blocks   = (2 * NUM_SLOTS)'($urandom);
    rob_release  = chance(30);
    rr_blk_ready = chance(50);
    rr_done      = chance(30);
    pf_req_ready = chance(50);
    pf_done      = chance(50);
    pf_done_buf  = BUF_IDX_W'($urandom);
    pf_clear     = chance(50);
    wb_req_ready = chance(50);
    wb_done      = chance(40);
    wb_done_buf  = BUF_IDX_W'($urandom);
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      eng_start_ready[engine] = chance(50);
      eng_load_done[engine]   = chance(40);
      eng_blk_done[engine]    = chance(40);
    end
    drive_hmask();
    drive_pol();
  endtask

  task automatic drive_pol();
    sel_valid  = chance(70);
    sel_active = chance(30) ? 16'($urandom) : ((16'(1) << $urandom_range(16)) - 1'b1);
    for (int unsigned c = 0; c < 16; c++) begin
      sel_metric[c] = chance(50) ? 4'($urandom_range(3)) : 4'($urandom);
    end
    ptr_start  = chance(5);
    ptr_long   = chance(50);
    ptr_kind   = wz_uci_pkg::pol_bit_e'($urandom_range(2));
    ptr_parent = 24'($urandom);
  endtask

  // EVENT COUNTS
  // A run that never reaches the tracked cases would prove nothing.
  int unsigned token_pops;
  int unsigned tracked_bits;
  int unsigned divisions;
  int unsigned allocations;
  int unsigned releases;
  int unsigned page_waits;
  int unsigned selections;
  int unsigned pointer_reads;
  int unsigned pointer_blocks;
  int          failed;

  task automatic count_events();
    if (!rst_n) return;
    token_pops += 32'(u_fifo.token_pop);
    tracked_bits += 32'(u_bitpack.tracked_out);
    divisions += 32'(u_seg_div.done && u_seg_div.qbits_q > 3'd2);
    allocations += 32'(u_dispatch.rob_alloc_valid);
    releases += 32'($countones(u_dispatch.owned_q & u_dispatch.loaded_q & u_dispatch.read_back_q));
    page_waits += 32'(u_hmask.validate && u_hmask.wait_vec != '0);
    selections += 32'(u_pol_sel.out_valid && u_pol_sel.out_keep[7]);
    pointer_reads += 32'(u_pol_ptr.ps_rd != '0 && u_pol_ptr.active_q[7]);
    pointer_blocks += 32'(u_pol_ptr.done);
  endtask

  // WATCHDOG
  initial begin
    #(10 * WATCHDOG);
    $fatal(1, "wz_formal_tb: watchdog");
  end

  task automatic report(string name, int unsigned count, int unsigned minimum);
    if (count < minimum) begin
      $display("FAIL %s: %0d events, %0d expected at least", name, count, minimum);
      failed++;
    end else begin
      $display("PASS %s: %0d events", name, count);
    end
  endtask

  // SEQUENCE
  initial begin
    token_pops = 0;
    tracked_bits = 0;
    divisions = 0;
    allocations = 0;
    releases = 0;
    page_waits = 0;
    selections = 0;
    pointer_reads = 0;
    pointer_blocks = 0;
    failed = 0;

    // Reset starts high and falls, so that flops starting from random values
    // see a reset edge before the first clock.
    rst_n = 1'b1;
    drive();
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned step = 0; step < CYCLES; step++) begin
      @(negedge clk);
      drive();
      #4 count_events();
      // Reset once in the middle, away from the clock edge.
      if (step == CYCLES / 2) rst_n = 1'b0;
      if (step == CYCLES / 2 + 3) rst_n = 1'b1;
    end

    report("fifo token", token_pops, 100);
    report("bitpack tracked bit", tracked_bits, 100);
    report("seg_div result", divisions, 100);
    report("dispatch allocation", allocations, 100);
    report("dispatch release", releases, 100);
    report("hmask validation beside a wait", page_waits, 100);
    report("polar selection of eight", selections, 100);
    report("polar partial-sum read by eight paths", pointer_reads, 30);
    report("polar block", pointer_blocks, 20);
    if (failed != 0) $fatal(1, "wz_formal_tb: %0d event counts too low", failed);
    $display("wz_formal_tb: done");
    $finish;
  end

endmodule
