// Layer schedule, iteration control and termination of one decoder engine.
module wz_ldpc_ctl
  import wz_pkg::*;
  import wz_ldpc_rom_pkg::*;
#(
    parameter int unsigned RO_DEPTH = 8
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The engine reads only the abort bits of the slot state.
    input  wz_slot_state_t                slots_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic           [  SLOT_W-1:0] ctx_slot_o,
    input  wz_eng_ctx_t                   ctx_i,
    // block hand-off
    // verilator lint_off UNUSEDSIGNAL
    // The touched mask and the buffer index belong to other units.
    input  wz_blk_ready_t                 start_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          start_valid_i,
    output logic                          start_ready_o,
    output logic                          rd_valid_o,
    output logic           [   COL_W-1:0] rd_col_o,
    output logic                          load_done_o,
    // datapath setup and load
    output logic           [    ZC_W-1:0] zc_o,
    output logic           [    ZC_W-1:0] ld_zc_o,
    output logic           [OFFSET_W-1:0] offset_o,
    output logic                          ld_valid_o,
    output logic           [   COL_W-1:0] ld_col_o,
    output logic                          ld_sb_o,
    output logic           [    KP_W-1:0] kp_o,
    output logic           [     K_W-1:0] k_o,
    output logic           [   NCB_W-1:0] ncb_o,
    output logic                          ld_start_o,
    input  logic                          ld_nonzero_i,
    // datapath row read and readout
    output logic                          dp_rd_valid_o,
    output logic                          dp_rd_readout_o,
    output logic           [   COL_W-1:0] dp_rd_col_o,
    output logic           [    ZC_W-1:0] dp_rd_shift_o,
    output logic           [   ROW_W-1:0] dp_rd_row_o,
    output logic           [  EDGE_W-1:0] dp_rd_edge_o,
    output logic                          dp_rd_first_o,
    output logic                          dp_rd_last_o,
    output logic                          dp_rd_init_o,
    output logic                          dp_rd_check_o,
    output logic           [         1:0] dp_rd_bank_o,
    input  logic                          row_cnu_i,
    input  logic                          row_done_i,
    input  logic                          row_parity_i,
    // datapath write-back
    output logic                          dp_wr_valid_o,
    output logic           [   COL_W-1:0] dp_wr_col_o,
    output logic           [  EDGE_W-1:0] dp_wr_edge_o,
    output logic                          dp_wr_first_o,
    output logic                          dp_wr_last_o,
    output logic           [         1:0] dp_wr_bank_o,
    output logic                          dp_wr_snap_o,
    output logic                          dp_flush_o,
    input  logic                          wr_done_i,
    input  logic                          wr_changed_i,
    input  logic                          wb_valid_i,
    input  logic           [   COL_W-1:0] wb_col_i,
    // hard-decision snapshot
    output logic                          snap_rd_valid_o,
    output logic           [     COL_W:0] snap_rd_addr_o,
    output logic           [    ZC_W-1:0] snap_rd_shift_o,
    output logic                          snap_rd_last_o,
    output logic                          snap_rs_valid_o,
    output logic           [     COL_W:0] snap_rs_addr_o,
    // readout sink
    output logic                          ro_start_o,
    output logic                          ro_emit_o,
    output logic                          ro_crc_o,
    output crc_sel_e                      crc_sel_o,
    output logic           [    ZC_W-1:0] ro_count_o,
    output logic           [    KP_W-1:0] ro_kp_o,
    output logic           [      ZC_W:0] ro_fill_lo_o,
    output logic           [   ROB_W-1:0] rob_o,
    input  logic                          ro_pop_i,
    input  logic                          ro_push_i,
    input  logic                          ro_done_i,
    input  logic                          ro_crc_zero_i,
    input  logic                          ro_all_zero_i,
    // result
    output wz_eng_result_t                res_o,
    output logic                          res_valid_o,
    input  logic                          res_ready_i,
    output logic                          blk_done_o
);

  localparam int unsigned ROW_BANKS = 4;
  // The row and write-back done pulses and the restore tail land within three
  // cycles of a kill, so the block is held one cycle longer before release.
  localparam int unsigned KILL_CYCLES = 4;
  localparam int unsigned KILL_CNT_W = $clog2(KILL_CYCLES);
  localparam int unsigned STOP_BOUND = 40;  // cycles from an abort to the stopped block

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SETUP,
    ST_LOAD,
    ST_PASS,
    ST_ITER,
    ST_FINISH,
    ST_RESTORE,
    ST_RO_START,
    ST_RESULT,
    ST_KILL
  } state_e;

  function automatic logic [1:0] next_bank(logic [1:0] bank);
    return (bank == 2'(ROW_BANKS - 1)) ? '0 : bank + 1'b1;
  endfunction

  state_e                      state_q;

  // BLOCK PARAMETERS
  logic         [  SLOT_W-1:0] slot_q;
  logic         [   ROB_W-1:0] rob_q;
  wz_blk_info_t                info_q;
  logic         [ SB_COLS-1:0] has_data_q;
  logic                        bg2_q;
  logic         [    ZC_W-1:0] zc_q;
  logic         [         2:0] ils_q;
  logic         [    KP_W-1:0] kp_q;
  logic         [     K_W-1:0] k_q;
  logic         [   NCB_W-1:0] ncb_q;
  logic         [  ITER_W-1:0] max_iter_q;
  et_mode_e                    et_mode_q;
  logic         [OFFSET_W-1:0] offset_q;
  logic                        crc_en_q;
  crc_sel_e                    crc_sel_q;
  logic         [         3:0] tz_q;  // trailing zeros of Zc
  logic         [         2:0] odd_idx_q;  // odd factor of Zc, halved
  logic         [MAX_ROWS-1:0] active_q;
  logic         [   ROW_W-1:0] last_row_q;  // highest active row
  logic                        job_abort;

  assign job_abort = slots_i.abort[slot_q];
  assign ld_zc_o   = zc_q;
  assign offset_o  = offset_q;

  // ABORT
  // The abort bit is registered before it stops a running block, so the only
  // abort paths left in a single cycle are the setup skip and the result flag.
  logic                  abort_q;
  logic                  run_phase;  // block owns the datapath and can be killed
  logic                  kill;
  logic [KILL_CNT_W-1:0] kill_cnt_q;
  logic                  kill_done;  // last cycle of the kill state

  assign run_phase = (state_q == ST_LOAD) || (state_q == ST_PASS) || (state_q == ST_ITER) ||
      (state_q == ST_FINISH) || (state_q == ST_RESTORE);
  assign kill_done = (state_q == ST_KILL) && (kill_cnt_q == KILL_CNT_W'(KILL_CYCLES - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q    <= 1'b0;
      kill_cnt_q <= '0;
      dp_flush_o <= 1'b0;
    end else begin
      abort_q <= job_abort;
      // Registered copy of the kill state for the datapath and the front end,
      // so that no decode of state_q crosses into their layouts.
      dp_flush_o <= kill || (state_q == ST_KILL && !kill_done);
      if (state_q == ST_KILL) begin
        kill_cnt_q <= kill_cnt_q + 1'b1;
      end else begin
        kill_cnt_q <= '0;
      end
    end
  end

  // JOB CONTEXT
  // The slot of the offered block is read from a register, so no start port
  // reaches an output port in the same cycle (the engine is a timing box at
  // the top). The answer comes one cycle after the read, and start_i holds
  // still while it is offered, so the block is taken once it has been offered
  // for two cycles. A block waiting behind a busy engine starts without delay.
  logic [SLOT_W-1:0] ctx_slot_q;
  logic [       1:0] offer_age_q;  // cycles the block has been offered, up to 2
  logic              ctx_hit;
  logic              start_fire;

  assign ctx_slot_o = ctx_slot_q;
  assign ctx_hit    = offer_age_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_slot_q  <= '0;
      offer_age_q <= '0;
    end else begin
      ctx_slot_q <= start_i.alloc.tag.slot;
      if (!start_valid_i || start_fire) begin
        offer_age_q <= '0;
      end else if (!offer_age_q[1]) begin
        offer_age_q <= offer_age_q + 1'b1;
      end
    end
  end

  logic [      6:0] sb_cols;  // circular-buffer columns, N / Zc
  logic [ROW_W-1:0] active_top;
  logic [      4:0] sys_cols;  // K / Zc
  logic             skip_block;
  logic [      3:0] zc_tz;

  assign sb_cols = bg2_q ? 7'd50 : 7'd66;
  assign sys_cols = bg2_q ? 5'(BG2_SYS_COLS) : 5'(BG1_SYS_COLS);
  assign skip_block = info_q.flags[BF_DTX] || info_q.flags[BF_ABORTED] || job_abort;

  always_comb begin
    zc_tz = '0;
    for (int bit_idx = ZC_W - 1; bit_idx >= 0; bit_idx--) begin
      if (zc_q[bit_idx]) begin
        zc_tz = 4'(bit_idx);
      end
    end
  end

  always_comb begin
    active_top = '0;
    for (int row = 0; row < MAX_ROWS; row++) begin
      if (active_q[row]) begin
        active_top = ROW_W'(row);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_LOAD) begin
      last_row_q <= active_top;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_valid_i && start_ready_o) begin
      slot_q     <= start_i.alloc.tag.slot;
      rob_q      <= start_i.alloc.rob;
      info_q     <= start_i.info;
      has_data_q <= start_i.has_data;
      bg2_q      <= ctx_i.bg2;
      zc_q       <= ctx_i.zc;
      ils_q      <= ctx_i.ils;
      kp_q       <= ctx_i.kp;
      k_q        <= ctx_i.k;
      ncb_q      <= ctx_i.ncb;
      max_iter_q <= ctx_i.max_iter;
      et_mode_q  <= ctx_i.et_mode;
      offset_q   <= ctx_i.offset;
      crc_en_q   <= ctx_i.crc_en;
      crc_sel_q  <= ctx_i.cb_crc_sel;
    end
    if (state_q == ST_SETUP) begin
      tz_q      <= zc_tz;
      odd_idx_q <= 3'((zc_q >> zc_tz) >> 1);
      for (int unsigned row = 0; row < MAX_ROWS; row++) begin
        if (row < 4) begin
          active_q[row] <= 1'b1;
        end else if (bg2_q) begin
          active_q[row] <= (row < BG2_ROWS) && has_data_q[(row+8)%SB_COLS];
        end else begin
          active_q[row] <= has_data_q[(row+20)%SB_COLS];
        end
      end
    end
  end

  // LOAD SEQUENCE
  // Codeword column t is written while the soft buffer returns the column
  // requested two cycles earlier, so request and write share one counter.
  logic [COL_W-1:0] load_col_q;
  logic             load_last;

  assign load_last = (load_col_q == sb_cols + 7'd1);
  assign rd_valid_o = (state_q == ST_LOAD) && (load_col_q < sb_cols);
  assign rd_col_o = load_col_q;
  assign ld_start_o = (state_q == ST_SETUP);
  assign ld_valid_o = (state_q == ST_LOAD);
  assign ld_col_o = load_col_q;
  assign ld_sb_o = (load_col_q >= COL_W'(2));
  assign kp_o = kp_q;
  assign k_o = k_q;
  assign ncb_o = ncb_q;

  always_ff @(posedge clk_i) begin
    if (state_q == ST_SETUP) begin
      load_col_q <= '0;
    end else if (state_q == ST_LOAD) begin
      load_col_q <= load_col_q + 1'b1;
    end
  end

  // ROW SEQUENCE
  // The reader may run three rows ahead of the writer. A fifth row waits until
  // the writer has issued the oldest one, so the Q buffer, the finished
  // records and the edge tables have four banks, used in turn.
  logic                              pass_q;  // rows of an iteration or of the check pass run
  logic                              check_pass_q;  // parity-only pass after the last iteration
  logic [     ITER_W-1:0]            iter_q;  // iterations completed
  logic                              parity_fail_q;
  logic                              changed_q;
  logic                              converged_q;  // last completed iteration converged
  logic                              aborted_q;

  logic [      ROW_W-1:0]            rd_row_q;
  logic                              rd_active_q;  // edges of rd_row_q are being issued
  logic                              rd_started_q;  // a row was started in this pass
  logic                              rd_end_q;  // no further row in this pass
  logic [     ITER_W-1:0]            rd_iter_q;  // iterations of this pass whose rows all started
  logic [            7:0]            iter_first_q;  // per started row, first row of an iteration
  logic [            7:0]            iter_last_q;  // per started row, last row of an iteration
  logic [  ROW_BANKS-1:0]            bank_snap_q;  // snapshot buffer of the row in each bank
  logic                              row_snap;  // snapshot buffer of the row about to start
  logic [     ITER_W-1:0]            wr_iters_q;  // iterations of this pass fully written
  logic                              par_last_q;  // parity flag of the last checked iteration
  logic [            1:0]            conv_iter_q;  // convergence per snapshot buffer
  logic [EDGE_ADDR_W-1:0]            rd_base_q;
  logic [     EDGE_W-1:0]            rd_deg_q;
  logic [     EDGE_W-1:0]            rd_edge_q;
  logic [            1:0]            rd_bank_q;
  logic [  ROW_BANKS-1:0][ROW_W-1:0] bank_row_q;  // row held by each bank
  logic [            2:0]            rows_started_q;
  logic [            2:0]            rows_done_q;  // row_cnu_i seen
  logic [            2:0]            rows_checked_q;  // row_done_i seen
  logic [            2:0]            rows_issued_q;  // write-back fully issued
  logic [            2:0]            rows_written_q;  // wr_done_i seen

  logic [EDGE_ADDR_W-1:0]            wr_base_q;
  logic [     EDGE_W-1:0]            wr_deg_q;
  logic [     EDGE_W-1:0]            wr_slot_q;
  logic                              wr_active_q;
  logic [            1:0]            wr_bank_q;

  logic [      ROW_W-1:0]            next_row;
  logic                              next_row_valid;
  logic [      ROW_W-1:0]            start_row;
  logic [            6:0]            start_rom_idx;
  logic [            6:0]            wr_rom_idx;
  logic [      ROW_W-1:0]            wr_next_row;  // oldest row not yet written back
  logic                              rd_room;
  logic                              rd_start;
  logic                              wr_start;
  logic                              wr_issue;
  logic [            1:0]            wr_bank;
  logic [            1:0]            rd_bank_next;
  logic [EDGE_ADDR_W-1:0]            wr_base;
  logic [     EDGE_W-1:0]            wr_deg;
  logic [     EDGE_W-1:0]            wr_slot;
  logic                              rd_last_edge;
  logic                              chain;
  logic                              iter_hold;
  logic                              et_crc_run;
  logic                              chk_due;
  logic [     ITER_W-1:0]            chk_done;
  logic                              chk_busy;
  logic                              chk_stop;
  logic                              chk_buf;
  logic                              chk_begin;
  logic                              iter_last_row;
  logic                              iter_conv;
  logic                              start_row_first;
  logic                              pass_done;
  logic                              advance;
  logic                              edge_issue;

  always_comb begin
    next_row = '0;
    next_row_valid = 1'b0;
    for (int row = MAX_ROWS - 1; row >= 0; row--) begin
      if (active_q[row] && (!rd_started_q || ROW_W'(row) > rd_row_q)) begin
        next_row = ROW_W'(row);
        next_row_valid = 1'b1;
      end
    end
  end

  // With ET off the next iteration starts behind the last row of the current
  // one without a drain, since no decision is taken between them.
  assign chain = !check_pass_q && (et_mode_q == ET_OFF || et_mode_q == ET_CRC) &&
      (iter_q + rd_iter_q + 1'b1 < max_iter_q);
  assign row_snap = iter_q[0] ^ rd_iter_q[0] ^ (rd_started_q && !next_row_valid);

  // The first row of iteration i + 2 overwrites the snapshot of iteration i,
  // so it waits until that snapshot has failed its check.
  assign iter_hold = et_crc_run && rd_started_q && !next_row_valid && chain && !chk_stop &&
      (rd_iter_q > chk_done);
  assign start_row = next_row_valid ? next_row : '0;
  assign start_row_first = !rd_started_q || !next_row_valid;
  assign start_rom_idx = bg2_q ? 7'(start_row) + 7'(BG1_ROWS) : 7'(start_row);
  assign rd_bank_next = next_bank(rd_bank_q);
  assign wr_next_row = bank_row_q[next_bank(wr_bank_q)];
  assign wr_rom_idx = bg2_q ? 7'(wr_next_row) + 7'(BG1_ROWS) : 7'(wr_next_row);
  assign rd_room = check_pass_q || (rows_started_q - rows_issued_q < 3'(ROW_BANKS));
  assign rd_last_edge = (rd_edge_q == rd_deg_q - 1'b1);
  assign rd_start = pass_q && !rd_end_q && rd_room && !iter_hold &&
      (!rd_active_q || (edge_issue && rd_last_edge));
  assign edge_issue = rd_active_q && advance;

  // The first write-back slot of a row goes out in the cycle the row is
  // taken, so wr_issue reads the ROM directly when wr_start is high.
  assign wr_start = pass_q && !wr_active_q && !check_pass_q && (rows_issued_q != rows_done_q);
  assign wr_issue = wr_start || wr_active_q;
  assign wr_bank = wr_start ? next_bank(wr_bank_q) : wr_bank_q;
  assign wr_base = wr_start ? ROW_BASE[wr_rom_idx] : wr_base_q;
  assign wr_deg = wr_start ? ROW_DEG[wr_rom_idx] : wr_deg_q;
  assign wr_slot = wr_start ? '0 : wr_slot_q;
  assign pass_done = pass_q && rd_end_q && !rd_active_q && (rows_checked_q == rows_started_q) &&
      (check_pass_q || rows_written_q == rows_started_q) && !chk_busy && !chk_due;

  // EDGE FRONT END
  logic                   rd_cmd;
  logic [      ROW_W-1:0] f3_row;
  logic [            1:0] f3_bank;
  logic                   f3_init;
  logic [     EDGE_W-1:0] f3_edge;
  logic                   f3_first;
  logic                   f3_last;
  logic [      COL_W-1:0] col_f3;
  logic [       ZC_W-1:0] shift_f3;
  logic [EDGE_ADDR_W-1:0] rd_edge_addr;
  logic [EDGE_ADDR_W-1:0] wr_edge_addr;
  logic [       ZC_W-1:0] rel_shift_f3;
  logic                   front_idle;

  assign rd_edge_addr = rd_base_q + EDGE_ADDR_W'(rd_edge_q);
  assign wr_edge_addr = wr_base + EDGE_ADDR_W'(wr_slot);

  wz_ldpc_front u_front (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ils_i     (ils_q),
      .tz_i      (tz_q),
      .odd_idx_i (odd_idx_q),
      .zc_i      (zc_q),
      .check_i   (check_pass_q),
      .flush_i   (dp_flush_o),
      .issue_i   (edge_issue),
      .addr_i    (rd_edge_addr),
      .row_i     (rd_row_q),
      .bank_i    (rd_bank_q),
      .init_i    ((iter_q + rd_iter_q == '0) && !check_pass_q),
      .edge_i    (rd_edge_q),
      .deg_i     (rd_deg_q),
      .advance_o (advance),
      .f3_read_o (rd_cmd),
      .f3_row_o  (f3_row),
      .f3_bank_o (f3_bank),
      .f3_init_o (f3_init),
      .f3_edge_o (f3_edge),
      .f3_first_o(f3_first),
      .f3_last_o (f3_last),
      .f3_col_o  (col_f3),
      .f3_shift_o(shift_f3),
      .wb_valid_i(wb_valid_i),
      .wb_col_i  (wb_col_i),
      .idle_o    (front_idle)
  );

  // READOUT AND RESULT
  logic                      ro_begin;  // main sequence starts the output readout
  logic                      ro_issue;
  logic                      ro_active;
  logic                      sink_check;
  logic                      ro_reading;
  logic           [     4:0] ro_col;
  logic                      ro_last;
  logic           [ZC_W-1:0] dp_zc_q;
  logic                      no_data;
  logic                      any_data_q;
  logic                      syn_ok_q;
  logic                      res_busy;
  logic                      chk_orphan;  // check of a killed block still in the sink
  logic                      release_block;  // result latched, next block may start
  logic                      release_wait;  // result follows the final readout
  logic                      park;  // aborted block leaves its result behind a pending one
  logic                      parked;
  wz_eng_result_t            res_now;

  assign no_data = !any_data_q;
  assign zc_o    = dp_zc_q;

  always_ff @(posedge clk_i) begin
    if (state_q == ST_LOAD && load_last) begin
      dp_zc_q <= zc_q;
    end
  end

  wz_ldpc_term #(
      .RO_DEPTH(RO_DEPTH)
  ) u_term (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slot_abort_i   (slots_i.abort),
      .sys_cols_i     (sys_cols),
      .kp_i           (kp_q),
      .crc_en_i       (crc_en_q),
      .crc_sel_i      (crc_sel_q),
      .rob_i          (rob_q),
      .slot_i         (slot_q),
      .max_iter_i     (max_iter_q),
      .no_data_i      (no_data),
      .et_crc_run_i   (et_crc_run),
      .pass_i         (pass_q),
      .kill_i         (kill),
      .chk_orphan_o   (chk_orphan),
      .iter_i         (iter_q),
      .wr_iters_i     (wr_iters_q),
      .conv_iter_i    (conv_iter_q),
      .chk_begin_o    (chk_begin),
      .chk_due_o      (chk_due),
      .chk_busy_o     (chk_busy),
      .chk_stop_o     (chk_stop),
      .chk_done_o     (chk_done),
      .chk_buf_o      (chk_buf),
      .ro_begin_i     (ro_begin),
      .ro_issue_o     (ro_issue),
      .ro_active_o    (ro_active),
      .ro_check_o     (sink_check),
      .ro_reading_o   (ro_reading),
      .ro_col_o       (ro_col),
      .ro_last_o      (ro_last),
      .ro_emit_o      (ro_emit_o),
      .ro_crc_o       (ro_crc_o),
      .ro_count_i     (dp_zc_q),
      .crc_sel_o      (crc_sel_o),
      .ro_count_o     (ro_count_o),
      .ro_kp_o        (ro_kp_o),
      .ro_fill_lo_o   (ro_fill_lo_o),
      .rob_o          (rob_o),
      .ro_pop_i       (ro_pop_i),
      .ro_push_i      (ro_push_i),
      .ro_done_i      (ro_done_i),
      .ro_crc_zero_i  (ro_crc_zero_i),
      .ro_all_zero_i  (ro_all_zero_i),
      .release_block_i(release_block),
      .release_wait_i (release_wait),
      .park_i         (park),
      .parked_o       (parked),
      .res_now_i      (res_now),
      .converged_i    (converged_q),
      .res_busy_o     (res_busy),
      .res_o          (res_o),
      .res_valid_o    (res_valid_o),
      .res_ready_i    (res_ready_i),
      .blk_done_o     (blk_done_o)
  );

  // COLUMN ROTATION
  logic [EDGE_W-1:0] wr_edge;
  logic [ COL_W-1:0] wr_col;
  logic [  ZC_W-1:0] ro_shift;
  logic [  ZC_W-1:0] snap_shift;
  logic              rs_issue;
  logic [   COL_W:0] rs_addr;
  logic              rs_done;
  logic              rs_buf_q;

  wz_ldpc_rot u_rot (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .zc_i          (zc_q),
      .dp_zc_i       (dp_zc_q),
      .ld_valid_i    (ld_valid_o),
      .ld_col_i      (load_col_q),
      .rd_valid_i    (rd_cmd),
      .rd_bank_i     (f3_bank),
      .rd_edge_i     (f3_edge),
      .rd_col_i      (col_f3),
      .rd_shift_i    (shift_f3),
      .rd_rel_shift_o(rel_shift_f3),
      .wr_issue_i    (wr_issue),
      .wr_bank_i     (wr_bank),
      .wr_addr_i     (wr_edge_addr),
      .wr_snap_i     (bank_snap_q[wr_bank]),
      .wr_edge_o     (wr_edge),
      .wr_col_o      (wr_col),
      .ro_col_i      (ro_col),
      .ro_buf_i      (chk_buf),
      .ro_shift_o    (ro_shift),
      .snap_shift_o  (snap_shift),
      .rs_run_i      (state_q == ST_RESTORE),
      .rs_buf_i      (rs_buf_q),
      .rs_cols_i     (COL_W'(sb_cols) + COL_W'(2)),
      .rs_issue_o    (rs_issue),
      .rs_addr_o     (rs_addr),
      .rs_done_o     (rs_done)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_buf_q <= 1'b0;
    end else if (state_q != ST_RESTORE) begin
      rs_buf_q <= chk_buf;
    end
  end

  // DATAPATH COMMANDS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dp_rd_valid_o   <= 1'b0;
      dp_rd_readout_o <= 1'b0;
      snap_rd_valid_o <= 1'b0;
      snap_rs_valid_o <= 1'b0;
      dp_rd_first_o   <= 1'b0;
      dp_rd_last_o    <= 1'b0;
      dp_wr_valid_o   <= 1'b0;
      dp_wr_first_o   <= 1'b0;
      dp_wr_last_o    <= 1'b0;
    end else begin
      dp_rd_valid_o   <= rd_cmd || (ro_issue && !sink_check);
      dp_rd_readout_o <= ro_issue && !sink_check;
      snap_rd_valid_o <= ro_issue && sink_check;
      snap_rs_valid_o <= rs_issue;
      dp_rd_first_o   <= rd_cmd && f3_first;
      dp_rd_last_o    <= rd_cmd ? f3_last : ro_last;
      dp_wr_valid_o   <= wr_issue;
      dp_wr_first_o   <= (wr_slot == '0);
      dp_wr_last_o    <= (wr_slot == wr_deg - 1'b1);
    end
  end

  always_ff @(posedge clk_i) begin
    dp_rd_row_o   <= f3_row;
    dp_rd_bank_o  <= f3_bank;
    dp_rd_edge_o  <= f3_edge;
    dp_rd_init_o  <= f3_init;
    dp_rd_check_o <= check_pass_q;
    if (rd_cmd) begin
      dp_rd_col_o   <= col_f3;
      dp_rd_shift_o <= rel_shift_f3;
    end else begin
      dp_rd_col_o   <= COL_W'(ro_col);
      dp_rd_shift_o <= ro_shift;
    end
    dp_wr_col_o <= wr_col;
    dp_wr_edge_o <= wr_edge;
    dp_wr_bank_o <= wr_bank;
    dp_wr_snap_o <= bank_snap_q[wr_bank];
    snap_rd_addr_o <= {chk_buf, COL_W'(ro_col)};
    snap_rd_shift_o <= snap_shift;
    snap_rd_last_o <= ro_last;
    snap_rs_addr_o <= rs_addr;
  end

  // CRC CHECKS
  // The check of an iteration reads its snapshot while later iterations run.
  assign et_crc_run = (et_mode_q == ET_CRC) && crc_en_q && !no_data && !check_pass_q;
  assign iter_last_row = !check_pass_q && iter_last_q[rows_written_q];
  assign iter_conv = !par_last_q && !(wr_changed_i || (changed_q && !iter_first_q[rows_written_q]));

  // READER AND WRITER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_row_q       <= '0;
      rd_active_q    <= 1'b0;
      rd_started_q   <= 1'b0;
      rd_end_q       <= 1'b0;
      rd_iter_q      <= '0;
      iter_first_q   <= '0;
      iter_last_q    <= '0;
      bank_snap_q    <= '0;
      wr_iters_q     <= '0;
      par_last_q     <= 1'b0;
      conv_iter_q    <= '0;
      rd_base_q      <= '0;
      rd_deg_q       <= '0;
      rd_edge_q      <= '0;
      rd_bank_q      <= '0;
      bank_row_q     <= '0;
      rows_started_q <= '0;
      rows_done_q    <= '0;
      rows_checked_q <= '0;
      rows_issued_q  <= '0;
      rows_written_q <= '0;
      wr_base_q      <= '0;
      wr_deg_q       <= '0;
      wr_slot_q      <= '0;
      wr_active_q    <= 1'b0;
      wr_bank_q      <= '0;
    end else if (!pass_q || kill) begin
      // Both sides restart on bank 0 at every pass. A kill drops the row being
      // issued and the write-back in progress.
      rd_active_q    <= 1'b0;
      wr_active_q    <= 1'b0;
      rd_started_q   <= 1'b0;
      rd_end_q       <= 1'b0;
      rd_iter_q      <= '0;
      rd_bank_q      <= 2'(ROW_BANKS - 1);
      wr_bank_q      <= 2'(ROW_BANKS - 1);
      rows_started_q <= '0;
      rows_done_q    <= '0;
      rows_checked_q <= '0;
      rows_issued_q  <= '0;
      rows_written_q <= '0;
      wr_iters_q     <= '0;
    end else begin
      if (edge_issue) begin
        rd_edge_q <= rd_edge_q + 1'b1;
        if (rd_last_edge) begin
          rd_active_q <= 1'b0;
        end
      end
      if (rd_start) begin
        if (rd_started_q && !next_row_valid) begin
          rd_iter_q <= rd_iter_q + 1'b1;
        end
        if (chk_stop || !(next_row_valid || chain)) begin
          rd_end_q <= 1'b1;
        end else begin
          iter_first_q[rows_started_q] <= start_row_first;
          iter_last_q[rows_started_q]  <= (start_row == last_row_q);
          bank_snap_q[rd_bank_next]    <= row_snap;
          rd_row_q                     <= start_row;
          rd_started_q                 <= 1'b1;
          rd_active_q                  <= 1'b1;
          rd_base_q                    <= ROW_BASE[start_rom_idx];
          rd_deg_q                     <= ROW_DEG[start_rom_idx];
          rd_edge_q                    <= '0;
          rd_bank_q                    <= rd_bank_next;
          bank_row_q[rd_bank_next]     <= start_row;
          rows_started_q               <= rows_started_q + 1'b1;
        end
      end

      if (row_cnu_i) begin
        rows_done_q <= rows_done_q + 1'b1;
      end
      if (row_done_i) begin
        rows_checked_q <= rows_checked_q + 1'b1;
        if (iter_last_q[rows_checked_q]) begin
          par_last_q <= row_parity_i || (parity_fail_q && !iter_first_q[rows_checked_q]);
        end
      end
      if (wr_done_i) begin
        rows_written_q <= rows_written_q + 1'b1;
        if (iter_last_row) begin
          wr_iters_q <= wr_iters_q + 1'b1;
          conv_iter_q[iter_q[0]^wr_iters_q[0]] <= iter_conv;
        end
      end

      if (wr_start) begin
        wr_bank_q <= wr_bank;
        wr_base_q <= wr_base;
        wr_deg_q  <= wr_deg;
      end
      if (wr_issue) begin
        wr_slot_q <= wr_slot + 1'b1;
        if (wr_slot == wr_deg - 1'b1) begin
          wr_active_q   <= 1'b0;
          rows_issued_q <= rows_issued_q + 1'b1;
        end else begin
          wr_active_q <= 1'b1;
        end
      end
    end
  end

  // RESULT
  logic decoded;

  assign decoded = !skip_block && !aborted_q;

  always_comb begin
    res_now            = '0;
    res_now.rob        = rob_q;
    res_now.info       = info_q;
    res_now.iterations = iter_q;
    res_now.decoded    = decoded;
    // An abort seen after the last row boundary still clears the result, so it sets the flag too.
    if (aborted_q || job_abort) begin
      res_now.info.flags[BF_ABORTED] = 1'b1;
    end
    if (decoded) begin
      res_now.syn_ok  = syn_ok_q && !no_data;
      res_now.no_data = no_data;
    end
  end

  // MAIN SEQUENCE
  logic converged_now;
  logic run_q;  // keeps start_ready_o low in reset
  logic [ITER_W-1:0] iter_next;
  logic iter_stop;

  assign converged_now = !parity_fail_q && !changed_q;
  assign iter_next     = iter_q + rd_iter_q;
  assign iter_stop     = (et_mode_q == ET_SYNDROME && converged_now) || iter_next == max_iter_q;
  assign start_ready_o = run_q && ctx_hit && (state_q == ST_IDLE || release_wait);
  assign start_fire    = start_valid_i && start_ready_o;
  assign ro_begin      = (state_q == ST_RO_START) && !res_busy && !chk_orphan;
  assign release_wait  = ro_begin;
  assign release_block = release_wait || (state_q == ST_RESULT && !res_busy);
  assign park          = (state_q == ST_RESULT) && res_busy && aborted_q && !parked;

  // A decoded block still waiting to start its final readout is killed as
  // well. It would be reported not decoded anyway, and it no longer holds the
  // engine behind an earlier readout.
  assign kill          = abort_q && (run_phase || (state_q == ST_RO_START && !ro_begin));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      run_q         <= 1'b0;
      pass_q        <= 1'b0;
      check_pass_q  <= 1'b0;
      iter_q        <= '0;
      parity_fail_q <= 1'b0;
      changed_q     <= 1'b0;
      converged_q   <= 1'b0;
      ro_start_o    <= 1'b0;
      any_data_q    <= 1'b0;
      syn_ok_q      <= 1'b0;
      aborted_q     <= 1'b0;
      load_done_o   <= 1'b0;
    end else begin
      run_q       <= 1'b1;
      ro_start_o  <= ro_begin || chk_begin;
      load_done_o <= 1'b0;
      if (ld_nonzero_i) begin
        any_data_q <= 1'b1;
      end
      // Flags restart with the first row of every iteration, so a chained pass
      // leaves those of its last iteration.
      if (row_done_i) begin
        parity_fail_q <= row_parity_i || (parity_fail_q && !iter_first_q[rows_checked_q]);
      end
      if (wr_done_i) begin
        changed_q <= wr_changed_i || (changed_q && !iter_first_q[rows_written_q]);
      end

      unique case (state_q)
        ST_IDLE: begin
        end

        ST_SETUP: begin
          if (skip_block) begin
            load_done_o <= 1'b1;
            aborted_q   <= job_abort;
            state_q     <= ST_RESULT;
          end else begin
            state_q <= ST_LOAD;
          end
        end

        // The first pass starts two columns before the load ends. Its first
        // read reaches the posterior three cycles after the last load write.
        ST_LOAD: begin
          if (load_col_q == COL_W'(sb_cols) - COL_W'(2)) begin
            pass_q <= 1'b1;
          end
          if (load_last) begin
            load_done_o <= 1'b1;
            pass_q      <= 1'b1;
            state_q     <= ST_PASS;
          end
        end

        ST_PASS: begin
          if (pass_done) begin
            pass_q <= 1'b0;
            if (!check_pass_q) begin
              iter_q      <= iter_next;
              converged_q <= converged_now;
            end
            if (chk_stop) begin
              // The block ends with the iteration whose check passed.
              iter_q      <= iter_q + chk_done + 1'b1;
              converged_q <= conv_iter_q[chk_buf];
              state_q     <= ST_RESTORE;
            end else if (check_pass_q) begin
              syn_ok_q <= !parity_fail_q;
              state_q  <= ST_RO_START;
            end else if (iter_stop && converged_now) begin
              syn_ok_q <= 1'b1;
              state_q  <= ST_RO_START;
            end else if (iter_stop) begin
              state_q <= ST_FINISH;
            end else begin
              state_q <= ST_ITER;
            end
          end
        end

        // One cycle without a pass restarts the reader and the writer.
        ST_ITER: begin
          parity_fail_q <= 1'b0;
          changed_q     <= 1'b0;
          pass_q        <= 1'b1;
          state_q       <= ST_PASS;
        end

        ST_FINISH: begin
          if (converged_q) begin
            syn_ok_q <= 1'b1;
            state_q  <= ST_RO_START;
          end else begin
            check_pass_q  <= 1'b1;
            parity_fail_q <= 1'b0;
            pass_q        <= 1'b1;
            state_q       <= ST_PASS;
          end
        end

        ST_RESTORE: begin
          if (rs_done) begin
            state_q <= ST_FINISH;
          end
        end

        // The final readout hands the block to the result stage as it starts.
        // The next load trails the readout by two columns and never passes it,
        // because a readout with an empty FIFO is never held by credits.
        ST_RO_START: begin
          if (ro_begin) begin
            state_q <= ST_IDLE;
          end
        end

        // An aborted block need not wait for the final readout of the block
        // before it, so its result is parked and the engine takes the next one.
        ST_RESULT: begin
          if (release_block || park) begin
            state_q <= ST_IDLE;
          end
        end

        ST_KILL: begin
          if (kill_done) begin
            state_q <= ST_RESULT;
          end
        end

        // verilator coverage_off
        // Coverage: default arm of a case over every state, unreachable from reset
        default: state_q <= ST_IDLE;
        // verilator coverage_on
      endcase

      // Kill in any phase that uses the datapath. A kill during the load ends
      // it with its done pulse, so the dispatch sees exactly one per block.
      if (kill) begin
        state_q     <= ST_KILL;
        pass_q      <= 1'b0;
        aborted_q   <= 1'b1;
        load_done_o <= (state_q == ST_LOAD);
      end

      // A start can be taken in the cycle the final readout releases a block.
      if (start_fire) begin
        state_q       <= ST_SETUP;
        iter_q        <= '0;
        check_pass_q  <= 1'b0;
        parity_fail_q <= 1'b0;
        changed_q     <= 1'b0;
        converged_q   <= 1'b0;
        any_data_q    <= 1'b0;
        syn_ok_q      <= 1'b0;
        aborted_q     <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // ABORT BOUND
  // Cycles since the abort of a block that still holds the datapath. Every
  // path between two blocks passes a state outside stop_phase.
  logic       stop_phase;
  logic [5:0] stop_wait_q;

  assign stop_phase = run_phase || (state_q == ST_SETUP) || (state_q == ST_KILL) ||
      (state_q == ST_RO_START);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_wait_q <= '0;
    end else if (!stop_phase) begin
      stop_wait_q <= '0;
    end else if ((job_abort || stop_wait_q != '0) && stop_wait_q != '1) begin
      stop_wait_q <= stop_wait_q + 1'b1;
    end
  end

  // RING OCCUPANCY
  // Rows started and not yet checked or written back, counted wide because
  // the 3-bit ring pointers would hide an overrun of the row flag rings.
  localparam int unsigned RING = $bits(iter_first_q);

  logic       row_begin;
  logic [4:0] ring_unchecked_q;
  logic [4:0] ring_unwritten_q;

  assign row_begin = rd_start && !(chk_stop || !(next_row_valid || chain));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_unchecked_q <= '0;
      ring_unwritten_q <= '0;
    end else if (!pass_q) begin
      ring_unchecked_q <= '0;
      ring_unwritten_q <= '0;
    end else begin
      ring_unchecked_q <= ring_unchecked_q + 5'(row_begin) - 5'(row_done_i);
      ring_unwritten_q <= ring_unwritten_q + 5'(row_begin && !check_pass_q) - 5'(wr_done_i);
    end
  end

  // ASSERTIONS
  initial begin
    assert (RO_DEPTH >= BG1_SYS_COLS)
    else $fatal(1, "wz_ldpc_ctl: readout FIFO must hold every systematic column");
  end

  assert property (@(posedge clk_i) !rst_ni |-> !start_ready_o && !res_valid_o && !rd_valid_o)
  else $error("wz_ldpc_ctl: handshake active in reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != ST_IDLE |->
                   iter_q <= max_iter_q)
  else $error("wz_ldpc_ctl: iteration bound exceeded");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_active_q |->
                   rd_edge_addr < EDGE_ADDR_W'(NUM_EDGES) && rd_deg_q != '0)
  else $error("wz_ldpc_ctl: edge address out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_issue |->
                   wr_edge_addr < EDGE_ADDR_W'(NUM_EDGES) && wr_edge < wr_deg)
  else $error("wz_ldpc_ctl: write-back edge out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_q && !check_pass_q |->
                   rows_started_q - rows_issued_q <= 3'(ROW_BANKS))
  else $error("wz_ldpc_ctl: more rows in flight than banks");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pass_q && state_q != ST_KILL |->
                   front_idle && !wr_active_q && !rd_active_q)
  else $error("wz_ldpc_ctl: write-back still pending outside a pass");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_cmd && !check_pass_q |->
                   !(wr_issue && wr_col == col_f3))
  else $error("wz_ldpc_ctl: column read while its write-back is issued");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o |-> rd_col_o < COL_W'(SB_COLS))
  else $error("wz_ldpc_ctl: soft-buffer column out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_valid_o && ro_active && !sink_check |->
                   ro_issue && load_col_q < COL_W'(ro_col))
  else $error("wz_ldpc_ctl: load overtakes the readout");
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == ST_LOAD && load_last |->
                   !ro_reading)
  else $error("wz_ldpc_ctl: datapath lifting size changed under a readout");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_cmd && ro_issue && !sink_check))
  else $error("wz_ldpc_ctl: row read and readout in the same cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ro_start_o |-> ro_active && ro_col == '0)
  else $error("wz_ldpc_ctl: readout start without a readout at its first column");
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_begin |-> et_mode_q == ET_CRC)
  else $error("wz_ldpc_ctl: CRC check started outside ET CRC");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_done_i && iter_last_row && et_crc_run |->
                   chk_done + 1'b1 >= wr_iters_q)
  else $error("wz_ldpc_ctl: snapshot overwritten before its check");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rs_issue |-> !pass_q && !ro_active)
  else $error("wz_ldpc_ctl: restore during a pass or a readout");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_active_q |-> active_q[rd_row_q])
  else $error("wz_ldpc_ctl: inactive row scheduled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(ring_unchecked_q) <= RING && 32'(ring_unwritten_q) <= RING)
  else $error("wz_ldpc_ctl: more rows in flight than row flag entries");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_q |->
                   !(row_done_i && ring_unchecked_q == '0) && !(wr_done_i && ring_unwritten_q == '0))
  else $error("wz_ldpc_ctl: row finished that was never started");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(stop_wait_q) <= STOP_BOUND)
  else $error("wz_ldpc_ctl: aborted block still running after the stop bound");
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == ST_KILL |->
                   !wr_issue && !edge_issue && !rd_valid_o && !ld_valid_o && !rs_issue && !chk_begin)
  else $error("wz_ldpc_ctl: read, write-back or restore issued after a kill");
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == ST_KILL && kill_cnt_q != '0 |->
                   !dp_wr_valid_o && !(dp_rd_valid_o && !dp_rd_readout_o) && !snap_rs_valid_o)
  else $error("wz_ldpc_ctl: datapath command of a killed block");
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill |-> !start_fire && !release_block)
  else $error("wz_ldpc_ctl: kill outside a running block");
  assert property (@(posedge clk_i) disable iff (!rst_ni) dp_flush_o == (state_q == ST_KILL))
  else $error("wz_ldpc_ctl: flush out of step with the kill state");
`endif

endmodule
