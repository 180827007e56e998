// Rate recovery: row deinterleaving and saturating accumulation into the soft buffer.
module wz_rr
  import wz_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT
) (
    input logic clk_i,
    // Assertions also use the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only the assertions read the slot state.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wz_slot_state_t              slots_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [SLOT_W-1:0] ctx_slot_o,
    input  wz_rr_ctx_t                  ctx_i,

    input  wz_beat_t beat_i,
    input  logic     beat_valid_i,
    output logic     beat_ready_o,

    // The reorder entry and buffer index are used by dispatch only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wz_blk_alloc_t blk_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          blk_valid_i,
    output logic          blk_ready_o,

    output logic                     sb_rd_valid_o,
    output wz_sb_addr_t              sb_rd_addr_o,
    input  logic        [BANK_W-1:0] sb_rd_data_i,
    output logic                     sb_wr_valid_o,
    output wz_sb_addr_t              sb_wr_addr_o,
    output logic        [BANK_W-1:0] sb_wr_data_o,

    output wz_blk_info_t done_o,
    output logic         done_valid_o,
    input  logic         done_ready_i
);

  localparam int unsigned QUEUE_DEPTH = 64;
  localparam int unsigned QCNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned RUN_W = $clog2(BANK_LANES + 1);
  localparam int unsigned PUSH_W = $clog2(BEAT_LLRS + 1);
  localparam int unsigned ROW_IDX_W = $clog2(ROW_STREAMS);
  localparam int unsigned SPREAD_W = 7;  // beat lane index before the row stride wraps
  localparam int unsigned WINDOW = QUEUE_DEPTH;  // furthest row distance that is checked
  localparam int unsigned DIST_W = $clog2(WINDOW + 1);
  localparam int unsigned ELEM_W = 8;  // popped-element counters, compared modulo 256
  localparam int unsigned ALLOW_W = ELEM_W + 2;
  localparam logic signed [ELEM_W-1:0] REACH_MAX = ELEM_W'(WINDOW + 1);

  typedef enum logic [2:0] {
    StIdle,
    StSetup,
    StStart,
    StStream,
    StDrain,
    StDone
  } state_e;

  // Row index of a stream position, for the small sums seen here (below 24).
  // verilator coverage_off
  // Coverage: every arm ends in return, which Verilator 5.052 never counts as hit
  function automatic logic [ROW_IDX_W-1:0] row_wrap(input logic [4:0] value,
                                                    input logic [QM_W-1:0] qm);
    unique case (qm)
      4'd2: return ROW_IDX_W'(value[0]);
      4'd4: return ROW_IDX_W'(value[1:0]);
      4'd6: begin
        if (value >= 5'd18) return ROW_IDX_W'(value - 5'd18);
        else if (value >= 5'd12) return ROW_IDX_W'(value - 5'd12);
        else if (value >= 5'd6) return ROW_IDX_W'(value - 5'd6);
        else return ROW_IDX_W'(value);
      end
      4'd8: return value[ROW_IDX_W-1:0];
      default: return '0;
    endcase
  endfunction
  // verilator coverage_on

  // BLOCK CONTROL
  state_e state_q;
  state_e state_d;
  wz_blk_tag_t tag_q;
  logic blk_ready_q;
  wz_blk_info_t info_q;
  wz_rr_ctx_t job;
  logic e_sel;

  logic [ZC_W-1:0] zc_q;
  logic [QM_W-1:0] qm_q;
  logic [NCB_W-1:0] ncb_q;
  logic [NCB_W-1:0] fill_start_q;
  logic [NCB_W-1:0] fill_end_q;
  logic [COL_W-1:0] fill_end_col_q;
  logic [NCB_W-1:0] kept_q;  // buffer length Ncb - F
  logic [NCB_W-1:0] fill_len_q;
  logic repeat_q;  // E above Ncb - F with several rows
  logic [QCNT_W-1:0] room_limit_q;
  logic [ROW_STREAMS-1:0][COL_W-1:0] start_col_q;
  logic [ROW_STREAMS-1:0][ZC_W-1:0] start_lane_q;
  logic [ROW_STREAMS-1:0][NCB_W-1:0] start_pos;

  wz_beat_t beat;  // skid entry, else the port
  logic beat_valid;
  logic beat_fire;
  logic blk_fire;
  logic drained;

  // The context of the block's job is read in the cycle the block is taken
  // and arrives in StSetup, the only state that uses it.
  assign ctx_slot_o = blk_i.tag.slot;
  assign job = ctx_i;
  assign e_sel = (tag_q.blk >= job.n_e0);
  assign blk_fire = blk_valid_i && blk_ready_o;
  assign blk_ready_o = blk_ready_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:   if (blk_fire) state_d = StSetup;
      StSetup:  state_d = StStart;
      StStart:  state_d = StStream;
      StStream: if (beat_fire && beat.last) state_d = StDrain;
      StDrain:  if (drained) state_d = StDone;
      StDone:   if (done_ready_i) state_d = StIdle;
      default:  state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      blk_ready_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      blk_ready_q <= (state_d == StIdle) && !blk_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (blk_fire) begin
      tag_q <= blk_i.tag;
    end
    if (beat_fire && beat.last) begin
      info_q <= beat.info;
    end
  end

  // JOB PARAMETERS
  always_ff @(posedge clk_i) begin
    if (state_q == StSetup) begin
      logic [  E_W-1:0] e_len;
      logic [NCB_W-1:0] kept;
      e_len = e_sel ? job.e1 : job.e0;
      kept  = job.ncb - NCB_W'(job.f);
      zc_q           <= job.zc;
      qm_q           <= job.qm;
      ncb_q          <= job.ncb;
      fill_start_q   <= NCB_W'(job.kp) - NCB_W'({job.zc, 1'b0});
      fill_end_q     <= NCB_W'(job.k) - NCB_W'({job.zc, 1'b0});
      fill_end_col_q <= job.bg2 ? COL_W'(BG2_SYS_COLS - 2) : COL_W'(BG1_SYS_COLS - 2);
      kept_q         <= kept;
      fill_len_q     <= NCB_W'(job.f);
      repeat_q       <= (job.qm != QM_W'(1)) && (e_len > E_W'(kept));
      unique case (job.qm)
        4'd2: room_limit_q <= QCNT_W'(QUEUE_DEPTH - 8);
        4'd4: room_limit_q <= QCNT_W'(QUEUE_DEPTH - 4);
        4'd6: room_limit_q <= QCNT_W'(QUEUE_DEPTH - 3);
        4'd8: room_limit_q <= QCNT_W'(QUEUE_DEPTH - 2);
        default: room_limit_q <= QCNT_W'(QUEUE_DEPTH - BEAT_LLRS);
      endcase
      for (int unsigned row = 0; row < ROW_STREAMS; row++) begin
        if (QM_W'(row) < job.qm) begin
          start_col_q[row]  <= job.row_start[e_sel][row].col - COL_W'(2);
          start_lane_q[row] <= job.row_start[e_sel][row].lane;
        end else begin
          start_col_q[row]  <= '0;
          start_lane_q[row] <= '0;
        end
      end
    end
  end

  for (genvar row = 0; row < ROW_STREAMS; row++) begin : g_start_pos
    assign start_pos[row] = NCB_W'(start_col_q[row] * zc_q) + NCB_W'(start_lane_q[row]);
  end

  // DISTRIBUTION
  // Beat lane k carries stream position phase + k, which belongs to row
  // (phase + k) mod Qm. Each row takes its lanes in order, Qm lanes apart.
  logic [ROW_IDX_W-1:0] phase_q;
  logic dist_valid_q;
  logic [ROW_STREAMS-1:0][BEAT_LLRS-1:0][LLR_W-1:0] dist_data_q;
  logic [ROW_STREAMS-1:0][PUSH_W-1:0] dist_count_q;
  logic [BEAT_LLRS-1:0][LLR_W-1:0] beat_llr;
  logic [ROW_STREAMS-1:0][QCNT_W-1:0] row_count;
  logic [ROW_STREAMS-1:0] row_pop;
  logic [RUN_W-1:0] pop_count;
  logic room;

  // INPUT SKID
  // The port ready comes from a flop, so the queue counts and the row pick
  // stay off the output path. A beat that arrives while the rows are full
  // waits in the skid register and is spread from there.
  wz_beat_t skid_q;
  logic skid_valid_q;
  logic skid_valid_d;
  logic port_ready_q;
  logic port_fire;

  assign port_fire = beat_valid_i && port_ready_q;
  assign beat = skid_valid_q ? skid_q : beat_i;
  assign beat_valid = skid_valid_q || port_fire;
  assign skid_valid_d = skid_valid_q ? !beat_fire : port_fire && !beat_fire;
  assign beat_ready_o = port_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      port_ready_q <= 1'b0;
    end else begin
      skid_valid_q <= skid_valid_d;
      port_ready_q <= !skid_valid_d && (state_d == StStream);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!skid_valid_q) begin
      skid_q <= beat_i;
    end
  end

  assign beat_llr = beat.data;

  // A beat is taken only while every row has room for its share of one
  // more beat, counting the beat being spread and the word leaving now.
  always_comb begin
    room = 1'b1;
    for (int unsigned row = 0; row < ROW_STREAMS; row++) begin
      logic [QCNT_W-1:0] pending;
      pending = row_count[row] + (dist_valid_q ? QCNT_W'(dist_count_q[row]) : '0) -
                (row_pop[row] ? QCNT_W'(pop_count) : '0);
      if (pending > room_limit_q) begin
        room = 1'b0;
      end
    end
  end

  assign beat_fire = beat_valid && (state_q == StStream) && room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= '0;
      dist_valid_q <= 1'b0;
      dist_count_q <= '0;
    end else begin
      dist_valid_q <= beat_fire && (beat.count != '0);
      if (state_q == StStart) begin
        phase_q <= '0;
      end else if (beat_fire) begin
        phase_q <= row_wrap(5'(phase_q) + beat.count, qm_q);
      end
      for (int unsigned row = 0; row < ROW_STREAMS; row++) begin
        logic [ROW_IDX_W-1:0] offset;
        logic [PUSH_W-1:0] taken;
        offset = (ROW_IDX_W'(row) >= phase_q) ? ROW_IDX_W'(row) - phase_q :
                 ROW_IDX_W'(row) + ROW_IDX_W'(qm_q) - phase_q;
        taken = '0;
        for (int unsigned slot = 0; slot < BEAT_LLRS; slot++) begin
          logic [SPREAD_W-1:0] lane;
          lane = SPREAD_W'(offset) + SPREAD_W'(slot) * SPREAD_W'(qm_q);
          if (QM_W'(row) < qm_q && lane < SPREAD_W'(beat.count)) begin
            taken = taken + 1'b1;
          end
        end
        dist_count_q[row] <= taken;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < ROW_STREAMS; row++) begin
      logic [ROW_IDX_W-1:0] offset;
      offset = (ROW_IDX_W'(row) >= phase_q) ? ROW_IDX_W'(row) - phase_q :
               ROW_IDX_W'(row) + ROW_IDX_W'(qm_q) - phase_q;
      for (int unsigned slot = 0; slot < BEAT_LLRS; slot++) begin
        logic [SPREAD_W-1:0] lane;
        lane = SPREAD_W'(offset) + SPREAD_W'(slot) * SPREAD_W'(qm_q);
        dist_data_q[row][slot] <= (lane < SPREAD_W'(BEAT_LLRS)) ? beat_llr[lane[3:0]] : '0;
      end
    end
  end

  // ROW START POINTS
  logic row_load;
  logic [ROW_STREAMS-1:0][NCB_W-1:0] load_pos;
  logic [ROW_STREAMS-1:0][COL_W-1:0] load_col;
  logic [ROW_STREAMS-1:0][ZC_W-1:0] load_lane;

  assign row_load = (state_q == StStart);

  // A start point inside the filler moves to the first position after it.
  always_comb begin
    for (int unsigned row = 0; row < ROW_STREAMS; row++) begin
      load_pos[row]  = start_pos[row];
      load_col[row]  = start_col_q[row];
      load_lane[row] = start_lane_q[row];
      if (start_pos[row] >= fill_start_q && start_pos[row] < fill_end_q) begin
        load_pos[row]  = fill_end_q;
        load_col[row]  = fill_end_col_q;
        load_lane[row] = '0;
      end
    end
  end

  // REPETITION ORDER
  // Row y reaches every position d(x, y) = (o_x - o_y) mod L elements after
  // row x, and d depends only on the signed difference x - y. Pairs closer
  // than the window are checked, so row y pops element t only after row x
  // popped t - d(x, y).
  logic [ROW_STREAMS-1:0][NCB_W-1:0] kept_index_q;  // row start among the kept positions
  logic [ROW_STREAMS-1:0][NCB_W-1:0] ahead_q;  // d(k, 0), L on a tie
  logic [ROW_STREAMS-1:0][NCB_W-1:0] behind_q;  // d(0, k)
  logic [ROW_STREAMS-1:0][DIST_W-1:0] ahead_dist_q;
  logic [ROW_STREAMS-1:0][DIST_W-1:0] behind_dist_q;
  logic [ROW_STREAMS-1:0] ahead_check_q;
  logic [ROW_STREAMS-1:0] behind_check_q;
  logic [ROW_STREAMS-1:0][ELEM_W-1:0] popped_q;
  logic [ROW_STREAMS-1:0][RUN_W-1:0] allow_q;
  logic [ROW_STREAMS-1:0][RUN_W-1:0] allow;
  logic [1:0] order_step_q;
  logic order_ready_q;

  // The distances are settled in the two cycles after StStart, while the
  // first beats arrive. With repetition the allowance stays zero until then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_step_q  <= '0;
      order_ready_q <= 1'b0;
    end else begin
      order_step_q <= {order_step_q[0], state_q == StStart};
      if (state_q == StStart) begin
        order_ready_q <= 1'b0;
      end else if (order_step_q[1]) begin
        order_ready_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StStart) begin
      for (int unsigned row = 0; row < ROW_STREAMS; row++) begin
        kept_index_q[row] <= (load_pos[row] >= fill_end_q) ? load_pos[row] - fill_len_q :
                             load_pos[row];
      end
    end
    if (order_step_q[0]) begin
      for (int unsigned k = 0; k < ROW_STREAMS; k++) begin
        logic [NCB_W-1:0] forward;
        logic [NCB_W-1:0] backward;
        forward  = kept_index_q[k] - kept_index_q[0];
        backward = kept_index_q[0] - kept_index_q[k];
        ahead_q[k]  <= (kept_index_q[k] > kept_index_q[0]) ? forward : forward + kept_q;
        behind_q[k] <= (kept_index_q[0] >= kept_index_q[k]) ? backward : backward + kept_q;
      end
    end
    if (order_step_q[1]) begin
      for (int unsigned k = 0; k < ROW_STREAMS; k++) begin
        ahead_dist_q[k]   <= DIST_W'(ahead_q[k]);
        behind_dist_q[k]  <= DIST_W'(behind_q[k]);
        ahead_check_q[k]  <= repeat_q && ahead_q[k] <= NCB_W'(WINDOW);
        behind_check_q[k] <= repeat_q && behind_q[k] <= NCB_W'(WINDOW);
      end
    end
  end

  // Each candidate is clamped to 0 .. 32 before a three-level minimum, to
  // keep the path from the counters to the allowance short. On a tie the
  // lower row goes first, as in the stream, so the higher row is a whole lap
  // ahead of it.
  if (ROW_STREAMS != 8) begin : g_tree_check
    $error("wz_rr: the allowance minimum is built for eight rows");
  end

  always_comb begin
    for (int unsigned y = 0; y < ROW_STREAMS; y++) begin
      logic [  ROW_STREAMS-1:0][RUN_W-1:0] bound;
      logic [ROW_STREAMS/2-1:0][RUN_W-1:0] level1;
      logic [ROW_STREAMS/4-1:0][RUN_W-1:0] level2;
      for (int unsigned x = 0; x < ROW_STREAMS; x++) begin
        logic check;
        logic [DIST_W-1:0] distance;
        logic signed [ELEM_W-1:0] lead;
        logic signed [ALLOW_W-1:0] room_left;
        if (x > y) begin
          check = ahead_check_q[x-y];
          distance = ahead_dist_q[x-y];
        end else if (x < y) begin
          check = behind_check_q[y-x];
          distance = behind_dist_q[y-x];
        end else begin
          check = 1'b0;
          distance = '0;
        end
        lead = popped_q[x] - popped_q[y];
        room_left = ALLOW_W'(lead) + $signed(ALLOW_W'(distance));
        if (!check || QM_W'(x) >= qm_q || QM_W'(y) >= qm_q) begin
          bound[x] = RUN_W'(BANK_LANES);
        end else if (room_left < 0) begin
          bound[x] = '0;
        end else if (room_left > ALLOW_W'(BANK_LANES)) begin
          bound[x] = RUN_W'(BANK_LANES);
        end else begin
          bound[x] = RUN_W'(room_left);
        end
      end
      for (int unsigned i = 0; i < ROW_STREAMS / 2; i++) begin
        level1[i] = (bound[2*i] < bound[2*i+1]) ? bound[2*i] : bound[2*i+1];
      end
      for (int unsigned i = 0; i < ROW_STREAMS / 4; i++) begin
        level2[i] = (level1[2*i] < level1[2*i+1]) ? level1[2*i] : level1[2*i+1];
      end
      allow[y] = (level2[0] < level2[1]) ? level2[0] : level2[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_q <= '0;
      allow_q  <= '0;
    end else begin
      for (int unsigned row = 0; row < ROW_STREAMS; row++) begin
        if (state_q == StStart) begin
          popped_q[row] <= '0;
        end else if (row_pop[row]) begin
          popped_q[row] <= popped_q[row] + ELEM_W'(pop_count);
        end
      end
      if (!repeat_q) begin
        allow_q <= {ROW_STREAMS{RUN_W'(BANK_LANES)}};
      end else if (order_ready_q && state_q inside {StStream, StDrain}) begin
        allow_q <= allow;
      end else begin
        allow_q <= '0;
      end
    end
  end

  // ROW STREAMS AND WORD SELECTION
  logic flush;
  logic rows_active;
  logic [BANK_LANES-1:0][LLR_W-1:0] word_llr;
  logic [BANK_LANES-1:0] word_mask;
  wz_sb_addr_t word_addr;

  assign flush = (state_q == StDrain) && !dist_valid_q;
  assign rows_active = state_q inside {StStream, StDrain};

  wz_rr_rows #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_rows (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (row_load),
      .start_pos_i   (load_pos),
      .start_col_i   (load_col),
      .start_lane_i  (load_lane),
      .zc_i          (zc_q),
      .ncb_i         (ncb_q),
      .fill_start_i  (fill_start_q),
      .fill_end_i    (fill_end_q),
      .fill_end_col_i(fill_end_col_q),
      .push_i        (dist_valid_q),
      .push_data_i   (dist_data_q),
      .push_count_i  (dist_count_q),
      .active_i      (rows_active),
      .flush_i       (flush),
      .allow_i       (allow_q),
      .count_o       (row_count),
      .pop_o         (row_pop),
      .pop_count_o   (pop_count),
      .word_addr_o   (word_addr),
      .word_llr_o    (word_llr),
      .word_mask_o   (word_mask)
  );

  // READ-ADD-WRITE
  logic rmw_busy;

  wz_rr_rmw u_rmw (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (row_pop != '0),
      .in_addr_i    (word_addr),
      .in_llr_i     (word_llr),
      .in_mask_i    (word_mask),
      .sb_rd_valid_o(sb_rd_valid_o),
      .sb_rd_addr_o (sb_rd_addr_o),
      .sb_rd_data_i (sb_rd_data_i),
      .sb_wr_valid_o(sb_wr_valid_o),
      .sb_wr_addr_o (sb_wr_addr_o),
      .sb_wr_data_o (sb_wr_data_o),
      .busy_o       (rmw_busy)
  );

  // COMPLETION
  always_comb begin
    drained = !dist_valid_q && !rmw_busy && (row_pop == '0);
    for (int unsigned row = 0; row < ROW_STREAMS; row++) begin
      if (row_count[row] != '0) begin
        drained = 1'b0;
      end
    end
  end

  assign done_o = info_q;
  assign done_valid_o = (state_q == StDone);

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator coverage_off
  // Coverage: first-beat tracking that only feeds the assertions below
  logic first_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_expected_q <= 1'b0;
    end else if (state_q == StStart) begin
      first_expected_q <= 1'b1;
    end else if (beat_fire) begin
      first_expected_q <= 1'b0;
    end
  end
  // verilator coverage_on

  assert property (@(posedge clk_i) disable iff (!rst_ni) port_fire |-> state_q == StStream && !skid_valid_q)
  else $error("wz_rr: beat taken at the port outside its block");
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_fire |-> beat.tag == tag_q)
  else $error("wz_rr: beat tag differs from the assigned block");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_fire |-> beat.first == first_expected_q)
  else $error("wz_rr: first flag out of place");
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_fire |-> beat.count <= 5'(BEAT_LLRS))
  else $error("wz_rr: beat count above 16");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StSetup |-> slots_i.busy[tag_q.slot] && slots_i.accepted[tag_q.slot] &&
                   slots_i.lap[tag_q.slot] == tag_q.idx[SLOT_W])
  else $error("wz_rr: block of a job that is not in the job table");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StStream |-> zc_q <= ZC_W'(CFG.lanes) && zc_q != '0)
  else $error("wz_rr: lifting size outside the lane count");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ))
  else $error("wz_rr: done dropped or changed while stalled");
  // The allowance of a row uses its own counter of the previous cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni) (row_pop & $past(row_pop)) == '0)
  else $error("wz_rr: row served in two consecutive cycles");
  // Pairs further apart than the window rely on this bound without a check.
  for (genvar y = 0; y < ROW_STREAMS; y++) begin : g_window
    for (genvar x = 0; x < ROW_STREAMS; x++) begin : g_other
      if (x != y) begin : g_pair
        logic signed [ELEM_W-1:0] reach;
        assign reach = popped_q[y] + ELEM_W'(pop_count) - popped_q[x];
        assert property (@(posedge clk_i) disable iff (!rst_ni)
                         row_pop[y] && repeat_q && QM_W'(x) < qm_q |->
                         reach <= REACH_MAX)
        else $error("wz_rr: row %0d ran past the reorder window of row %0d", y, x);
      end
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) blk_fire |-> state_q == StIdle)
  else $error("wz_rr: block accepted while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_o |-> !sb_wr_valid_o && !sb_rd_valid_o)
  else $error("wz_rr: done before the last write");
`endif

endmodule
