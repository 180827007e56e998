// Engine testbench against the engine vectors of the reference model.
module tb_engine
  import wz_pkg::*;
#(
    parameter int unsigned LANES = MAX_LANES  // lanes of the engine under test
);

  function automatic wz_cfg_t lane_cfg();
    wz_cfg_t cfg = WZ_CFG_DEFAULT;
    cfg.lanes = LANES;
    return cfg;
  endfunction
  localparam wz_cfg_t CFG = lane_cfg();
  localparam int unsigned SB_W = LANES * LLR_W;
  localparam int unsigned CASE_CYCLES = 400000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;  // the asynchronous resets need a falling edge

  always #5 clk = ~clk;

  // DUT
  wz_slot_state_t              slots;
  logic           [SLOT_W-1:0] ctx_slot;
  wz_eng_ctx_t                 ctx;
  wz_blk_ready_t               start;
  logic                        start_valid;
  logic                        start_ready;
  logic                        rd_valid;
  logic           [ COL_W-1:0] rd_col;
  logic           [  SB_W-1:0] rd_data;
  logic                        load_done;
  wz_hd_word_t                 hd;
  logic                        hd_valid;
  logic                        hd_ready;
  wz_eng_result_t              res;
  logic                        res_valid;
  logic                        res_ready;
  logic                        blk_done;

  wz_engine #(
      .CFG(CFG)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .slots_i      (slots),
      .ctx_slot_o   (ctx_slot),
      .ctx_i        (ctx),
      .start_i      (start),
      .start_valid_i(start_valid),
      .start_ready_o(start_ready),
      .rd_valid_o   (rd_valid),
      .rd_col_o     (rd_col),
      .rd_data_i    (rd_data),
      .load_done_o  (load_done),
      .hd_o         (hd),
      .hd_valid_o   (hd_valid),
      .hd_ready_i   (hd_ready),
      .res_o        (res),
      .res_valid_o  (res_valid),
      .res_ready_i  (res_ready),
      .blk_done_o   (blk_done)
  );

  // JOB TABLE
  // Slots without a job of the case carry an empty context and a raised
  // abort, so a read of the wrong slot cannot decode. A context read is
  // answered one cycle later with the table as it stood at the request.
  wz_eng_ctx_t                 job_ctx   [NUM_SLOTS];
  logic        [NUM_SLOTS-1:0] job_abort;

  always_comb begin
    slots       = '0;
    slots.busy  = '1;
    slots.ready = '1;
    slots.abort = job_abort;
  end

  always @(posedge clk) begin
    ctx <= job_ctx[ctx_slot];
  end

  task automatic clear_table();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      job_ctx[slot] = '0;
    end
    job_abort = '1;
  endtask

  // SOFT BUFFER
  // Data comes back exactly two cycles after the request. Other cycles carry
  // noise so that a read of the wrong cycle shows up as a mismatch.
  logic        [SB_W-1:0] sb_mem      [SB_COLS];
  logic        [SB_W-1:0] sb_stage_q;
  logic                   sb_valid_q;
  logic                   sb_valid2_q;
  logic        [SB_W-1:0] sb_data2_q;
  int unsigned            rd_count;
  int unsigned            rd_errors;

  function automatic logic [SB_W-1:0] noise();
    logic [SB_W-1:0] value;
    for (int unsigned word = 0; word < SB_W / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  always @(posedge clk) begin
    sb_valid_q  <= rd_valid;
    sb_stage_q  <= (rd_valid && rd_col < SB_COLS) ? sb_mem[rd_col] : noise();
    sb_valid2_q <= sb_valid_q;
    sb_data2_q  <= sb_valid_q ? sb_stage_q : noise();
    if (rd_valid) begin
      rd_count <= rd_count + 1;
      if (rd_col >= SB_COLS) begin
        rd_errors <= rd_errors + 1;
      end
    end
  end

  assign rd_data = sb_data2_q;

  // OUTPUT SIDE
  int unsigned ready_pct;
  int unsigned hd_count;
  int unsigned hd_errors;
  int unsigned res_hd_count;  // words taken before the result
  logic long_stalls;
  logic hd_ready_q;
  int unsigned load_done_count;
  int unsigned blk_done_count;
  logic res_seen;
  wz_eng_result_t res_got;
  logic [MAX_LANES-1:0] hd_got[BG1_SYS_COLS];
  logic [BG1_SYS_COLS-1:0] hd_col_seen;
  logic [ROB_W-1:0] cur_rob;
  longint unsigned cycle;
  longint unsigned offer_cycle;  // start_valid raised
  longint unsigned load_done_cycle;
  longint unsigned iter_start_cycle[$];  // first read of row 0 in each iteration
  int et_stops = 0;  // blocks stopped by a passing overlapped CRC check
  // Where run_block raises the abort, once: while a row start waits for a CRC
  // check, in the check-only pass after the last iteration, or while the final
  // readout is in the sink.
  typedef enum int {
    AT_NONE,
    AT_HOLD,
    AT_CHECK,
    AT_READOUT
  } abort_point_e;
  abort_point_e abort_at = AT_NONE;
  bit hold_seen;  // the abort point was reached
  int et_late_stops = 0;  // of those, verdicts that came after the last row was read

  always @(posedge clk) begin
    cycle      <= cycle + 1;
    hd_ready_q <= ($urandom_range(99) < ready_pct);
    res_ready  <= ($urandom_range(99) < ready_pct);
    if (hd_valid && hd_ready) begin
      hd_count <= hd_count + 1;
      if (hd.col >= BG1_SYS_COLS || hd.rob != cur_rob || hd_col_seen[hd.col] || res_seen) begin
        hd_errors <= hd_errors + 1;
      end else begin
        hd_got[hd.col]      <= hd.bits;
        hd_col_seen[hd.col] <= 1'b1;
      end
    end
    if (res_valid && res_ready) begin
      res_seen     <= 1'b1;
      res_got      <= res;
      res_hd_count <= hd_count;
    end
    if (load_done) begin
      load_done_count <= load_done_count + 1;
      if (load_done_count == 0) begin
        load_done_cycle <= cycle;
      end
    end
    if (blk_done) begin
      blk_done_count <= blk_done_count + 1;
    end
    if (u_dut.u_ctl.dp_rd_valid_o && u_dut.u_ctl.dp_rd_first_o && u_dut.u_ctl.dp_rd_row_o == '0 &&
        !u_dut.u_ctl.dp_rd_check_o) begin
      iter_start_cycle.push_back(cycle);
    end
    if (u_dut.u_ctl.u_term.chk_busy_q && u_dut.u_ctl.ro_done_i && u_dut.u_ctl.u_term.chk_pass &&
        !u_dut.u_ctl.aborted_q) begin
      et_stops <= et_stops + 1;
      if (u_dut.u_ctl.rd_end_q && !u_dut.u_ctl.rd_active_q) begin
        et_late_stops <= et_late_stops + 1;
      end
    end
  end

  // LONG STALLS
  // With +long_stalls, hd_ready drops for 8 to 40 cycles as soon as the last
  // column of a block is offered, and now and then for as long elsewhere. It
  // is set on the falling edge so that the stall can depend on the word shown.
  logic        hd_ready_long = 1'b0;
  logic        last_stalled = 1'b0;
  int unsigned stall_left = 0;
  int unsigned cur_sys_cols;

  always @(negedge clk) begin
    if (!rst_n || !long_stalls) begin
      hd_ready_long = 1'b0;
    end else if (stall_left != 0) begin
      hd_ready_long = 1'b0;
      stall_left--;
    end else if (hd_valid && 32'(hd.col) == cur_sys_cols - 1 && !last_stalled) begin
      hd_ready_long = 1'b0;
      last_stalled  = 1'b1;
      stall_left    = $urandom_range(40, 8) - 1;
    end else if ($urandom_range(99) < 3) begin
      hd_ready_long = 1'b0;
      stall_left    = $urandom_range(40, 8) - 1;
    end else begin
      hd_ready_long = 1'b1;
    end
  end

  // OVERLAP STALL
  // In the overlap cases hd_ready stays high except for one stall of
  // pair_stall cycles at the first hard-bit word of the first block.
  logic                    pair_mode = 1'b0;
  logic                    pair_ready = 1'b1;
  logic                    pair_stalled = 1'b0;
  int unsigned             pair_stall = 0;
  int unsigned             pair_left = 0;
  logic        [ROB_W-1:0] pair_rob            [3];

  always @(negedge clk) begin
    if (!pair_mode) begin
      pair_ready = 1'b1;
    end else if (pair_left != 0) begin
      pair_ready = 1'b0;
      pair_left--;
    end else if (hd_valid && hd.rob == pair_rob[0] && !pair_stalled && pair_stall != 0) begin
      pair_ready   = 1'b0;
      pair_stalled = 1'b1;
      pair_left    = pair_stall - 1;
    end else begin
      pair_ready = 1'b1;
    end
  end

  assign hd_ready = pair_mode ? pair_ready : long_stalls ? hd_ready_long : hd_ready_q;

  // Hard bits and results of the blocks of a pair, told apart by ROB. An
  // abort behind a final readout uses a third block.
  logic [MAX_LANES-1:0] pair_hd[3][BG1_SYS_COLS];
  int unsigned pair_hd_count[3];
  int unsigned pair_hd_errors;
  int unsigned pair_loads;
  logic pair_late_load;  // second block loaded before the first one's result
  logic pair_released_start;  // second block taken as the first one's final readout began
  wz_eng_result_t pair_res[$];

  always @(posedge clk) begin
    if (pair_mode && hd_valid && hd_ready) begin
      if (hd.rob == pair_rob[0] && hd.col < BG1_SYS_COLS && pair_res.size() == 0) begin
        pair_hd[0][hd.col] <= hd.bits;
        pair_hd_count[0]   <= pair_hd_count[0] + 1;
      end else if (hd.rob == pair_rob[1] && hd.col < BG1_SYS_COLS && pair_res.size() == 1) begin
        pair_hd[1][hd.col] <= hd.bits;
        pair_hd_count[1]   <= pair_hd_count[1] + 1;
      end else if (hd.rob == pair_rob[2] && hd.col < BG1_SYS_COLS && pair_res.size() == 2) begin
        pair_hd[2][hd.col] <= hd.bits;
        pair_hd_count[2]   <= pair_hd_count[2] + 1;
      end else begin
        pair_hd_errors <= pair_hd_errors + 1;
      end
    end
    if (pair_mode && res_valid && res_ready) begin
      pair_res.push_back(res);
    end
    if (pair_mode && start_valid && start_ready && pair_loads == 1) begin
      pair_released_start <= u_dut.u_ctl.release_wait;
    end
    if (pair_mode && load_done) begin
      pair_loads <= pair_loads + 1;
      if (pair_loads == 1 && pair_res.size() == 0) begin
        pair_late_load <= 1'b1;
      end
    end
  end

  // IDLE OUTPUTS
  // From reset to the first start, and from every result to the next start,
  // the engine holds no block and must not read, load or emit anything.
  int unsigned blocks_open = 0;
  int unsigned idle_active = 0;

  always @(posedge clk) begin
    if (blocks_open == 0 && (hd_valid || res_valid || rd_valid || load_done)) begin
      idle_active <= idle_active + 1;
    end
    blocks_open <= blocks_open + int'(start_valid && start_ready) - int'(res_valid && res_ready);
  end

  // VECTOR FILES
  int fd_cases;
  int fd_sb;
  int fd_exp;
  int unsigned block_limit = 0;  // vector blocks to run, 0 for all
  int unsigned blocks_run = 0;

  function automatic string next_line(int fd);
    string line;
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() != 0 && line[0] != "#" && line[0] != "\n") begin
        return line;
      end
    end
    return "";
  endfunction

  // CASE STATE
  int   passed = 0;
  int   failed = 0;
  logic measure;
  logic no_check_hold;

  typedef struct {
    int bg2;
    int zc;
    int ils;
    int kp;
    int k;
    int f;
    int c;
    int crc_sel;
    int max_iter;
    int et_mode;
    int offset;
    logic [SB_COLS-1:0] has_data;
  } case_t;

  task automatic clear_monitors();
    hd_count        = 0;
    hd_errors       = 0;
    res_hd_count    = 0;
    last_stalled    = 1'b0;
    load_done_count = 0;
    blk_done_count  = 0;
    rd_count        = 0;
    rd_errors       = 0;
    res_seen        = 1'b0;
    hd_col_seen     = '0;
    iter_start_cycle.delete();
    for (int col = 0; col < BG1_SYS_COLS; col++) begin
      hd_got[col] = '0;
    end
  endtask

  function automatic wz_eng_ctx_t make_ctx(case_t tc);
    wz_eng_ctx_t job;
    job = '0;
    job.bg2 = tc.bg2[0];
    job.zc = ZC_W'(tc.zc);
    job.ils = 3'(tc.ils);
    job.kp = KP_W'(tc.kp);
    job.k = K_W'(tc.k);
    job.ncb = NCB_W'((tc.bg2 != 0 ? 50 : 66) * tc.zc);
    job.max_iter = ITER_W'(tc.max_iter);
    job.et_mode = et_mode_e'(tc.et_mode);
    job.offset = OFFSET_W'(tc.offset);
    job.crc_en = (tc.crc_sel != 3);
    job.cb_crc_sel = (tc.crc_sel == 3) ? crc_sel_e'($urandom_range(2)) : crc_sel_e'(tc.crc_sel);
    return job;
  endfunction

  // Starts one block and waits for its result. abort_after > 0 raises the
  // job's abort that many cycles after load_done.
  task automatic run_block(case_t tc, logic [BLK_FLAGS_W-1:0] flags, bit pre_abort, int abort_after,
                           output bit timed_out);
    int slot;
    int wait_cycles;
    slot = $urandom_range(NUM_SLOTS - 1);
    cur_rob = ROB_W'($urandom);
    cur_sys_cols = (tc.bg2 != 0) ? BG2_SYS_COLS : BG1_SYS_COLS;
    clear_table();
    job_ctx[slot]   = make_ctx(tc);
    job_abort[slot] = pre_abort;
    clear_monitors();

    start = '0;
    start.alloc.tag.slot = SLOT_W'(slot);
    start.alloc.rob = cur_rob;
    start.alloc.buf_idx = BUF_IDX_W'($urandom);
    start.info.flags = flags;
    start.info.e = E_W'($urandom);
    start.has_data = tc.has_data;
    start.touched = tc.has_data;
    start_valid = 1'b1;
    offer_cycle = cycle;
    do begin
      @(posedge clk);
    end while (!start_ready);
    #1;
    start_valid = 1'b0;
    start = '0;

    timed_out = 1'b0;
    wait_cycles = 0;
    while (!(res_seen && blk_done_count != 0)) begin
      @(posedge clk);
      #1;
      wait_cycles++;
      if (!hold_seen && ((abort_at == AT_HOLD && u_dut.u_ctl.iter_hold) ||
                         (abort_at == AT_CHECK && u_dut.u_ctl.check_pass_q) ||
                         (abort_at == AT_READOUT && u_dut.u_ctl.u_term.res_wait_q))) begin
        hold_seen = 1'b1;
        job_abort[slot] = 1'b1;
      end
      if (abort_after > 0 && load_done_count != 0) begin
        abort_after--;
        if (abort_after == 0) begin
          job_abort[slot] = 1'b1;
        end
      end
      if (wait_cycles > CASE_CYCLES) begin
        timed_out = 1'b1;
        break;
      end
    end
    repeat (3) @(posedge clk);
    #1;
  endtask

  function automatic bit check(bit ok, string what, int index);
    if (!ok) begin
      $display("case %0d: %s", index, what);
    end
    return ok;
  endfunction

  function automatic bit check_fields(wz_eng_result_t got, int iter, int syn, int crc, int nodata,
                                      int index);
    bit ok;
    ok = check(
        got.iterations == ITER_W'(iter),
        $sformatf(
            "iterations %0d, expected %0d", got.iterations, iter
        ),
        index
    );
    ok &= check(
        got.syn_ok == syn[0], $sformatf("syn_ok %0d, expected %0d", got.syn_ok, syn), index
    );
    ok &= check(
        got.crc_ok == crc[0], $sformatf("crc_ok %0d, expected %0d", got.crc_ok, crc), index
    );
    ok &= check(
        got.no_data == nodata[0], $sformatf("no_data %0d, expected %0d", got.no_data, nodata), index
    );
    return ok;
  endfunction

  // VECTOR CASES
  task automatic run_vectors(string dir);
    string line;
    case_t tc;
    int index;
    int exp_iter, exp_syn, exp_crc, exp_nodata;
    logic [MAX_LANES-1:0] exp_hd[BG1_SYS_COLS];
    int sys_cols;
    bit timed_out;
    bit ok;

    fd_cases = $fopen({dir, "/engine_cases.txt"}, "r");
    fd_sb = $fopen({dir, "/engine_sb.txt"}, "r");
    fd_exp = $fopen({dir, "/engine_exp.txt"}, "r");
    if (fd_cases == 0 || fd_sb == 0 || fd_exp == 0) begin
      $display("cannot open vector files in %s", dir);
      failed++;
      return;
    end

    forever begin
      if (block_limit != 0 && blocks_run == block_limit) break;
      blocks_run++;
      line = next_line(fd_cases);
      if (line == "") break;
      if ($sscanf(
              line,
              "%d %d %d %d %d %d %d %d %d %d %d %d",
              index,
              tc.bg2,
              tc.zc,
              tc.ils,
              tc.kp,
              tc.k,
              tc.f,
              tc.c,
              tc.crc_sel,
              tc.max_iter,
              tc.et_mode,
              tc.offset
          ) != 12) begin
        $display("bad case line: %s", line);
        failed++;
        break;
      end
      line = next_line(fd_sb);
      void'($sscanf(line, "%h", tc.has_data));
      for (int col = 0; col < SB_COLS; col++) begin
        line = next_line(fd_sb);
        void'($sscanf(line, "%h", sb_mem[col]));
      end
      line = next_line(fd_exp);
      if ($sscanf(line, "%d %d %d %d", exp_iter, exp_syn, exp_crc, exp_nodata) != 4) begin
        $display("bad expectation line: %s", line);
        failed++;
        break;
      end
      for (int col = 0; col < BG1_SYS_COLS; col++) begin
        line = next_line(fd_exp);
        void'($sscanf(line, "%h", exp_hd[col]));
      end

      run_block(tc, '0, 1'b0, 0, timed_out);
      sys_cols = (tc.bg2 != 0) ? BG2_SYS_COLS : BG1_SYS_COLS;
      ok = check(!timed_out, "watchdog expired", index);
      if (ok) begin
        ok &= check_fields(res_got, exp_iter, exp_syn, exp_crc, exp_nodata, index);
        ok &= check(res_got.decoded && res_got.rob == cur_rob, "decoded or rob wrong", index);
        ok &= check(
            hd_errors == 0 && hd_count == sys_cols,
            $sformatf(
                "%0d hard-bit words, %0d protocol errors", hd_count, hd_errors
            ),
            index
        );
        ok &= check(
            res_hd_count == sys_cols,
            $sformatf(
                "result taken after %0d of %0d hard-bit words", res_hd_count, sys_cols
            ),
            index
        );
        ok &= check(
            load_done_count == 1 && blk_done_count == 1, "load_done or blk_done count", index
        );
        ok &= check(
            rd_errors == 0 && rd_count == ((tc.bg2 != 0) ? 50 : 66),
            $sformatf(
                "%0d soft-buffer reads", rd_count
            ),
            index
        );
        for (int col = 0; col < sys_cols; col++) begin
          if (hd_got[col] !== exp_hd[col]) begin
            ok &= check(1'b0, $sformatf("hard bits of column %0d differ", col), index);
            break;
          end
        end
      end
      if (measure && iter_start_cycle.size() > 1) begin
        $display("measure case %0d bg2 %0d zc %0d rows %0d cycles per iteration %0d", index,
                 tc.bg2, tc.zc, $countones(u_dut.u_ctl.active_q),
                 (iter_start_cycle[$] - iter_start_cycle[0]) / (iter_start_cycle.size() - 1));
        $display("measure case %0d offer to load done %0d cycles", index,
                 load_done_cycle - offer_cycle);
      end
      $display("case %0d bg2 %0d zc %0d et %0d iter %0d/%0d: %s", index, tc.bg2, tc.zc, tc.et_mode,
               res_got.iterations, exp_iter, ok ? "PASS" : "FAIL");
      if (ok) passed++;
      else failed++;
      if (timed_out) break;
    end
    $fclose(fd_cases);
    $fclose(fd_sb);
    $fclose(fd_exp);
  endtask

  // OVERLAPPING BLOCKS
  // The second block of a pair waits at the start port while the first one
  // decodes, so it starts as the first one's final readout begins and loads
  // while that readout drains.
  typedef struct {
    case_t tc;
    int index;
    int stall;
    int iter;
    int syn;
    int crc;
    int nodata;
    logic [SB_W-1:0] sb[SB_COLS];
    logic [MAX_LANES-1:0] hd[BG1_SYS_COLS];
  } pair_block_t;

  // The engine vector files have no stall column, so fields is 12 there and
  // the stall reads as 0.
  function automatic bit read_pair_block(int fd_c, int fd_s, int fd_e, int fields,
                                         ref pair_block_t blk);
    string line;
    line = next_line(fd_c);
    if (line == "") return 1'b0;
    if (fields == 12) line = {line, " 0"};
    if ($sscanf(
            line,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d",
            blk.index,
            blk.tc.bg2,
            blk.tc.zc,
            blk.tc.ils,
            blk.tc.kp,
            blk.tc.k,
            blk.tc.f,
            blk.tc.c,
            blk.tc.crc_sel,
            blk.tc.max_iter,
            blk.tc.et_mode,
            blk.tc.offset,
            blk.stall
        ) != 13) begin
      $display("bad case line: %s", line);
      return 1'b0;
    end
    line = next_line(fd_s);
    void'($sscanf(line, "%h", blk.tc.has_data));
    for (int col = 0; col < SB_COLS; col++) begin
      line = next_line(fd_s);
      void'($sscanf(line, "%h", blk.sb[col]));
    end
    line = next_line(fd_e);
    if ($sscanf(line, "%d %d %d %d", blk.iter, blk.syn, blk.crc, blk.nodata) != 4) begin
      $display("bad expectation line: %s", line);
      return 1'b0;
    end
    for (int col = 0; col < BG1_SYS_COLS; col++) begin
      line = next_line(fd_e);
      void'($sscanf(line, "%h", blk.hd[col]));
    end
    return 1'b1;
  endfunction

  function automatic bit check_pair_block(pair_block_t blk, int which, wz_eng_result_t got);
    int sys_cols;
    bit ok;
    sys_cols = (blk.tc.bg2 != 0) ? BG2_SYS_COLS : BG1_SYS_COLS;
    ok = check(got.rob == pair_rob[which], "results out of order", blk.index);
    ok &= check_fields(got, blk.iter, blk.syn, blk.crc, blk.nodata, blk.index);
    ok &= check(got.decoded, "block not decoded", blk.index);
    ok &= check(
        pair_hd_count[which] == sys_cols,
        $sformatf(
            "%0d hard-bit words", pair_hd_count[which]
        ),
        blk.index
    );
    for (int col = 0; col < sys_cols; col++) begin
      if (pair_hd[which][col] !== blk.hd[col]) begin
        ok &= check(1'b0, $sformatf("hard bits of column %0d differ", col), blk.index);
        break;
      end
    end
    return ok;
  endfunction

  task automatic run_overlap(string dir);
    int fd_c;
    int fd_s;
    int fd_e;
    int slot[2];
    int wait_cycles;
    bit ok;
    pair_block_t blk[2];

    fd_c = $fopen({dir, "/overlap_cases.txt"}, "r");
    fd_s = $fopen({dir, "/overlap_sb.txt"}, "r");
    fd_e = $fopen({dir, "/overlap_exp.txt"}, "r");
    if (fd_c == 0 || fd_s == 0 || fd_e == 0) begin
      $display("cannot open overlap vector files in %s", dir);
      failed++;
      return;
    end

    forever begin
      if (!read_pair_block(fd_c, fd_s, fd_e, 13, blk[0])) break;
      if (!read_pair_block(fd_c, fd_s, fd_e, 13, blk[1])) begin
        $display("overlap case %0d has no second block", blk[0].index);
        failed++;
        break;
      end

      // Slots and ROBs
      slot[0] = $urandom_range(NUM_SLOTS - 1);
      slot[1] = (slot[0] + 1 + $urandom_range(NUM_SLOTS - 2)) % NUM_SLOTS;
      pair_rob[0] = ROB_W'($urandom);
      pair_rob[1] = pair_rob[0] + ROB_W'(1 + $urandom_range(100));
      clear_table();
      for (int which = 0; which < 2; which++) begin
        job_ctx[slot[which]]   = make_ctx(blk[which].tc);
        job_abort[slot[which]] = 1'b0;
      end
      sb_mem = blk[0].sb;
      pair_hd_count = '{0, 0, 0};
      pair_hd_errors = 0;
      pair_loads = 0;
      pair_late_load = 1'b0;
      pair_released_start = 1'b0;
      for (int col = 0; col < BG1_SYS_COLS; col++) begin
        pair_hd[0][col] = '0;
        pair_hd[1][col] = '0;
      end
      pair_res.delete();
      pair_stall = blk[0].stall;
      pair_stalled = 1'b0;
      pair_mode = 1'b1;

      // First block
      start = '0;
      start.alloc.tag.slot = SLOT_W'(slot[0]);
      start.alloc.rob = pair_rob[0];
      start.has_data = blk[0].tc.has_data;
      start.touched = blk[0].tc.has_data;
      start_valid = 1'b1;
      do begin
        @(posedge clk);
      end while (!start_ready);
      #1;
      start_valid = 1'b0;

      // Second block, offered once the first has loaded
      wait_cycles = 0;
      while (load_done !== 1'b1 && wait_cycles < CASE_CYCLES) begin
        @(posedge clk);
        wait_cycles++;
      end
      @(posedge clk);
      #1;
      sb_mem = blk[1].sb;
      start = '0;
      start.alloc.tag.slot = SLOT_W'(slot[1]);
      start.alloc.rob = pair_rob[1];
      start.has_data = blk[1].tc.has_data;
      start.touched = blk[1].tc.has_data;
      start_valid = 1'b1;
      do begin
        @(posedge clk);
        wait_cycles++;
      end while (!start_ready && wait_cycles < CASE_CYCLES);
      #1;
      start_valid = 1'b0;
      start = '0;

      while (pair_res.size() < 2 && wait_cycles < CASE_CYCLES) begin
        @(posedge clk);
        wait_cycles++;
      end
      repeat (3) @(posedge clk);
      #1;
      pair_mode = 1'b0;

      ok = check(wait_cycles < CASE_CYCLES, "watchdog expired", blk[0].index);
      ok &= check(pair_late_load, "second block loaded after the first one's result", blk[0].index);
      ok &= check(
          pair_released_start,
          "second block not taken with the first one's final readout",
          blk[0].index
      );
      ok &= check(
          pair_hd_errors == 0, $sformatf("%0d stray hard-bit words", pair_hd_errors), blk[0].index
      );
      if (ok) begin
        for (int which = 0; which < 2; which++) begin
          ok &= check_pair_block(blk[which], which, pair_res[which]);
        end
      end
      $display("case %0d overlap zc %0d then %0d stall %0d: %s", blk[0].index, blk[0].tc.zc,
               blk[1].tc.zc, blk[0].stall, ok ? "PASS" : "FAIL");
      if (ok) passed++;
      else failed++;
      if (wait_cycles >= CASE_CYCLES) break;
    end
    $fclose(fd_c);
    $fclose(fd_s);
    $fclose(fd_e);
  endtask

  // BLOCKS NOT DECODED
  // Expected values follow the rules for DTX, aborted jobs and aborts during
  // decoding, so they need no model output. The blocks are BG1 at Zc equal to
  // the lane count.
  function automatic int set_index(int unsigned zc);
    while (zc % 2 == 0) zc /= 2;
    return int'(zc - 1) / 2;
  endfunction

  task automatic run_skips();
    case_t tc;
    bit timed_out;
    bit ok;
    string skip_names[6] = '{
        "DTX",
        "aborted job",
        "abort while decoding",
        "abort at the CRC check interlock",
        "abort in the check-only pass",
        "abort during the final readout"
    };
    tc = '{
        bg2: 0,
        zc: int'(LANES),
        ils: set_index(LANES),
        kp: BG1_SYS_COLS * LANES,
        k: BG1_SYS_COLS * LANES,
        f: 0,
        c: 2,
        crc_sel: 1,
        max_iter: 8,
        et_mode: 0,
        offset: 1,
        has_data: '1
    };
    for (int col = 0; col < SB_COLS; col++) begin
      sb_mem[col] = noise();
    end

    // Kind 3 decodes the RV0 columns with ET CRC, where a check can outlast
    // an iteration, and raises the abort while a row start waits for it.
    // Kinds 4 and 5 decode noise with ET off for all eight iterations and
    // raise the abort after the last row boundary: in the check-only pass and
    // while the final readout is in the sink. Their readout words may already
    // have left, so only the result is checked. +no_check_hold leaves kind 3
    // out: at 16 lanes a check reads one word per column and ends inside the
    // next iteration, so no row start ever waits for it.
    for (int kind = 0; kind < 6; kind++) begin
      logic [BLK_FLAGS_W-1:0] flags;
      if (kind == 3 && no_check_hold) continue;
      flags = '0;
      if (kind == 0) flags[BF_DTX] = 1'b1;
      if (kind == 3) begin
        tc.et_mode  = 2;
        tc.has_data = SB_COLS'((1 << 24) - 1);
        for (int col = 24; col < SB_COLS; col++) begin
          sb_mem[col] = '0;
        end
      end
      if (kind == 4) begin
        tc.et_mode  = 0;
        tc.has_data = '1;
        for (int col = 0; col < SB_COLS; col++) begin
          sb_mem[col] = noise();
        end
      end
      abort_at = (kind == 3) ? AT_HOLD : (kind == 4) ? AT_CHECK : (kind == 5) ? AT_READOUT : AT_NONE;
      hold_seen = 1'b0;
      run_block(tc, flags, kind == 1, (kind == 2) ? 700 : 0, timed_out);
      abort_at = AT_NONE;
      ok = check(!timed_out, "watchdog expired", 1000 + kind);
      ok &= check(
          !res_got.decoded && !res_got.syn_ok && !res_got.crc_ok && (kind >= 4 || hd_count == 0),
          "block was decoded",
          1000 + kind
      );
      ok &= check(
          load_done_count == 1 && blk_done_count == 1, "load_done or blk_done count", 1000 + kind
      );
      if (kind < 2) begin
        ok &= check(res_got.iterations == 0 && rd_count == 0, "reads or iterations", 1000 + kind);
      end else if (kind < 4) begin
        ok &= check(res_got.iterations < 8, "abort did not stop the block", 1000 + kind);
      end else begin
        ok &= check(res_got.iterations == 8, "iterations completed before the abort", 1000 + kind);
      end
      if (kind > 0) begin
        ok &= check(res_got.info.flags[BF_ABORTED], "ABORTED flag missing", 1000 + kind);
      end
      if (kind >= 3) begin
        ok &= check(hold_seen, "the abort point was not reached", 1000 + kind);
      end
      $display("case %0d not decoded (%s): %s", 1000 + kind, skip_names[kind],
               ok ? "PASS" : "FAIL");
      if (ok) passed++;
      else failed++;
    end
  endtask

  // ABORTS IN EVERY PHASE
  // A block is aborted in one phase after a given number of cycles in that
  // phase, and a block of the vectors is offered as soon as the abort is
  // raised. The aborted block must be reported not decoded, the engine must
  // issue its result and take the next block within STOP_BOUND cycles of the
  // abort reaching it, and the next block must decode as the model does.
  localparam int unsigned STOP_BOUND = 40;

  typedef enum int {
    PH_LOAD,
    PH_ROW,
    PH_CHECK_PASS,
    PH_CRC_CHECK,
    PH_RESTORE,
    PH_RO_WAIT,
    PH_SWEEP
  } phase_e;

  string phase_names[7] = '{
      "load",
      "mid-row",
      "check-only pass",
      "CRC check",
      "restore",
      "wait for the final readout",
      "sweep"
  };

  pair_block_t abort_blk;
  pair_block_t next_blk;
  pair_block_t vecs[$];
  int worst_free[7] = '{0, 0, 0, 0, 0, 0, 0};
  int worst_stop[7] = '{0, 0, 0, 0, 0, 0, 0};

  bit abort_watch = 1'b0;
  int abort_slot;
  logic [ROB_W-1:0] abort_rob;
  logic [ROB_W-1:0] ahead_rob;  // block whose final readout the aborted block waits behind
  longint ahead_res_cycle;
  longint abort_cycle;  // first edge that samples the abort
  longint abort_res_cycle;  // result of the aborted block issued
  longint abort_free_cycle;  // next block taken
  longint abort_last_cmd;  // last read, write-back or restore before the next block

  always @(posedge clk) begin
    if (abort_watch) begin
      if (abort_cycle < 0 && slots.abort[abort_slot]) begin
        abort_cycle <= cycle;
      end
      if (abort_res_cycle < 0 && res_valid && res.rob == abort_rob) begin
        abort_res_cycle <= cycle;
      end
      if (ahead_res_cycle < 0 && res_valid && res.rob == ahead_rob) begin
        ahead_res_cycle <= cycle;
      end
      if (abort_free_cycle < 0 && abort_cycle >= 0 && start_valid && start_ready) begin
        abort_free_cycle <= cycle;
      end
      if (abort_free_cycle < 0 && (rd_valid || u_dut.u_ctl.dp_wr_valid_o ||
                                   u_dut.u_ctl.snap_rs_valid_o ||
                                   (u_dut.u_ctl.dp_rd_valid_o && !u_dut.u_ctl.dp_rd_readout_o))) begin
        abort_last_cmd <= cycle;
      end
    end
  end

  function automatic bit at_phase(phase_e phase);
    case (phase)
      PH_LOAD: return u_dut.u_ctl.ld_valid_o;
      PH_ROW:
      return u_dut.u_ctl.rd_active_q && u_dut.u_ctl.rd_edge_q != '0 && !u_dut.u_ctl.check_pass_q;
      PH_CHECK_PASS: return u_dut.u_ctl.check_pass_q && u_dut.u_ctl.pass_q;
      PH_CRC_CHECK: return u_dut.u_ctl.u_term.chk_busy_q;
      PH_RESTORE: return u_dut.u_ctl.rs_issue;
      PH_RO_WAIT: return u_dut.u_ctl.state_q.name() == "ST_RO_START";
      default: return 1'b1;
    endcase
  endfunction

  // Blocks are copied a column at a time and checked in place, because a
  // whole-struct copy at 384 lanes unrolls into megabytes of C++ in Verilator.
  typedef enum int {
    BLK_ABORT,
    BLK_NEXT,
    BLK_AHEAD
  } blk_role_e;

  task automatic copy_block(int idx, blk_role_e role);
    for (int col = 0; col < SB_COLS; col++) begin
      case (role)
        BLK_ABORT: abort_blk.sb[col] = vecs[idx].sb[col];
        BLK_NEXT:  next_blk.sb[col] = vecs[idx].sb[col];
        default:   ahead_blk.sb[col] = vecs[idx].sb[col];
      endcase
    end
    for (int col = 0; col < BG1_SYS_COLS; col++) begin
      case (role)
        BLK_ABORT: abort_blk.hd[col] = vecs[idx].hd[col];
        BLK_NEXT:  next_blk.hd[col] = vecs[idx].hd[col];
        default:   ahead_blk.hd[col] = vecs[idx].hd[col];
      endcase
    end
    case (role)
      BLK_ABORT: begin
        abort_blk.tc = vecs[idx].tc;
        abort_blk.index = vecs[idx].index;
      end
      BLK_NEXT: begin
        next_blk.tc = vecs[idx].tc;
        next_blk.index = vecs[idx].index;
        next_blk.iter = vecs[idx].iter;
        next_blk.syn = vecs[idx].syn;
        next_blk.crc = vecs[idx].crc;
        next_blk.nodata = vecs[idx].nodata;
      end
      default: begin
        ahead_blk.tc = vecs[idx].tc;
        ahead_blk.index = vecs[idx].index;
        ahead_blk.iter = vecs[idx].iter;
        ahead_blk.syn = vecs[idx].syn;
        ahead_blk.crc = vecs[idx].crc;
        ahead_blk.nodata = vecs[idx].nodata;
      end
    endcase
  endtask

  task automatic load_sb(blk_role_e role);
    for (int col = 0; col < SB_COLS; col++) begin
      case (role)
        BLK_ABORT: sb_mem[col] = abort_blk.sb[col];
        BLK_NEXT:  sb_mem[col] = next_blk.sb[col];
        default:   sb_mem[col] = ahead_blk.sb[col];
      endcase
    end
  endtask

  // check_pair_block for the next or the leading block of an abort case
  function automatic bit check_role_block(blk_role_e role, int which, wz_eng_result_t got);
    int index;
    int sys_cols;
    bit ok;
    index = (role == BLK_NEXT) ? next_blk.index : ahead_blk.index;
    sys_cols = ((role == BLK_NEXT) ? next_blk.tc.bg2 : ahead_blk.tc.bg2) != 0 ?
        BG2_SYS_COLS : BG1_SYS_COLS;
    ok = check(got.rob == pair_rob[which], "results out of order", index);
    if (role == BLK_NEXT) begin
      ok &= check_fields(got, next_blk.iter, next_blk.syn, next_blk.crc, next_blk.nodata, index);
    end else begin
      ok &=
          check_fields(got, ahead_blk.iter, ahead_blk.syn, ahead_blk.crc, ahead_blk.nodata, index);
    end
    ok &= check(got.decoded, "block not decoded", index);
    ok &= check(
        pair_hd_count[which] == sys_cols,
        $sformatf(
            "%0d hard-bit words", pair_hd_count[which]
        ),
        index
    );
    for (int col = 0; col < sys_cols; col++) begin
      if (pair_hd[which][col] !== ((role == BLK_NEXT) ? next_blk.hd[col] : ahead_blk.hd[col])) begin
        ok &= check(1'b0, $sformatf("hard bits of column %0d differ", col), index);
        break;
      end
    end
    return ok;
  endfunction

  // Noise at Zc equal to the lane count. The CRC check case has data in the
  // RV0 columns only and never passes, so every iteration is checked.
  task automatic noise_block(phase_e phase, int bg2);
    int sys_cols;
    sys_cols = (bg2 != 0) ? BG2_SYS_COLS : BG1_SYS_COLS;
    abort_blk.tc = '{
        bg2: bg2,
        zc: int'(LANES),
        ils: set_index(LANES),
        kp: sys_cols * LANES,
        k: sys_cols * LANES,
        f: 0,
        c: 2,
        crc_sel: 1,
        max_iter: (phase == PH_RO_WAIT) ? 1 : (phase == PH_CHECK_PASS) ? 2 : 8,
        et_mode: (phase == PH_CRC_CHECK) ? 2 : 0,
        offset: 1,
        has_data: (phase == PH_CRC_CHECK) ? SB_COLS'((1 << 24) - 1) : '1
    };
    for (int col = 0; col < SB_COLS; col++) begin
      abort_blk.sb[col] = (phase == PH_CRC_CHECK && col >= 24) ? '0 : noise();
    end
  endtask

  task automatic run_abort(int number, phase_e phase, int offset);
    int slot[2];
    int wait_cycles;
    int phase_cycles;
    int blk_done_before;
    int free_cycles;
    int stop_cycles;
    bit fired;
    bit next_sb;
    bit accepted;
    bit ok;
    string landed;  // state in the cycle the registered abort is first seen

    slot[0] = $urandom_range(NUM_SLOTS - 1);
    slot[1] = (slot[0] + 1 + $urandom_range(NUM_SLOTS - 2)) % NUM_SLOTS;
    pair_rob[0] = ROB_W'($urandom);
    pair_rob[1] = pair_rob[0] + ROB_W'(1 + $urandom_range(100));
    clear_table();
    job_ctx[slot[0]]   = make_ctx(abort_blk.tc);
    job_ctx[slot[1]]   = make_ctx(next_blk.tc);
    job_abort[slot[0]] = 1'b0;
    job_abort[slot[1]] = 1'b0;
    load_sb(BLK_ABORT);
    pair_hd_count = '{0, 0, 0};
    pair_hd_errors = 0;
    pair_loads = 0;
    for (int col = 0; col < BG1_SYS_COLS; col++) begin
      pair_hd[0][col] = '0;
      pair_hd[1][col] = '0;
    end
    pair_res.delete();
    pair_stall = 0;
    pair_stalled = 1'b0;
    pair_mode = 1'b1;
    blk_done_before = blk_done_count;
    abort_slot = slot[0];
    abort_rob = pair_rob[0];
    ahead_rob = pair_rob[1];
    ahead_res_cycle = -1;
    abort_cycle = -1;
    abort_res_cycle = -1;
    abort_free_cycle = -1;
    abort_last_cmd = -1;
    abort_watch = 1'b1;

    // Aborted block
    start = '0;
    start.alloc.tag.slot = SLOT_W'(slot[0]);
    start.alloc.rob = pair_rob[0];
    start.has_data = abort_blk.tc.has_data;
    start.touched = abort_blk.tc.has_data;
    start_valid = 1'b1;
    do begin
      @(posedge clk);
    end while (!start_ready);
    #1;
    start_valid = 1'b0;
    start = '0;

    // Abort point
    fired = 1'b0;
    phase_cycles = 0;
    wait_cycles = 0;
    while (!fired && pair_res.size() == 0 && wait_cycles < CASE_CYCLES) begin
      if (at_phase(phase)) begin
        if (phase_cycles == offset) begin
          fired = 1'b1;
          job_abort[slot[0]] = 1'b1;
        end
        phase_cycles++;
      end
      if (!fired) begin
        @(posedge clk);
        #1;
        wait_cycles++;
      end
    end

    // Next block, offered at once. Its soft-buffer columns replace the
    // aborted block's once that block has ended its load.
    start = '0;
    start.alloc.tag.slot = SLOT_W'(slot[1]);
    start.alloc.rob = pair_rob[1];
    start.has_data = next_blk.tc.has_data;
    start.touched = next_blk.tc.has_data;
    start_valid = fired;
    next_sb = 1'b0;
    landed = "";
    while (fired && pair_res.size() < 2 && wait_cycles < CASE_CYCLES) begin
      @(posedge clk);
      accepted = start_valid && start_ready;
      #1;
      wait_cycles++;
      if (landed == "") begin
        landed = u_dut.u_ctl.state_q.name();
      end
      if (accepted) begin
        start_valid = 1'b0;
        start = '0;
      end
      if (!next_sb && pair_loads != 0) begin
        load_sb(BLK_NEXT);
        next_sb = 1'b1;
      end
    end
    start_valid = 1'b0;
    start = '0;
    repeat (3) @(posedge clk);
    #1;
    pair_mode = 1'b0;
    abort_watch = 1'b0;

    ok = check(wait_cycles < CASE_CYCLES, "watchdog expired", number);
    ok &= check(fired, "abort point not reached", number);
    free_cycles = 0;
    stop_cycles = 0;
    if (ok) begin
      ok &= check(
          abort_cycle >= 0 && abort_res_cycle >= 0 && abort_free_cycle >= 0,
          "abort, result or next start not seen",
          number
      );
      free_cycles = int'((abort_res_cycle > abort_free_cycle ? abort_res_cycle : abort_free_cycle) -
                         abort_cycle);
      stop_cycles = (abort_last_cmd > abort_cycle) ? int'(abort_last_cmd - abort_cycle) : 0;
      ok &= check(
          free_cycles <= STOP_BOUND,
          $sformatf(
              "engine free %0d cycles after the abort, bound %0d", free_cycles, STOP_BOUND
          ),
          number
      );
      ok &= check(
          pair_res.size() == 2 && pair_res[0].rob == pair_rob[0], "results out of order", number
      );
    end
    if (ok) begin
      ok &= check(
          !pair_res[0].decoded && !pair_res[0].syn_ok && !pair_res[0].crc_ok &&
                  pair_res[0].info.flags[BF_ABORTED],
          "aborted block reported decoded",
          number
      );
      ok &= check(
          pair_hd_count[0] == 0 && pair_hd_errors == 0,
          $sformatf(
              "%0d hard-bit words of the aborted block, %0d stray", pair_hd_count[0], pair_hd_errors
          ),
          number
      );
      ok &= check(
          pair_loads == 2 && blk_done_count == blk_done_before + 2,
          $sformatf(
              "%0d load_done and %0d blk_done pulses for two blocks",
              pair_loads,
              blk_done_count - blk_done_before
          ),
          number
      );
      ok &= check_role_block(BLK_NEXT, 1, pair_res[1]);
    end
    if (free_cycles > worst_free[phase]) worst_free[phase] = free_cycles;
    if (stop_cycles > worst_stop[phase]) worst_stop[phase] = stop_cycles;
    $display(
        "case %0d abort in %s at %0d (%s), bg2 %0d zc %0d, then case %0d: free after %0d cycles, commands stop after %0d: %s",
        number, phase_names[phase], offset, landed, abort_blk.tc.bg2, abort_blk.tc.zc,
        next_blk.index, free_cycles, stop_cycles, ok ? "PASS" : "FAIL");
    if (ok) passed++;
    else failed++;
  endtask

  // ABORT BEHIND A FINAL READOUT
  // Block A decodes and the first word of its final readout is held for
  // stall cycles. Block B starts as that readout begins and is aborted in its
  // load or its first rows, and block C is offered at once. B's result has
  // to follow A's, but the engine must take C within STOP_BOUND cycles.
  pair_block_t ahead_blk;

  task automatic run_abort_behind(int number, phase_e phase, int offset, int stall);
    int slot[3];
    int wait_cycles;
    int phase_cycles;
    int blk_done_before;
    int free_cycles;
    bit fired;
    bit next_sb;
    bit accepted;
    bit ok;

    slot[0] = $urandom_range(NUM_SLOTS - 1);
    slot[1] = (slot[0] + 1) % NUM_SLOTS;
    slot[2] = (slot[0] + 2 + $urandom_range(NUM_SLOTS - 3)) % NUM_SLOTS;
    pair_rob[0] = ROB_W'($urandom);
    pair_rob[1] = pair_rob[0] + ROB_W'(1 + $urandom_range(100));
    pair_rob[2] = pair_rob[1] + ROB_W'(1 + $urandom_range(100));
    clear_table();
    job_ctx[slot[0]] = make_ctx(ahead_blk.tc);
    job_ctx[slot[1]] = make_ctx(abort_blk.tc);
    job_ctx[slot[2]] = make_ctx(next_blk.tc);
    for (int which = 0; which < 3; which++) begin
      job_abort[slot[which]] = 1'b0;
    end
    load_sb(BLK_AHEAD);
    pair_hd_count = '{0, 0, 0};
    pair_hd_errors = 0;
    pair_loads = 0;
    pair_res.delete();
    pair_stall = stall;
    pair_stalled = 1'b0;
    pair_mode = 1'b1;
    blk_done_before = blk_done_count;
    abort_slot = slot[1];
    abort_rob = pair_rob[1];
    ahead_rob = pair_rob[0];
    ahead_res_cycle = -1;
    abort_cycle = -1;
    abort_res_cycle = -1;
    abort_free_cycle = -1;
    abort_last_cmd = -1;
    abort_watch = 1'b1;

    // Block A
    start = '0;
    start.alloc.tag.slot = SLOT_W'(slot[0]);
    start.alloc.rob = pair_rob[0];
    start.has_data = ahead_blk.tc.has_data;
    start.touched = ahead_blk.tc.has_data;
    start_valid = 1'b1;
    do begin
      @(posedge clk);
    end while (!start_ready);
    #1;
    start_valid = 1'b0;

    // Block B, offered once A has loaded
    wait_cycles = 0;
    while (pair_loads == 0 && wait_cycles < CASE_CYCLES) begin
      @(posedge clk);
      #1;
      wait_cycles++;
    end
    load_sb(BLK_ABORT);
    start = '0;
    start.alloc.tag.slot = SLOT_W'(slot[1]);
    start.alloc.rob = pair_rob[1];
    start.has_data = abort_blk.tc.has_data;
    start.touched = abort_blk.tc.has_data;
    start_valid = 1'b1;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!start_ready && wait_cycles < CASE_CYCLES);
    #1;
    start_valid = 1'b0;

    // Abort point of B
    fired = 1'b0;
    phase_cycles = 0;
    while (!fired && pair_res.size() < 2 && wait_cycles < CASE_CYCLES) begin
      if (at_phase(phase)) begin
        if (phase_cycles == offset) begin
          fired = 1'b1;
          job_abort[slot[1]] = 1'b1;
        end
        phase_cycles++;
      end
      if (!fired) begin
        @(posedge clk);
        #1;
        wait_cycles++;
      end
    end

    // Block C
    start = '0;
    start.alloc.tag.slot = SLOT_W'(slot[2]);
    start.alloc.rob = pair_rob[2];
    start.has_data = next_blk.tc.has_data;
    start.touched = next_blk.tc.has_data;
    start_valid = fired;
    next_sb = 1'b0;
    while (fired && pair_res.size() < 3 && wait_cycles < CASE_CYCLES) begin
      @(posedge clk);
      accepted = start_valid && start_ready;
      #1;
      wait_cycles++;
      if (accepted) begin
        start_valid = 1'b0;
        start = '0;
      end
      if (!next_sb && pair_loads >= 2) begin
        load_sb(BLK_NEXT);
        next_sb = 1'b1;
      end
    end
    start_valid = 1'b0;
    start = '0;
    repeat (3) @(posedge clk);
    #1;
    pair_mode = 1'b0;
    abort_watch = 1'b0;

    ok = check(wait_cycles < CASE_CYCLES, "watchdog expired", number);
    ok &= check(fired, "abort point not reached", number);
    free_cycles = 0;
    if (ok) begin
      ok &= check(
          abort_cycle >= 0 && abort_free_cycle >= 0 && ahead_res_cycle > abort_cycle,
          "abort not raised behind a pending readout, or next block not taken",
          number
      );
      free_cycles = int'(abort_free_cycle - abort_cycle);
      ok &= check(
          free_cycles <= STOP_BOUND,
          $sformatf(
              "next block taken %0d cycles after the abort, bound %0d", free_cycles, STOP_BOUND
          ),
          number
      );
      ok &= check(
          pair_res.size() == 3 && pair_res[1].rob == pair_rob[1], "results out of order", number
      );
    end
    if (ok) begin
      ok &= check_role_block(BLK_AHEAD, 0, pair_res[0]);
      ok &= check(
          !pair_res[1].decoded && !pair_res[1].syn_ok && !pair_res[1].crc_ok &&
              pair_res[1].info.flags[BF_ABORTED],
          "aborted block reported decoded",
          number
      );
      ok &= check(
          pair_hd_count[1] == 0 && pair_hd_errors == 0,
          $sformatf(
              "%0d hard-bit words of the aborted block, %0d stray", pair_hd_count[1], pair_hd_errors
          ),
          number
      );
      ok &= check(
          pair_loads == 3 && blk_done_count == blk_done_before + 3,
          $sformatf(
              "%0d load_done and %0d blk_done pulses for three blocks",
              pair_loads,
              blk_done_count - blk_done_before
          ),
          number
      );
      ok &= check_role_block(BLK_NEXT, 2, pair_res[2]);
    end
    if (free_cycles > worst_free[phase]) worst_free[phase] = free_cycles;
    $display(
        "case %0d abort in %s at %0d behind a readout held %0d cycles, cases %0d and %0d: next block taken after %0d cycles, result %0d cycles after the abort: %s",
        number, phase_names[phase], offset, stall, ahead_blk.index, next_blk.index, free_cycles,
        abort_res_cycle - abort_cycle, ok ? "PASS" : "FAIL");
    if (ok) passed++;
    else failed++;
  endtask

  // ABORT SWEEP
  // A run without an abort records the cycles, counted from the start as
  // run_abort counts them, at which the block enters a state, begins a CRC
  // check or gets its verdict. The block is then aborted so that the
  // registered abort is first seen one cycle before, at and one cycle after
  // each of them, up to the start of its final readout.
  int sweep_at[$];
  int sweep_readout;

  task automatic sweep_events();
    int slot;
    int step;
    string state;
    string prev;

    slot = $urandom_range(NUM_SLOTS - 1);
    pair_rob[0] = ROB_W'($urandom);
    pair_rob[1] = pair_rob[0] + 1'b1;
    clear_table();
    job_ctx[slot]   = make_ctx(abort_blk.tc);
    job_abort[slot] = 1'b0;
    load_sb(BLK_ABORT);
    pair_hd_count = '{0, 0, 0};
    pair_hd_errors = 0;
    pair_loads = 0;
    pair_res.delete();
    pair_stall = 0;
    pair_stalled = 1'b0;
    pair_mode = 1'b1;
    sweep_at.delete();
    sweep_readout = -1;

    start = '0;
    start.alloc.tag.slot = SLOT_W'(slot);
    start.alloc.rob = pair_rob[0];
    start.has_data = abort_blk.tc.has_data;
    start.touched = abort_blk.tc.has_data;
    start_valid = 1'b1;
    do begin
      @(posedge clk);
    end while (!start_ready);
    #1;
    start_valid = 1'b0;
    start = '0;

    step = 0;
    prev = "";
    while (pair_res.size() == 0 && step < CASE_CYCLES) begin
      state = u_dut.u_ctl.state_q.name();
      if (state == "ST_RO_START" && sweep_readout < 0) begin
        sweep_readout = step;
      end
      if (sweep_readout < 0 && (state != prev || u_dut.u_ctl.chk_begin ||
                                (u_dut.u_ctl.u_term.chk_busy_q && u_dut.u_ctl.ro_done_i))) begin
        sweep_at.push_back(step);
      end
      prev = state;
      @(posedge clk);
      #1;
      step++;
    end
    repeat (3) @(posedge clk);
    #1;
    pair_mode = 1'b0;
  endtask

  task automatic run_sweep(ref int number);
    bit tried  [int];
    int offset;

    sweep_events();
    if (sweep_readout < 0 || sweep_at.size() == 0) begin
      $display("case %0d: sweep run of case %0d found no events", number, abort_blk.index);
      failed++;
      number++;
      return;
    end
    foreach (sweep_at[event_idx]) begin
      for (int delta = -2; delta <= 0; delta++) begin
        offset = sweep_at[event_idx] + delta;
        if (offset < 0 || offset + 1 >= sweep_readout || tried.exists(offset)) continue;
        tried[offset] = 1'b1;
        copy_block((number * 3) % vecs.size(), BLK_NEXT);
        run_abort(number, PH_SWEEP, offset);
        number++;
      end
    end
  endtask

  task automatic run_aborts(string dir);
    int fd_c;
    int fd_s;
    int fd_e;
    int number;
    int restore_cases[$];
    pair_block_t blk;
    // phase, offset, base graph 2
    int plan[31][3] = '{
        '{PH_LOAD, 0, 0},
        '{PH_LOAD, 1, 1},
        '{PH_LOAD, 9, 0},
        '{PH_LOAD, 33, 1},
        '{PH_LOAD, 51, 1},
        '{PH_LOAD, 62, 0},
        '{PH_LOAD, 65, 0},
        '{PH_LOAD, 66, 0},
        '{PH_LOAD, 67, 0},
        '{PH_ROW, 0, 0},
        '{PH_ROW, 1, 1},
        '{PH_ROW, 7, 0},
        '{PH_ROW, 40, 1},
        '{PH_ROW, 333, 0},
        '{PH_ROW, 1201, 0},
        '{PH_ROW, 1100, 1},
        '{PH_CHECK_PASS, 0, 0},
        '{PH_CHECK_PASS, 1, 0},
        '{PH_CHECK_PASS, 6, 0},
        '{PH_CHECK_PASS, 45, 0},
        '{PH_CHECK_PASS, 200, 0},
        '{PH_CRC_CHECK, 0, 0},
        '{PH_CRC_CHECK, 1, 0},
        '{PH_CRC_CHECK, 5, 0},
        '{PH_CRC_CHECK, 17, 0},
        '{PH_CRC_CHECK, 40, 0},
        '{PH_CRC_CHECK, 95, 0},
        '{PH_RESTORE, 0, 0},
        '{PH_RESTORE, 1, 0},
        '{PH_RESTORE, 20, 0},
        '{PH_RESTORE, 48, 0}
    };

    fd_c = $fopen({dir, "/engine_cases.txt"}, "r");
    fd_s = $fopen({dir, "/engine_sb.txt"}, "r");
    fd_e = $fopen({dir, "/engine_exp.txt"}, "r");
    if (fd_c == 0 || fd_s == 0 || fd_e == 0) begin
      $display("cannot open vector files in %s", dir);
      failed++;
      return;
    end
    while (read_pair_block(
        fd_c, fd_s, fd_e, 12, blk
    )) begin
      // Blocks stopped by a passing check before their last iteration restore the snapshot.
      if (blk.tc.et_mode == 2 && blk.crc != 0 && blk.iter < blk.tc.max_iter) begin
        restore_cases.push_back(vecs.size());
      end
      vecs.push_back(blk);
    end
    $fclose(fd_c);
    $fclose(fd_s);
    $fclose(fd_e);
    if (vecs.size() == 0 || restore_cases.size() == 0) begin
      $display("abort cases: %0d vector blocks, %0d of them restore", vecs.size(),
               restore_cases.size());
      failed++;
      return;
    end

    number = 3000;
    foreach (plan[step]) begin
      phase_e phase;
      phase = phase_e'(plan[step][0]);
      if (phase == PH_RESTORE) begin
        copy_block(restore_cases[step%restore_cases.size()], BLK_ABORT);
      end else begin
        noise_block(phase, plan[step][2]);
      end
      copy_block((step * 7) % vecs.size(), BLK_NEXT);
      run_abort(number, phase, plan[step][1]);
      number++;
    end

    // Aborts behind a held final readout
    for (int step = 0; step < 6; step++) begin
      phase_e phase;
      phase = (step < 2) ? PH_LOAD : (step < 4) ? PH_ROW : PH_RO_WAIT;
      copy_block((step * 11 + 3) % vecs.size(), BLK_AHEAD);
      noise_block(phase, 0);
      copy_block((step * 13 + 5) % vecs.size(), BLK_NEXT);
      run_abort_behind(number, phase, (step % 2 == 0) ? 2 : 37,
                       (phase == PH_LOAD) ? 150 : (phase == PH_ROW) ? 400 : 2500);
      number++;
    end
    // Sweeps over the state changes of ET syndrome, ET CRC and restore blocks
    noise_block(PH_ROW, 0);
    abort_blk.tc.et_mode  = 1;
    abort_blk.tc.max_iter = 3;
    run_sweep(number);
    noise_block(PH_CRC_CHECK, 0);
    abort_blk.tc.max_iter = 4;
    run_sweep(number);
    copy_block(restore_cases[0], BLK_ABORT);
    run_sweep(number);

    for (int phase = 0; phase < 7; phase++) begin
      $display("abort in %s: worst %0d cycles to free, commands stop after %0d",
               phase_names[phase], worst_free[phase], worst_stop[phase]);
    end
  endtask

  // MAIN
  string dir;

  initial begin
    clear_table();
    start         = '0;
    start_valid   = 1'b0;
    ready_pct     = 70;
    measure       = $test$plusargs("measure");
    long_stalls   = $test$plusargs("long_stalls");
    no_check_hold = $test$plusargs("no_check_hold");
    if (!$value$plusargs("dir=%s", dir)) dir = "build/engine/vectors";
    if ($value$plusargs("ready=%d", ready_pct)) begin
    end
    if ($value$plusargs("blocks=%d", block_limit)) begin
    end
    clear_monitors();
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (20) @(posedge clk);
    #1;

    run_vectors(dir);
    if (!measure && block_limit == 0) begin
      run_skips();
      run_overlap(dir);
      if (!$test$plusargs("no_aborts")) begin
        run_aborts(dir);
      end
    end

    $display("ET CRC blocks stopped by an overlapped check: %0d, after the last row: %0d",
             et_stops, et_late_stops);
    $display("outputs idle without a block: %s (%0d active cycles)",
             idle_active == 0 ? "PASS" : "FAIL", idle_active);
    if (idle_active == 0) passed++;
    else failed++;

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
