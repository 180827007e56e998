// Rate matching of downlink code blocks and the write of each job's coded bits.
module wz_rm
  import wz_pkg::*;
  import wz_rm_pkg::*;
#(
    parameter wz_cfg_t CFG       = WZ_CFG_DEFAULT,
    parameter type     axi_req_t = wz_pkg::axi_sys_req_t,
    parameter type     axi_rsp_t = wz_pkg::axi_sys_rsp_t,
    parameter type     ctx_t     = wz_pkg::wz_dl_rm_ctx_t
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Encoded blocks and end markers from wz_enc
    input  wz_dl_cw_t cw_i,
    input  logic      cw_valid_i,
    output logic      cw_ready_o,

    // Codeword buffer read port and release
    output logic                 cw_rd_valid_o,
    output logic                 cw_rd_buf_o,
    output logic [    COL_W-1:0] cw_rd_col_o,
    // verilator lint_off UNUSEDSIGNAL
    // Lanes above CFG.lanes are never used.
    input  logic [MAX_LANES-1:0] cw_rd_data_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                 cw_free_valid_o,
    output logic                 cw_free_buf_o,

    // Job context
    output logic [DL_SLOT_W-1:0] ctx_slot_o,
    input  ctx_t                 ctx_i,

    // Coded-bit writes
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // Job finished
    output wz_dl_done_t done_o,
    output logic        done_valid_o,
    input  logic        done_ready_i
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned ROWS = ROW_STREAMS;
  localparam int unsigned ROW_IDX_W = $clog2(ROWS);
  localparam int unsigned DIV_W = 16;
  localparam int unsigned QPOS_W = $clog2(QUEUE_BITS);
  localparam int unsigned DIV_QBITS_W = $clog2(DIV_W + 1);
  localparam int unsigned E_QBITS_W = $clog2(E_W + 1);
  localparam int unsigned MERGE_DEPTH = 4;

  typedef enum logic [1:0] {
    S_IDLE,
    S_CTX,
    S_DIV
  } state_e;

  typedef struct packed {
    wz_dl_blk_tag_t tag;
    logic           end_marker;
    dl_end_e        cause;
    logic [E_W-1:0] e;
  } merge_entry_t;

  state_e    state_q;
  logic      run_q;

  // INTAKE
  wz_dl_cw_t next_q;
  logic      next_valid_q;
  logic      next_take;
  logic      cw_fire;

  assign cw_ready_o = run_q && !next_valid_q;
  assign cw_fire    = cw_valid_i && cw_ready_o;
  assign ctx_slot_o = next_q.tag.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      next_valid_q <= 1'b0;
      next_q       <= '0;
    end else begin
      run_q <= 1'b1;
      if (cw_fire) begin
        next_valid_q <= 1'b1;
        next_q       <= cw_i;
      end else if (next_take) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  // JOB GEOMETRY
  // K' and Ncb are divided by Zc and E0 and E1 by Qm once per job, so no row
  // ever divides.
  // verilator lint_off UNUSEDSIGNAL
  // K and G are not needed here, K is Kb Zc and the job length is the sum of E.
  ctx_t             ctx_q;
  // verilator lint_on UNUSEDSIGNAL
  logic             div_start;
  logic             div_wait_q;
  logic             fill_div_busy;
  logic             fill_div_done;
  logic             ncb_div_busy;
  logic             ncb_div_done;
  logic             e0_div_busy;
  logic             e0_div_done;
  logic             e1_div_busy;
  logic             e1_div_done;
  // verilator lint_off UNUSEDSIGNAL
  // Quotients stay below 128 because the dividend is at most 66 Zc.
  logic [DIV_W-1:0] fill_quot;
  logic [DIV_W-1:0] ncb_quot;
  // E is a multiple of Qm, so only the assertions read the remainders.
  logic [ QM_W-1:0] e0_rem;
  logic [ QM_W-1:0] e1_rem;
  // verilator lint_on UNUSEDSIGNAL
  logic [ ZC_W-1:0] fill_rem;
  logic [ ZC_W-1:0] ncb_rem;
  logic [  E_W-1:0] e0_quot;
  logic [  E_W-1:0] e1_quot;
  logic [COL_W-1:0] fill_col_q;
  logic [   ZC_W:0] fill_end_q;
  logic [COL_W-1:0] ncb_col_q;
  logic [   ZC_W:0] ncb_end_q;
  logic [COL_W-1:0] k_col_q;
  logic [ QM_W-1:0] qm_q;

  assign div_start = (state_q == S_DIV) && !div_wait_q;

  wz_seg_div #(
      .DIVIDEND_W(DIV_W),
      .DIVISOR_W (ZC_W)
  ) u_fill_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (div_start),
      .dividend_i (DIV_W'(ctx_q.kp)),
      .divisor_i  (ctx_q.zc),
      .qbits_i    (DIV_QBITS_W'(COL_W)),
      .busy_o     (fill_div_busy),
      .done_o     (fill_div_done),
      .quotient_o (fill_quot),
      .remainder_o(fill_rem)
  );

  wz_seg_div #(
      .DIVIDEND_W(DIV_W),
      .DIVISOR_W (ZC_W)
  ) u_ncb_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (div_start),
      .dividend_i (DIV_W'(ctx_q.ncb)),
      .divisor_i  (ctx_q.zc),
      .qbits_i    (DIV_QBITS_W'(COL_W)),
      .busy_o     (ncb_div_busy),
      .done_o     (ncb_div_done),
      .quotient_o (ncb_quot),
      .remainder_o(ncb_rem)
  );

  wz_seg_div #(
      .DIVIDEND_W(E_W),
      .DIVISOR_W (QM_W)
  ) u_e0_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (div_start),
      .dividend_i (ctx_q.e0),
      .divisor_i  (ctx_q.qm),
      .qbits_i    (E_QBITS_W'(E_W)),
      .busy_o     (e0_div_busy),
      .done_o     (e0_div_done),
      .quotient_o (e0_quot),
      .remainder_o(e0_rem)
  );

  wz_seg_div #(
      .DIVIDEND_W(E_W),
      .DIVISOR_W (QM_W)
  ) u_e1_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (div_start),
      .dividend_i (ctx_q.e1),
      .divisor_i  (ctx_q.qm),
      .qbits_i    (E_QBITS_W'(E_W)),
      .busy_o     (e1_div_busy),
      .done_o     (e1_div_done),
      .quotient_o (e1_quot),
      .remainder_o(e1_rem)
  );

  // BLOCK DISPATCH
  // Blocks of an open job go straight to the rows and the merge queue. A new
  // job waits until the previous one has left the rows and the merge, then
  // reads its context and divides.
  logic         job_open_q;
  logic         rows_ready;
  logic         drained;
  logic         next_e_sel;
  logic         merge_push;
  logic         merge_room;
  logic         row_load_go;
  merge_entry_t merge_in;

  assign next_e_sel = (next_q.tag.blk >= ctx_q.n_e0);

  always_comb begin
    next_take   = 1'b0;
    merge_push  = 1'b0;
    row_load_go = 1'b0;
    if (state_q == S_IDLE && next_valid_q && merge_room) begin
      if (next_q.end_marker) begin
        next_take  = 1'b1;
        merge_push = 1'b1;
      end else if (job_open_q && rows_ready) begin
        next_take   = 1'b1;
        merge_push  = 1'b1;
        row_load_go = 1'b1;
      end
    end
  end

  always_comb begin
    merge_in.tag        = next_q.tag;
    merge_in.end_marker = next_q.end_marker;
    merge_in.cause      = next_q.cause;
    merge_in.e          = next_e_sel ? ctx_q.e1 : ctx_q.e0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= S_IDLE;
      ctx_q      <= '0;
      div_wait_q <= 1'b0;
      fill_col_q <= '0;
      fill_end_q <= '0;
      ncb_col_q  <= '0;
      ncb_end_q  <= '0;
      k_col_q    <= '0;
      qm_q       <= '0;
      job_open_q <= 1'b0;
    end else begin
      unique case (state_q)
        S_IDLE: begin
          if (next_take && (next_q.end_marker || next_q.tag.last)) begin
            job_open_q <= 1'b0;
          end
          if (next_valid_q && !next_q.end_marker && !job_open_q && drained) begin
            state_q <= S_CTX;
          end
        end

        // The slot has been driven since the hand-over was taken.
        S_CTX: begin
          ctx_q   <= ctx_i;
          k_col_q <= ctx_i.bg2 ? COL_W'(BG2_SYS_COLS) : COL_W'(BG1_SYS_COLS);
          qm_q    <= ctx_i.qm;
          state_q <= S_DIV;
        end

        // Last column before the filler, last column of the buffer, E / Qm
        S_DIV: begin
          div_wait_q <= 1'b1;
          if (fill_div_done) begin
            if (fill_rem == '0) begin
              fill_col_q <= COL_W'(fill_quot) - 1'b1;
              fill_end_q <= {1'b0, ctx_q.zc};
            end else begin
              fill_col_q <= COL_W'(fill_quot);
              fill_end_q <= {1'b0, fill_rem};
            end
            if (ncb_rem == '0) begin
              ncb_col_q <= COL_W'(ncb_quot) + COL_W'(1);
              ncb_end_q <= {1'b0, ctx_q.zc};
            end else begin
              ncb_col_q <= COL_W'(ncb_quot) + COL_W'(2);
              ncb_end_q <= {1'b0, ncb_rem};
            end
          end
          if (e0_div_done) begin
            div_wait_q <= 1'b0;
            job_open_q <= 1'b1;
            state_q    <= S_IDLE;
          end
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // ROW STREAMS
  logic [      ROWS-1:0]                 row_active;
  logic [      ROWS-1:0]                 row_load;
  logic [      ROWS-1:0]                 row_pending;
  logic [      ROWS-1:0][     COL_W-1:0] row_col;
  logic [      ROWS-1:0][      ZC_W-1:0] row_lane;
  logic [      ROWS-1:0][   CHUNK_W-1:0] row_count;
  logic [      ROWS-1:0]                 row_buf;
  logic [      ROWS-1:0]                 row_want;
  logic [      ROWS-1:0]                 row_finish;
  logic [      ROWS-1:0]                 row_grant;
  logic [      ROWS-1:0]                 row_push;
  logic [      ROWS-1:0]                 row_pop;
  logic [      ROWS-1:0][ OUT_CNT_W-1:0] row_need;
  logic [      ROWS-1:0][QUEUE_BITS-1:0] row_queue;
  logic [      ROWS-1:0][    QCNT_W-1:0] row_fill;
  logic [      ROWS-1:0]                 row_idle;
  logic                                  rows_clear;
  logic [CHUNK_BITS-1:0]                 push_data_q;
  logic [   CHUNK_W-1:0]                 push_count_q;
  logic [ ROW_IDX_W-1:0]                 push_row_q;
  logic                                  push_valid_q;
  logic                                  fire;

  assign rows_clear = (state_q == S_CTX);
  assign rows_ready = !(|(row_pending & row_active));

  // Bits per row of each E value
  logic [E_W-1:0] e0_row_q;
  logic [E_W-1:0] e1_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e0_row_q <= '0;
      e1_row_q <= '0;
    end else begin
      if (e0_div_done) e0_row_q <= e0_quot;
      if (e1_div_done) e1_row_q <= e1_quot;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    assign row_active[r] = (QM_W'(r) < qm_q);
    assign row_load[r]   = row_load_go && row_active[r];
    assign row_push[r]   = push_valid_q && (push_row_q == ROW_IDX_W'(r));
    assign row_pop[r]    = fire && row_active[r];

    wz_rm_row u_row (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .zc_i        (ctx_q.zc),
        .fill_col_i  (fill_col_q),
        .fill_end_i  (fill_end_q),
        .ncb_col_i   (ncb_col_q),
        .ncb_end_i   (ncb_end_q),
        .k_col_i     (k_col_q),
        .clear_i     (rows_clear),
        .load_i      (row_load[r]),
        .start_col_i (ctx_q.row_start[next_e_sel][r].col),
        .start_lane_i(ctx_q.row_start[next_e_sel][r].lane),
        .budget_i    (next_e_sel ? e1_row_q : e0_row_q),
        .buf_i       (next_q.buf_idx),
        .pending_o   (row_pending[r]),
        .rd_col_o    (row_col[r]),
        .rd_lane_o   (row_lane[r]),
        .rd_count_o  (row_count[r]),
        .rd_buf_o    (row_buf[r]),
        .want_o      (row_want[r]),
        .finish_o    (row_finish[r]),
        .grant_i     (row_grant[r]),
        .push_i      (row_push[r]),
        .push_data_i (push_data_q),
        .push_count_i(push_count_q),
        .pop_i       (row_pop[r]),
        .pop_count_i (row_need[r]),
        .queue_o     (row_queue[r]),
        .count_o     (row_fill[r]),
        .idle_o      (row_idle[r])
    );
  end


  // READ SCHEDULE
  // One column read per cycle goes to the next row that wants one, round robin.
  logic [     ROWS-1:0] eligible;
  logic [ROW_IDX_W-1:0] last_row_q;
  logic [ROW_IDX_W-1:0] pick_row;
  logic                 pick_valid;

  assign eligible = row_active & row_want;

  always_comb begin
    pick_row   = '0;
    pick_valid = 1'b0;
    for (int unsigned k = ROWS; k >= 1; k--) begin
      logic [ROW_IDX_W-1:0] cand;
      cand = last_row_q + ROW_IDX_W'(k);
      if (eligible[cand]) begin
        pick_row   = cand;
        pick_valid = 1'b1;
      end
    end
  end

  always_comb begin
    row_grant = '0;
    row_grant[pick_row] = pick_valid;
  end

  // Read request, then CW_RD_LAT cycles to the data
  typedef struct packed {
    logic                 valid;
    logic                 buf_idx;
    logic [ROW_IDX_W-1:0] row;
    logic [ZC_W-1:0]      lane;
    logic [CHUNK_W-1:0]   count;
  } rd_tag_t;

  rd_tag_t [CW_RD_LAT:0] rd_pipe_q;
  logic    [COL_W-1:0]   rd_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pipe_q  <= '0;
      rd_col_q   <= '0;
      last_row_q <= ROW_IDX_W'(ROWS - 1);
    end else begin
      rd_pipe_q[0].valid   <= pick_valid;
      rd_pipe_q[0].buf_idx <= row_buf[pick_row];
      rd_pipe_q[0].row     <= pick_row;
      rd_pipe_q[0].lane    <= row_lane[pick_row];
      rd_pipe_q[0].count   <= row_count[pick_row];
      rd_col_q             <= row_col[pick_row];
      for (int unsigned s = 1; s <= CW_RD_LAT; s++) begin
        rd_pipe_q[s] <= rd_pipe_q[s-1];
      end
      if (pick_valid) last_row_q <= pick_row;
    end
  end

  assign cw_rd_valid_o = rd_pipe_q[0].valid;
  assign cw_rd_col_o   = rd_col_q;
  assign cw_rd_buf_o   = rd_pipe_q[0].buf_idx;

  // CHUNK EXTRACTION
  logic [CHUNK_BITS-1:0] chunk;

  assign chunk = CHUNK_BITS'(cw_rd_data_i[LANES-1:0] >> rd_pipe_q[CW_RD_LAT].lane);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_valid_q <= 1'b0;
      push_data_q  <= '0;
      push_count_q <= '0;
      push_row_q   <= '0;
    end else begin
      push_valid_q <= rd_pipe_q[CW_RD_LAT].valid;
      push_data_q  <= chunk;
      push_count_q <= rd_pipe_q[CW_RD_LAT].count;
      push_row_q   <= rd_pipe_q[CW_RD_LAT].row;
    end
  end

  // BUFFER RELEASE
  // A buffer is freed once every row has fetched its last chunk from it and
  // no read of it is still in the pipeline.
  localparam int unsigned DONE_ROWS_W = $clog2(ROWS + 1);

  logic [CW_BUFS-1:0][DONE_ROWS_W-1:0] rows_done_q;
  logic [CW_BUFS-1:0]                  buf_in_pipe;
  logic [CW_BUFS-1:0]                  buf_release;
  logic                                free_valid_q;
  logic                                free_buf_q;
  logic                                pipe_busy;

  always_comb begin
    buf_in_pipe = '0;
    pipe_busy   = push_valid_q;
    for (int unsigned s = 0; s <= CW_RD_LAT; s++) begin
      if (rd_pipe_q[s].valid) buf_in_pipe[rd_pipe_q[s].buf_idx] = 1'b1;
      pipe_busy = pipe_busy || rd_pipe_q[s].valid;
    end
    for (int unsigned b = 0; b < CW_BUFS; b++) begin
      buf_release[b] = (rows_done_q[b] != '0) && (rows_done_q[b] == DONE_ROWS_W'(qm_q)) &&
                       !buf_in_pipe[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_done_q  <= '0;
      free_valid_q <= 1'b0;
      free_buf_q   <= 1'b0;
    end else begin
      free_valid_q <= 1'b0;
      if (buf_release[0]) begin
        free_valid_q   <= 1'b1;
        free_buf_q     <= 1'b0;
        rows_done_q[0] <= '0;
      end else if (buf_release[1]) begin
        free_valid_q   <= 1'b1;
        free_buf_q     <= 1'b1;
        rows_done_q[1] <= '0;
      end
      if (pick_valid && row_finish[pick_row]) begin
        rows_done_q[row_buf[pick_row]] <= rows_done_q[row_buf[pick_row]] + 1'b1;
      end
    end
  end

  assign cw_free_valid_o = free_valid_q;
  assign cw_free_buf_o   = free_buf_q;

  // OUTPUT MERGE
  // Output bit j comes from row (phase + j) mod Qm. Only Qm 6 leaves a phase
  // other than 0 after a full word, so 6 is the only modulus needing a table.
  localparam int unsigned PHASE_W = 3;

  function automatic logic [ROW_IDX_W-1:0] row_of(input logic [QM_W-1:0] qm, input int unsigned x);
    unique case (qm)
      QM_W'(2): return ROW_IDX_W'(x % 2);
      QM_W'(4): return ROW_IDX_W'(x % 4);
      QM_W'(6): return ROW_IDX_W'(x % 6);
      QM_W'(8): return ROW_IDX_W'(x % 8);
      default:  return '0;
    endcase
  endfunction

  function automatic logic [QPOS_W-1:0] elem_of(input logic [QM_W-1:0] qm, input int unsigned x);
    unique case (qm)
      QM_W'(2): return QPOS_W'(x / 2);
      QM_W'(4): return QPOS_W'(x / 4);
      QM_W'(6): return QPOS_W'(x / 6);
      QM_W'(8): return QPOS_W'(x / 8);
      default:  return QPOS_W'(x);
    endcase
  endfunction

  logic [  PHASE_W-1:0]                phase_q;
  logic [OUT_CNT_W-1:0]                out_count;
  logic [ OUT_BITS-1:0][ROW_IDX_W-1:0] bit_row;
  logic [ OUT_BITS-1:0][   QPOS_W-1:0] bit_offset;
  logic [ OUT_BITS-1:0]                out_word;
  logic                                rows_ready_to_merge;
  logic [      E_W-1:0]                out_left_q;  // bits of the merging block still to go
  logic                                last_fire;

  assign out_count = (out_left_q >= E_W'(OUT_BITS)) ? OUT_CNT_W'(OUT_BITS) : OUT_CNT_W'(out_left_q);

  // The loop bounds are constants, so x / 6 and x % 6 are tables, not dividers.
  always_comb begin
    row_need = '0;
    for (int unsigned j = 0; j < OUT_BITS; j++) begin
      logic [ROW_IDX_W-1:0] row;
      logic [QPOS_W-1:0] elem;
      row  = '0;
      elem = '0;
      for (int unsigned p = 0; p < 2 ** PHASE_W; p++) begin
        if (phase_q == PHASE_W'(p)) begin
          row  = row_of(qm_q, p + j);
          elem = elem_of(qm_q, p + j) - ((row < ROW_IDX_W'(p)) ? QPOS_W'(1) : '0);
        end
      end
      bit_row[j]    = row;
      bit_offset[j] = elem;
      if (OUT_CNT_W'(j) < out_count) begin
        row_need[row] = row_need[row] + 1'b1;
      end
    end
  end

  always_comb begin
    rows_ready_to_merge = 1'b1;
    for (int unsigned r = 0; r < ROWS; r++) begin
      if (row_active[r] && row_fill[r] < QCNT_W'(row_need[r])) rows_ready_to_merge = 1'b0;
    end
    for (int unsigned j = 0; j < OUT_BITS; j++) begin
      out_word[j] = (OUT_CNT_W'(j) < out_count) && row_queue[bit_row[j]][bit_offset[j]];
    end
  end

  // MERGE QUEUE
  // Blocks and end markers wait here in job order. A block is merged once it
  // reaches the head, while the rows may already fetch the next one.
  merge_entry_t                             merge_head;
  logic                                     merge_head_valid;
  logic                                     merge_pop;
  logic                                     merge_active_q;
  logic         [            DL_SLOT_W-1:0] merge_slot_q;
  logic                                     merge_last_q;  // last block of its job
  logic         [$clog2(MERGE_DEPTH+1)-1:0] merge_count;

  wz_fifo #(
      .data_t(merge_entry_t),
      .DEPTH (MERGE_DEPTH)
  ) u_merge_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (merge_in),
      .in_valid_i (merge_push),
      .in_ready_o (merge_room),
      .out_data_o (merge_head),
      .out_valid_o(merge_head_valid),
      .out_ready_i(merge_pop),
      .count_o    (merge_count)
  );

  logic item_ready;
  logic item_taken;
  logic item_valid_q;
  logic end_item;
  logic merge_start;

  assign end_item    = !merge_active_q && merge_head_valid && merge_head.end_marker &&
                       (!item_valid_q || item_taken);
  assign merge_start = !merge_active_q && merge_head_valid && !merge_head.end_marker;
  assign merge_pop = end_item || merge_start;
  assign drained     = (merge_count == '0) && !merge_active_q && (&row_idle) && !pipe_busy &&
                       (rows_done_q == '0) && !free_valid_q;

  assign fire = merge_active_q && rows_ready_to_merge && (!item_valid_q || item_taken);
  assign last_fire = fire && (out_left_q <= E_W'(OUT_BITS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_active_q <= 1'b0;
      merge_slot_q   <= '0;
      merge_last_q   <= 1'b0;
      phase_q        <= '0;
      out_left_q     <= '0;
    end else if (merge_start) begin
      merge_active_q <= 1'b1;
      merge_slot_q   <= merge_head.tag.slot;
      merge_last_q   <= merge_head.tag.last;
      phase_q        <= '0;
      out_left_q     <= merge_head.e;
    end else if (fire) begin
      out_left_q <= out_left_q - E_W'(out_count);
      if (last_fire) merge_active_q <= 1'b0;
      if (qm_q == QM_W'(6)) begin
        phase_q <= (phase_q >= PHASE_W'(2)) ? phase_q - PHASE_W'(2) : phase_q + PHASE_W'(4);
      end
    end
  end

  // ITEM STREAM
  rm_item_t            item_q;
  logic                job_first_q;  // no item of the job sent yet
  logic     [CB_W-1:0] blocks_q;  // blocks of the job merged so far

  assign item_taken = item_valid_q && item_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q <= 1'b0;
      item_q       <= '0;
      job_first_q  <= 1'b1;
      blocks_q     <= '0;
    end else begin
      if (item_taken) item_valid_q <= 1'b0;

      if (fire || end_item) begin
        item_valid_q  <= 1'b1;
        item_q.data   <= out_word;
        item_q.count  <= fire ? out_count : '0;
        item_q.first  <= job_first_q;
        item_q.last   <= end_item || (last_fire && merge_last_q);
        item_q.addr   <= ctx_q.out_addr;
        item_q.slot   <= end_item ? merge_head.tag.slot : merge_slot_q;
        item_q.blocks <= end_item ? blocks_q : blocks_q + 1'b1;
        item_q.cause  <= end_item ? merge_head.cause : DL_END_NONE;
        job_first_q   <= 1'b0;
      end

      if (last_fire) begin
        blocks_q <= merge_last_q ? '0 : blocks_q + 1'b1;
        if (merge_last_q) job_first_q <= 1'b1;
      end else if (end_item) begin
        blocks_q    <= '0;
        job_first_q <= 1'b1;
      end
    end
  end

  wz_rm_wr #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_wr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .item_i      (item_q),
      .item_valid_i(item_valid_q),
      .item_ready_o(item_ready),
      .axi_req_o   (axi_req_o),
      .axi_rsp_i   (axi_rsp_i),
      .done_o      (done_o),
      .done_valid_o(done_valid_o),
      .done_ready_i(done_ready_i)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) !rst_ni |-> !cw_ready_o && !cw_rd_valid_o && !done_valid_o)
  else $error("wz_rm: handshake active in reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cw_valid_i && !cw_ready_o |=>
                   cw_valid_i && $stable(
      cw_i
  ))
  else $error("wz_rm: codeword hand-over dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o && !done_ready_i |=>
                   done_valid_o && $stable(
      done_o
  ))
  else $error("wz_rm: done report changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_load_go |->
                   qm_q inside {QM_W'(1), QM_W'(2), QM_W'(4), QM_W'(6), QM_W'(8)} &&
                   ctx_q.zc != '0 && ZC_W'(ctx_q.zc) <= ZC_W'(LANES) && merge_in.e != '0)
  else $error("wz_rm: modulation order, lifting size or E out of range");

  // Blocks of a job arrive in order from block 0, and a job ends with its
  // last block or an end marker.
  logic                 in_job_q;
  logic [DL_SLOT_W-1:0] prev_slot_q;
  logic [     CB_W-1:0] prev_blk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_job_q    <= 1'b0;
      prev_slot_q <= '0;
      prev_blk_q  <= '0;
    end else if (next_take) begin
      in_job_q    <= !next_q.end_marker && !next_q.tag.last;
      prev_slot_q <= next_q.tag.slot;
      prev_blk_q  <= next_q.tag.blk;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) next_take && in_job_q |->
                   next_q.tag.slot == prev_slot_q && next_q.tag.blk == prev_blk_q + 1'b1)
  else $error("wz_rm: block out of order within its job");
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_take && !in_job_q |->
                   next_q.tag.blk == '0 || next_q.end_marker)
  else $error("wz_rm: job does not start at block 0");
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == S_CTX |-> drained &&
                   !merge_active_q)
  else $error("wz_rm: new job set up while the previous one is in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_push |-> merge_room)
  else $error("wz_rm: merge queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cw_free_valid_o |->
                   !buf_in_pipe[cw_free_buf_o])
  else $error("wz_rm: buffer freed with a read in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cw_rd_valid_o |-> cw_rd_col_o >= COL_W'(2)
                   && cw_rd_col_o < COL_W'(CW_COLS))
  else $error("wz_rm: read outside the transmitted columns");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cw_rd_valid_o |->
                   cw_rd_col_o < k_col_q || cw_rd_col_o > fill_col_q)
  else $error("wz_rm: read of a filler-only column");
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_start |-> !fill_div_busy &&
                   !ncb_div_busy && !e0_div_busy && !e1_div_busy)
  else $error("wz_rm: divider started while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_div_done == ncb_div_done &&
                   e0_div_done == e1_div_done)
  else $error("wz_rm: dividers out of step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) e0_div_done |-> e0_rem == '0 &&
                   e1_rem == '0)
  else $error("wz_rm: E not a multiple of Qm");
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_valid_q && !item_ready |=>
                   item_valid_q && $stable(
      item_q
  ))
  else $error("wz_rm: item changed while stalled");
`endif

endmodule
