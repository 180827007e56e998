// Block sequencing in job order, soft-buffer allocation and the soft-buffer ports.
module wz_dispatch
  import wz_pkg::*;
#(
    parameter  wz_cfg_t     CFG     = WZ_CFG_DEFAULT,
    localparam int unsigned ENGINES = CFG.engines,
    localparam int unsigned LANES   = CFG.lanes
) (
    input logic clk_i,
    // Assertions also use the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only the sequencing vectors of the slot state are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wz_slot_state_t              slots_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [SLOT_W-1:0] ctx_slot_o,
    input  wz_disp_ctx_t                ctx_i,

    output wz_blk_alloc_t rob_alloc_o,
    output logic          rob_alloc_valid_o,
    input  logic          rob_release_i,

    output wz_blk_alloc_t rr_blk_o,
    output logic          rr_blk_valid_o,
    input  logic          rr_blk_ready_i,

    input  logic                     rr_sb_rd_valid_i,
    input  wz_sb_addr_t              rr_sb_rd_addr_i,
    output logic        [BANK_W-1:0] rr_sb_rd_data_o,
    input  logic                     rr_sb_wr_valid_i,
    input  wz_sb_addr_t              rr_sb_wr_addr_i,
    input  logic        [BANK_W-1:0] rr_sb_wr_data_i,

    input  wz_blk_info_t rr_done_i,
    input  logic         rr_done_valid_i,
    output logic         rr_done_ready_o,

    output wz_blk_alloc_t pf_req_o,
    output logic          pf_req_valid_o,
    input  logic          pf_req_ready_i,

    input logic                      pf_wr_valid_i,
    input wz_sb_gaddr_t              pf_wr_addr_i,
    input logic         [BANK_W-1:0] pf_wr_data_i,

    input  wz_pf_done_t pf_done_i,
    input  logic        pf_done_valid_i,
    output logic        pf_done_ready_o,

    output wz_blk_ready_t wb_req_o,
    output logic          wb_req_valid_o,
    input  logic          wb_req_ready_i,

    input  logic                         wb_rd_valid_i,
    input  wz_sb_gaddr_t                 wb_rd_addr_i,
    output logic                         wb_rd_ready_o,
    output logic         [   BANK_W-1:0] wb_rd_data_o,
    output logic                         wb_rd_data_valid_o,
    input  logic         [BUF_IDX_W-1:0] wb_rd_done_i,
    input  logic                         wb_rd_done_valid_i,

    output wz_blk_ready_t [ENGINES-1:0]                  eng_start_o,
    output logic          [ENGINES-1:0]                  eng_start_valid_o,
    input  logic          [ENGINES-1:0]                  eng_start_ready_i,
    input  logic          [ENGINES-1:0]                  eng_rd_valid_i,
    input  logic          [ENGINES-1:0][      COL_W-1:0] eng_rd_col_i,
    output logic          [ENGINES-1:0][LANES*LLR_W-1:0] eng_rd_data_o,
    input  logic          [ENGINES-1:0]                  eng_load_done_i,
    input  logic          [ENGINES-1:0]                  eng_blk_done_i
);

  localparam int unsigned BUFS = 2 * ENGINES;
  localparam int unsigned BANKS = LANES / BANK_LANES;
  localparam int unsigned ROB_CNT_W = $clog2(ROB_ENTRIES + 1);
  localparam int unsigned ENG_CNT_W = 4;
  localparam int unsigned ENG_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam int unsigned BUF_SEL_W = $clog2(BUFS);

  typedef logic [BUF_IDX_W-1:0] buf_idx_t;
  typedef logic [BUF_SEL_W-1:0] buf_sel_t;

  // Buffer arrays are indexed at their own width, which is narrower than the
  // global index with one engine. The range checks at the end cover the
  // dropped bit.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic buf_sel_t buf_sel(buf_idx_t index);
    return buf_sel_t'(index);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic active_q;  // keeps every ready low in reset

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // JOB WALK
  // The job at seq_q sits in slot seq_q mod 8, and its lap bit tells it from
  // the job eight before, which can still hold the slot.
  logic [RING_IDX_W-1:0] seq_q;
  logic [RING_IDX_W-1:0] seq_next;
  logic [CB_W-1:0] blk_q;
  logic [SLOT_W-1:0] job_slot;
  logic [SLOT_W-1:0] next_slot;
  logic job_present;
  logic job_accepted;
  logic job_skip;
  logic job_last_blk;
  logic next_present;
  logic ctx_valid_q;  // ctx_i holds the job at seq_q

  assign job_slot = seq_q[SLOT_W-1:0];
  assign job_present = slots_i.busy[job_slot] && slots_i.ready[job_slot] &&
      (slots_i.lap[job_slot] == seq_q[SLOT_W]);
  assign job_accepted = slots_i.accepted[job_slot];
  assign job_skip = job_present && !job_accepted;
  assign job_last_blk = ((CB_W + 2)'(blk_q) + 1'b1 == ctx_i.c);

  // The context read follows the next value of seq_q, so the block count of a
  // new job is in place on the cycle the walk reaches it. A read issued before
  // the job was validated is not trusted and is repeated.
  assign next_slot = seq_next[SLOT_W-1:0];
  assign next_present = slots_i.busy[next_slot] && slots_i.ready[next_slot] &&
      (slots_i.lap[next_slot] == seq_next[SLOT_W]);
  assign ctx_slot_o = next_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= 1'b0;
    end else begin
      ctx_valid_q <= next_present;
    end
  end

  // BUFFER CHOICE
  // The engine with the fewest unfinished blocks among those with a free
  // buffer wins, ties to the lower engine.
  logic [BUFS-1:0] buf_busy_q;
  logic [BUFS-1:0] buf_prefilled_q;
  logic [BUFS-1:0] buf_loaded_q;
  logic [BUFS-1:0] buf_read_back_q;
  logic [ENGINES-1:0][ENG_CNT_W-1:0] eng_count_q;
  logic [ROB_CNT_W-1:0] rob_count_q;
  logic [ROB_W-1:0] rob_next_q;
  logic pick_found;
  logic [ENG_W-1:0] pick_engine;
  buf_idx_t pick_buf;

  always_comb begin
    pick_found  = 1'b0;
    pick_engine = '0;
    pick_buf    = '0;
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      logic free_low;
      logic free_high;
      free_low  = !buf_busy_q[2*engine];
      free_high = !buf_busy_q[2*engine+1];
      if ((free_low || free_high) &&
          (!pick_found || eng_count_q[engine] < eng_count_q[pick_engine])) begin
        pick_found  = 1'b1;
        pick_engine = ENG_W'(engine);
        pick_buf    = BUF_IDX_W'(2 * engine + (free_low ? 0 : 1));
      end
    end
  end

  // ALLOCATION
  wz_blk_alloc_t alloc;
  logic alloc_fire;
  logic order_ready;
  logic pf_free;
  wz_blk_alloc_t pf_q;
  logic pf_valid_q;
  wz_blk_alloc_t rob_alloc_q;
  logic rob_alloc_valid_q;

  assign pf_free = !pf_valid_q || pf_req_ready_i;
  assign alloc_fire = active_q && job_present && job_accepted && ctx_valid_q && pick_found &&
                      (rob_count_q < ROB_CNT_W'(ROB_ENTRIES)) && pf_free && order_ready;

  always_comb begin
    alloc.tag.slot = seq_q[SLOT_W-1:0];
    alloc.tag.idx  = seq_q;
    alloc.tag.blk  = blk_q;
    alloc.tag.last = job_last_blk;
    alloc.rob      = rob_next_q;
    alloc.buf_idx  = pick_buf;
  end

  always_comb begin
    seq_next = seq_q;
    if (job_skip || (alloc_fire && job_last_blk)) begin
      seq_next = seq_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q             <= '0;
      blk_q             <= '0;
      rob_next_q        <= '0;
      rob_alloc_valid_q <= 1'b0;
      pf_valid_q        <= 1'b0;
    end else begin
      rob_alloc_valid_q <= alloc_fire;
      seq_q             <= seq_next;
      if (alloc_fire) begin
        rob_next_q <= rob_next_q + 1'b1;
        blk_q      <= job_last_blk ? '0 : blk_q + 1'b1;
      end
      if (alloc_fire) begin
        pf_valid_q <= 1'b1;
      end else if (pf_req_ready_i) begin
        pf_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      rob_alloc_q <= alloc;
      pf_q        <= alloc;
    end
  end

  assign rob_alloc_o = rob_alloc_q;
  assign rob_alloc_valid_o = rob_alloc_valid_q;
  assign pf_req_o = pf_q;
  assign pf_req_valid_o = pf_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_count_q <= '0;
    end else begin
      rob_count_q <= rob_count_q + ROB_CNT_W'(alloc_fire) - ROB_CNT_W'(rob_release_i);
    end
  end

  // BLOCK ORDER TOWARD RATE RECOVERY
  // The fill levels of the queues below are not needed.
  wz_blk_alloc_t order_head;
  logic order_valid;
  logic order_prefilled;
  logic rr_fire;
  logic rr_active_q;
  wz_blk_alloc_t rr_alloc_q;

  wz_fifo #(
      .data_t(wz_blk_alloc_t),
      .DEPTH (BUFS)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (alloc),
      .in_valid_i (alloc_fire),
      .in_ready_o (order_ready),
      .out_data_o (order_head),
      .out_valid_o(order_valid),
      .out_ready_i(rr_fire),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rr_blk_o = order_head;
  assign order_prefilled = buf_prefilled_q[buf_sel(order_head.buf_idx)];
  assign rr_blk_valid_o = order_valid && order_prefilled && !rr_active_q;
  assign rr_fire = rr_blk_valid_o && rr_blk_ready_i;

  // BLOCK READY TOWARD HARQ AND THE ENGINES
  wz_blk_ready_t ready_rec;
  logic [ENG_W-1:0] rr_engine;
  logic done_fire;
  logic wb_fifo_ready;
  logic [ENGINES-1:0] eng_fifo_ready;
  logic [SB_COLS-1:0] buf_touched[BUFS];
  logic [SB_COLS-1:0] buf_has_data[BUFS];

  assign rr_engine = ENG_W'(rr_alloc_q.buf_idx >> 1);
  assign rr_done_ready_o = active_q && rr_active_q && wb_fifo_ready && eng_fifo_ready[rr_engine];
  assign done_fire = rr_done_valid_i && rr_done_ready_o;

  always_comb begin
    ready_rec.alloc    = rr_alloc_q;
    ready_rec.info     = rr_done_i;
    ready_rec.touched  = buf_touched[buf_sel(rr_alloc_q.buf_idx)];
    ready_rec.has_data = buf_has_data[buf_sel(rr_alloc_q.buf_idx)];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_active_q <= 1'b0;
    end else if (rr_fire) begin
      rr_active_q <= 1'b1;
    end else if (done_fire) begin
      rr_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rr_fire) begin
      rr_alloc_q <= order_head;
    end
  end

  wz_fifo #(
      .data_t(wz_blk_ready_t),
      .DEPTH (2)
  ) u_wb_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (ready_rec),
      .in_valid_i (done_fire),
      .in_ready_o (wb_fifo_ready),
      .out_data_o (wb_req_o),
      .out_valid_o(wb_req_valid_o),
      .out_ready_i(wb_req_ready_i),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ENGINE HAND-OFF
  // Each engine takes its blocks in assignment order. The load queue holds the
  // buffers it has started and not yet loaded; its head is the buffer that the
  // engine's column reads address.
  logic [ENGINES-1:0] load_valid;
  buf_sel_t [ENGINES-1:0] load_buf;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    logic start_fire;
    logic load_ready;

    assign start_fire = eng_start_valid_o[engine] && eng_start_ready_i[engine];

    wz_fifo #(
        .data_t(wz_blk_ready_t),
        .DEPTH (2)
    ) u_start_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_data_i  (ready_rec),
        .in_valid_i (done_fire && rr_engine == ENG_W'(engine)),
        .in_ready_o (eng_fifo_ready[engine]),
        .out_data_o (eng_start_o[engine]),
        .out_valid_o(eng_start_valid_o[engine]),
        .out_ready_i(eng_start_ready_i[engine]),
        /* verilator lint_off PINCONNECTEMPTY */
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    wz_fifo #(
        .data_t(buf_sel_t),
        .DEPTH (2)
    ) u_load_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_data_i  (buf_sel(eng_start_o[engine].alloc.buf_idx)),
        .in_valid_i (start_fire),
        .in_ready_o (load_ready),
        .out_data_o (load_buf[engine]),
        .out_valid_o(load_valid[engine]),
        .out_ready_i(eng_load_done_i[engine]),
        /* verilator lint_off PINCONNECTEMPTY */
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

`ifndef SYNTHESIS
    assert property (@(posedge clk_i) disable iff (!rst_ni) start_fire |-> load_ready)
    else $error("wz_dispatch: engine started a third buffer");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     eng_rd_valid_i[engine] || eng_load_done_i[engine] |-> load_valid[engine])
    else $error("wz_dispatch: engine reads a buffer it has not started");
`endif
  end

  // BUFFER STATE
  logic [BUFS-1:0] buf_clear;

  always_comb begin
    buf_clear = '0;
    if (alloc_fire) begin
      buf_clear[buf_sel(pick_buf)] = 1'b1;
    end
    if (pf_done_valid_i && pf_done_ready_o && pf_done_i.clear) begin
      buf_clear[buf_sel(pf_done_i.buf_idx)] = 1'b1;
    end
  end

  assign pf_done_ready_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_busy_q      <= '0;
      buf_prefilled_q <= '0;
      buf_loaded_q    <= '0;
      buf_read_back_q <= '0;
    end else begin
      for (int unsigned idx = 0; idx < BUFS; idx++) begin
        if (buf_busy_q[idx] && buf_loaded_q[idx] && buf_read_back_q[idx]) begin
          buf_busy_q[idx]      <= 1'b0;
          buf_prefilled_q[idx] <= 1'b0;
          buf_loaded_q[idx]    <= 1'b0;
          buf_read_back_q[idx] <= 1'b0;
        end
      end
      if (alloc_fire) begin
        buf_busy_q[buf_sel(pick_buf)] <= 1'b1;
      end
      if (pf_done_valid_i && pf_done_ready_o) begin
        buf_prefilled_q[buf_sel(pf_done_i.buf_idx)] <= 1'b1;
      end
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        if (eng_load_done_i[engine]) begin
          buf_loaded_q[load_buf[engine]] <= 1'b1;
        end
      end
      if (wb_rd_done_valid_i) begin
        buf_read_back_q[buf_sel(wb_rd_done_i)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_count_q <= '0;
    end else begin
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        eng_count_q[engine] <= eng_count_q[engine] +
            ENG_CNT_W'(alloc_fire && pick_engine == ENG_W'(engine)) -
            ENG_CNT_W'(eng_blk_done_i[engine]);
      end
    end
  end

  // READ PORTS
  // Per buffer, an engine column read goes first and a write-back read waits.
  // Rate recovery never shares a buffer with either reader.
  logic [BUFS-1:0][BANKS-1:0] rd_en;
  logic [BUFS-1:0][COL_W-1:0] rd_col;
  logic [BUFS-1:0][BANKS-1:0][BANK_W-1:0] rd_data;
  logic [BUFS-1:0] eng_hit;
  logic wb_fire;

  always_comb begin
    eng_hit = '0;
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      if (eng_rd_valid_i[engine] && load_valid[engine]) begin
        eng_hit[load_buf[engine]] = 1'b1;
      end
    end
  end

  assign wb_rd_ready_o = active_q && !eng_hit[buf_sel(wb_rd_addr_i.buf_idx)];
  assign wb_fire = wb_rd_valid_i && wb_rd_ready_o;

  always_comb begin
    rd_en  = '0;
    rd_col = '0;
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      if (eng_rd_valid_i[engine] && load_valid[engine]) begin
        rd_en[load_buf[engine]]  = '1;
        rd_col[load_buf[engine]] = eng_rd_col_i[engine];
      end
    end
    if (rr_sb_rd_valid_i && rr_active_q) begin
      rd_en[buf_sel(rr_alloc_q.buf_idx)][rr_sb_rd_addr_i.bank] = 1'b1;
      rd_col[buf_sel(rr_alloc_q.buf_idx)] = rr_sb_rd_addr_i.col;
    end
    if (wb_fire) begin
      rd_en[buf_sel(wb_rd_addr_i.buf_idx)][wb_rd_addr_i.addr.bank] = 1'b1;
      rd_col[buf_sel(wb_rd_addr_i.buf_idx)] = wb_rd_addr_i.addr.col;
    end
  end

  // WRITE PORTS AND BUFFERS
  for (genvar idx = 0; idx < BUFS; idx++) begin : g_buf
    logic rr_write;
    logic pf_write;
    logic wr_valid;
    wz_sb_addr_t wr_addr;
    logic [BANK_W-1:0] wr_data;

    assign rr_write = rr_sb_wr_valid_i && rr_active_q && rr_alloc_q.buf_idx == BUF_IDX_W'(idx);
    assign pf_write = pf_wr_valid_i && pf_wr_addr_i.buf_idx == BUF_IDX_W'(idx);
    assign wr_valid = rr_write || pf_write;
    assign wr_addr  = rr_write ? rr_sb_wr_addr_i : pf_wr_addr_i.addr;
    assign wr_data  = rr_write ? rr_sb_wr_data_i : pf_wr_data_i;

    wz_sb_buf #(
        .BANKS(BANKS)
    ) u_buf (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clear_i   (buf_clear[idx]),
        .wr_valid_i(wr_valid),
        .wr_addr_i (wr_addr),
        .wr_data_i (wr_data),
        .wr_touch_i(rr_write),
        .rd_en_i   (rd_en[idx]),
        .rd_col_i  (rd_col[idx]),
        .rd_data_o (rd_data[idx]),
        .touched_o (buf_touched[idx]),
        .has_data_o(buf_has_data[idx])
    );

`ifndef SYNTHESIS
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(rr_write && pf_write))
    else $error("wz_dispatch: rate recovery and prefill write one buffer");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pf_write |-> buf_busy_q[idx] && !buf_prefilled_q[idx])
    else $error("wz_dispatch: prefill write outside its prefill");
`endif
  end

  // READ RETURN
  // The RAMs register the word, and the selected word is registered again
  // here, so data leaves SB_RD_LAT cycles after the request.
  buf_idx_t rr_ret_buf_q;
  logic [BANK_IDX_W-1:0] rr_ret_bank_q;
  buf_idx_t wb_ret_buf_q;
  logic [BANK_IDX_W-1:0] wb_ret_bank_q;
  logic wb_ret_valid_q;
  buf_sel_t [ENGINES-1:0] eng_ret_buf_q;
  logic [BANK_W-1:0] rr_data_q;
  logic [BANK_W-1:0] wb_data_q;
  logic wb_data_valid_q;
  logic [ENGINES-1:0][LANES*LLR_W-1:0] eng_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_ret_valid_q  <= 1'b0;
      wb_data_valid_q <= 1'b0;
    end else begin
      wb_ret_valid_q  <= wb_fire;
      wb_data_valid_q <= wb_ret_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rr_ret_buf_q  <= rr_alloc_q.buf_idx;
    rr_ret_bank_q <= rr_sb_rd_addr_i.bank;
    wb_ret_buf_q  <= wb_rd_addr_i.buf_idx;
    wb_ret_bank_q <= wb_rd_addr_i.addr.bank;
    rr_data_q     <= rd_data[buf_sel(rr_ret_buf_q)][rr_ret_bank_q];
    wb_data_q     <= rd_data[buf_sel(wb_ret_buf_q)][wb_ret_bank_q];
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      eng_ret_buf_q[engine] <= load_buf[engine];
      eng_data_q[engine]    <= rd_data[eng_ret_buf_q[engine]];
    end
  end

  assign rr_sb_rd_data_o = rr_data_q;
  assign wb_rd_data_o = wb_data_q;
  assign wb_rd_data_valid_o = wb_data_valid_q;
  assign eng_rd_data_o = eng_data_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  logic pick_busy;
  logic pf_done_busy;
  logic wb_done_busy;

  assign pick_busy = buf_busy_q[buf_sel(pick_buf)];
  assign pf_done_busy = buf_busy_q[buf_sel(pf_done_i.buf_idx)];
  assign wb_done_busy = buf_busy_q[buf_sel(wb_rd_done_i)];

  initial begin
    assert (LANES % BANK_LANES == 0 && BANKS <= MAX_BANKS && BUFS <= 2 ** BUF_IDX_W)
    else $fatal(1, "wz_dispatch: lane count or engine count out of range");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_fire |-> !pick_busy)
  else $error("wz_dispatch: buffer allocated twice");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rob_count_q <= ROB_CNT_W'(ROB_ENTRIES))
  else $error("wz_dispatch: more than eight reorder entries in use");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rob_release_i |-> rob_count_q != '0)
  else $error("wz_dispatch: reorder entry released with none in use");
  for (genvar idx = 0; idx < BUFS; idx++) begin : g_release_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     buf_busy_q[idx] ##1 !buf_busy_q[idx] |->
                     $past(
        buf_loaded_q[idx] && buf_read_back_q[idx]
    ))
    else $error("wz_dispatch: buffer released before both readers finished");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_done_valid_i |-> pf_done_busy)
  else $error("wz_dispatch: prefill done for a free buffer");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_rd_done_valid_i |-> wb_done_busy)
  else $error("wz_dispatch: write-back done for a free buffer");
  if (BUFS < 2 ** BUF_IDX_W) begin : g_index_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pf_done_valid_i |-> 32'(pf_done_i.buf_idx) < BUFS)
    else $error("wz_dispatch: prefill done for a buffer beyond the engine count");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     wb_rd_done_valid_i |-> 32'(wb_rd_done_i) < BUFS)
    else $error("wz_dispatch: write-back done for a buffer beyond the engine count");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     wb_rd_valid_i |-> 32'(wb_rd_addr_i.buf_idx) < BUFS)
    else $error("wz_dispatch: write-back read of a buffer beyond the engine count");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rr_sb_rd_valid_i || rr_sb_wr_valid_i |-> rr_active_q)
  else $error("wz_dispatch: rate recovery access without a block");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rr_sb_rd_valid_i |-> rr_sb_rd_addr_i.bank < BANK_IDX_W'(BANKS))
  else $error("wz_dispatch: rate recovery bank above the lane count");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wb_rd_valid_i && rr_active_q |-> wb_rd_addr_i.buf_idx != rr_alloc_q.buf_idx)
  else $error("wz_dispatch: write-back reads the buffer in rate recovery");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pf_valid_q && !pf_req_ready_i |=> pf_valid_q && $stable(
      pf_q
  ))
  else $error("wz_dispatch: prefill request dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rr_blk_valid_o && !rr_blk_ready_i |=> rr_blk_valid_o && $stable(
      rr_blk_o
  ))
  else $error("wz_dispatch: block offer to rate recovery dropped or changed");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wb_rd_valid_i && !wb_rd_ready_o |=> wb_rd_valid_i)
  else $error("wz_dispatch: write-back read request withdrawn");
  assert property (@(posedge clk_i) !rst_ni |-> !rob_alloc_valid_o && !rr_blk_valid_o &&
                   !rr_done_ready_o && !pf_req_valid_o && !pf_done_ready_o &&
                   !wb_req_valid_o && !wb_rd_ready_o && !wb_rd_data_valid_o &&
                   eng_start_valid_o == '0)
  else $error("wz_dispatch: handshake output high in reset");
`endif

endmodule
