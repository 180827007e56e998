// Soft-buffer ownership harness around wz_dispatch with a legal environment.
module wz_formal_dispatch
  import wz_pkg::*;
#(
    parameter int unsigned ENGINE_COUNT = 2,
    localparam wz_cfg_t CFG = '{
        lanes: 32,
        engines: ENGINE_COUNT,
        job_slots: NUM_SLOTS,
        max_cb: MAX_CB,
        tag_w: TAG_W,
        sys_id_w: SYS_ID_W,
        harq_id_w: HARQ_ID_W,
        harq_stride: HARQ_STRIDE,
        uci_slots: 4,
        pol_list: 8,
        cells: WZ_CFG_DEFAULT.cells
    },
    localparam int unsigned ENGINES = CFG.engines,
    localparam int unsigned BUFS = 2 * ENGINES
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The properties sample the reset in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic [NUM_SLOTS-1:0]      job_busy_i,
    input logic [NUM_SLOTS-1:0]      job_ready_i,
    input logic [NUM_SLOTS-1:0]      job_accepted_i,
    input logic [NUM_SLOTS-1:0]      job_here_i,      // slot holds the job the walk is on
    input logic [NUM_SLOTS-1:0][1:0] job_blocks_i,

    input logic rob_release_i,
    input logic rr_blk_ready_i,
    input logic rr_done_i,
    input logic pf_req_ready_i,
    input logic pf_done_i,
    input logic [BUF_IDX_W-1:0] pf_done_buf_i,
    input logic pf_clear_i,
    input logic wb_req_ready_i,
    input logic wb_done_i,
    input logic [BUF_IDX_W-1:0] wb_done_buf_i,
    input logic [ENGINES-1:0] eng_start_ready_i,
    input logic [ENGINES-1:0] eng_load_done_i,
    input logic [ENGINES-1:0] eng_blk_done_i
);

  typedef logic [BUF_IDX_W-1:0] buf_idx_t;

  // RESET
  logic rst_n;

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) init_q <= 1'b1;

  assign rst_n = rst_ni && init_q;
`else
  assign rst_n = rst_ni;
`endif

  // JOB TABLE
  // Only the sequencing vectors are driven. A slot marked here carries the lap
  // of the job the walk is waiting for, any other slot the lap before it. The
  // block count is answered one cycle after the slot is named, as wz_jobq does.
  wz_slot_state_t slots;
  logic [SLOT_W-1:0] ctx_slot;
  wz_disp_ctx_t ctx_q;

  always_comb begin
    slots = '0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      slots.busy[slot]     = job_busy_i[slot];
      slots.ready[slot]    = job_ready_i[slot];
      slots.accepted[slot] = job_accepted_i[slot] && job_ready_i[slot];
      slots.lap[slot]      = job_here_i[slot] ~^ u_dispatch.seq_q[SLOT_W];
    end
  end

  always_ff @(posedge clk_i) begin
    ctx_q.c <= (job_blocks_i[ctx_slot] == '0) ? 10'd1 : 10'(job_blocks_i[ctx_slot]);
  end

  // DUT
  // Only the buffer and reorder fields of the block records are checked.
  // verilator lint_off UNUSEDSIGNAL
  wz_blk_alloc_t               rob_alloc;
  logic                        rob_alloc_valid;
  wz_blk_alloc_t               rr_blk;
  logic                        rr_blk_valid;
  logic                        rr_done_valid;
  logic                        rr_done_ready;
  wz_blk_alloc_t               pf_req;
  logic                        pf_req_valid;
  wz_pf_done_t                 pf_done;
  logic                        pf_done_valid;
  logic                        pf_done_ready;
  wz_blk_ready_t               wb_req;
  // verilator lint_on UNUSEDSIGNAL
  logic                        wb_req_valid;
  logic                        wb_rd_done_valid;
  wz_blk_ready_t [ENGINES-1:0] eng_start;
  logic          [ENGINES-1:0] eng_start_valid;
  logic          [ENGINES-1:0] eng_start_ready;
  logic          [ENGINES-1:0] eng_load_done;
  logic          [ENGINES-1:0] eng_blk_done;
  logic                        rob_release;

  // The data ports are left idle because they never touch the buffer state.
  /* verilator lint_off PINCONNECTEMPTY */
  wz_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .slots_i           (slots),
      .ctx_slot_o        (ctx_slot),
      .ctx_i             (ctx_q),
      .rob_alloc_o       (rob_alloc),
      .rob_alloc_valid_o (rob_alloc_valid),
      .rob_release_i     (rob_release),
      .rr_blk_o          (rr_blk),
      .rr_blk_valid_o    (rr_blk_valid),
      .rr_blk_ready_i    (rr_blk_ready_i),
      .rr_sb_rd_valid_i  (1'b0),
      .rr_sb_rd_addr_i   ('0),
      .rr_sb_rd_data_o   (),
      .rr_sb_wr_valid_i  (1'b0),
      .rr_sb_wr_addr_i   ('0),
      .rr_sb_wr_data_i   ('0),
      .rr_done_i         ('0),
      .rr_done_valid_i   (rr_done_valid),
      .rr_done_ready_o   (rr_done_ready),
      .pf_req_o          (pf_req),
      .pf_req_valid_o    (pf_req_valid),
      .pf_req_ready_i    (pf_req_ready_i),
      .pf_wr_valid_i     (1'b0),
      .pf_wr_addr_i      ('0),
      .pf_wr_data_i      ('0),
      .pf_done_i         (pf_done),
      .pf_done_valid_i   (pf_done_valid),
      .pf_done_ready_o   (pf_done_ready),
      .wb_req_o          (wb_req),
      .wb_req_valid_o    (wb_req_valid),
      .wb_req_ready_i    (wb_req_ready_i),
      .wb_rd_valid_i     (1'b0),
      .wb_rd_addr_i      ('0),
      .wb_rd_ready_o     (),
      .wb_rd_data_o      (),
      .wb_rd_data_valid_o(),
      .wb_rd_done_i      (wb_done_buf_i),
      .wb_rd_done_valid_i(wb_rd_done_valid),
      .eng_start_o       (eng_start),
      .eng_start_valid_o (eng_start_valid),
      .eng_start_ready_i (eng_start_ready),
      .eng_rd_valid_i    ('0),
      .eng_rd_col_i      ('0),
      .eng_rd_data_o     (),
      .eng_load_done_i   (eng_load_done),
      .eng_blk_done_i    (eng_blk_done)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // BUFFER OWNERSHIP MODEL
  logic [ BUFS-1:0] owned_q;
  logic [ BUFS-1:0] prefill_open_q;  // prefill requested, done not yet seen
  logic [ BUFS-1:0] prefilled_q;
  logic [ BUFS-1:0] wb_open_q;  // write-back requested, read done not yet seen
  logic [ BUFS-1:0] loaded_q;
  logic [ BUFS-1:0] read_back_q;
  logic [ROB_W-1:0] rob_next_q;
  logic [  ROB_W:0] rob_used_q;
  logic             rr_busy_q;
  logic             rr_done_hold_q;
  logic             pf_fire;
  logic             rr_fire;
  logic             rr_done_fire;
  logic             wb_fire;

  assign pf_fire          = pf_req_valid && pf_req_ready_i;
  assign rr_fire          = rr_blk_valid && rr_blk_ready_i;
  assign rr_done_fire     = rr_done_valid && rr_done_ready;
  assign wb_fire          = wb_req_valid && wb_req_ready_i;

  // ENVIRONMENT
  // Every response names a buffer that was handed out for that step, and the
  // rate-recovery done is held until it is taken. The index is range checked
  // first because an out-of-range select reads as a free value in the solver,
  // which with one engine would let a response name a buffer that does not exist.
  assign rob_release      = rob_release_i && rob_used_q != '0;
  assign rr_done_valid    = rr_busy_q && (rr_done_i || rr_done_hold_q);
  assign pf_done.buf_idx  = pf_done_buf_i;
  assign pf_done.clear    = pf_clear_i;
  assign pf_done_valid    = pf_done_i && 32'(pf_done_buf_i) < BUFS && prefill_open_q[pf_done_buf_i];
  assign wb_rd_done_valid = wb_done_i && 32'(wb_done_buf_i) < BUFS && wb_open_q[wb_done_buf_i];

  // ENGINE MODELS
  // An engine holds two started buffers at most and decodes one block at a time.
  logic     [ENGINES-1:0]      eng_start_fire;
  buf_idx_t [ENGINES-1:0][1:0] eng_queue_q;
  logic     [ENGINES-1:0][1:0] eng_used_q;
  logic     [ENGINES-1:0]      eng_decoding_q;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    assign eng_start_ready[engine] = eng_start_ready_i[engine] && eng_used_q[engine] != 2'd2;
    assign eng_start_fire[engine] = eng_start_valid[engine] && eng_start_ready[engine];
    assign eng_load_done[engine]   = eng_load_done_i[engine] && eng_used_q[engine] != '0 &&
                                     !eng_decoding_q[engine];
    assign eng_blk_done[engine] = eng_blk_done_i[engine] && eng_decoding_q[engine];

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        eng_queue_q[engine]    <= '0;
        eng_used_q[engine]     <= '0;
        eng_decoding_q[engine] <= 1'b0;
      end else begin
        if (eng_load_done[engine]) begin
          eng_queue_q[engine][0] <= eng_queue_q[engine][1];
          eng_decoding_q[engine] <= 1'b1;
        end else if (eng_blk_done[engine]) begin
          eng_decoding_q[engine] <= 1'b0;
        end
        if (eng_start_fire[engine]) begin
          eng_queue_q[engine][eng_used_q[engine][0]-eng_load_done[engine]] <=
              eng_start[engine].alloc.buf_idx;
        end
        eng_used_q[engine] <= eng_used_q[engine] + 2'(eng_start_fire[engine]) -
            2'(eng_load_done[engine]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      owned_q        <= '0;
      prefill_open_q <= '0;
      prefilled_q    <= '0;
      wb_open_q      <= '0;
      loaded_q       <= '0;
      read_back_q    <= '0;
      rob_next_q     <= '0;
      rob_used_q     <= '0;
      rr_busy_q      <= 1'b0;
      rr_done_hold_q <= 1'b0;
    end else begin
      for (int unsigned idx = 0; idx < BUFS; idx++) begin
        if (owned_q[idx] && loaded_q[idx] && read_back_q[idx]) begin
          owned_q[idx] <= 1'b0;
        end
      end
      if (rob_alloc_valid) begin
        owned_q[rob_alloc.buf_idx]     <= 1'b1;
        prefilled_q[rob_alloc.buf_idx] <= 1'b0;
        loaded_q[rob_alloc.buf_idx]    <= 1'b0;
        read_back_q[rob_alloc.buf_idx] <= 1'b0;
        rob_next_q                     <= rob_next_q + 1'b1;
      end
      rob_used_q <= rob_used_q + (ROB_W + 1)'(rob_alloc_valid) - (ROB_W + 1)'(rob_release);

      if (pf_fire) prefill_open_q[pf_req.buf_idx] <= 1'b1;
      if (pf_done_valid && pf_done_ready) begin
        prefill_open_q[pf_done_buf_i] <= 1'b0;
        prefilled_q[pf_done_buf_i]    <= 1'b1;
      end

      if (rr_fire) begin
        rr_busy_q <= 1'b1;
      end else if (rr_done_fire) begin
        rr_busy_q <= 1'b0;
      end
      rr_done_hold_q <= rr_done_valid && !rr_done_ready;

      if (wb_fire) wb_open_q[wb_req.alloc.buf_idx] <= 1'b1;
      if (wb_rd_done_valid) begin
        wb_open_q[wb_done_buf_i]   <= 1'b0;
        read_back_q[wb_done_buf_i] <= 1'b1;
      end

      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        if (eng_load_done[engine]) loaded_q[eng_queue_q[engine][0]] <= 1'b1;
      end
    end
  end

  // PROPERTIES
  logic [ENGINES-1:0] start_owned;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_start_check
    buf_idx_t start_buf;

    assign start_buf = eng_start[engine].alloc.buf_idx;
    assign start_owned[engine] = owned_q[start_buf] && prefilled_q[start_buf] &&
                                 start_buf[BUF_IDX_W-1:1] == (BUF_IDX_W - 1)'(engine);
  end

  assert property (@(posedge clk_i) disable iff (!rst_n)
                   !rob_alloc_valid || !owned_q[rob_alloc.buf_idx]);
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   !rob_alloc_valid || (rob_alloc.rob == rob_next_q && pf_req_valid &&
                                        pf_req.buf_idx == rob_alloc.buf_idx));
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   !rr_blk_valid || (owned_q[rr_blk.buf_idx] && prefilled_q[rr_blk.buf_idx]));
  assert property (@(posedge clk_i) disable iff (!rst_n) (eng_start_valid & ~start_owned) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   !wb_req_valid || owned_q[wb_req.alloc.buf_idx]);
  assert property (@(posedge clk_i) disable iff (!rst_n) rob_used_q <= (ROB_W + 1)'(ROB_ENTRIES));

  // REUSE COVER
  // The bounded proof means little unless a buffer can be reused within its depth.
  logic [BUFS-1:0] used_before_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      used_before_q <= '0;
    end else begin
      used_before_q <= used_before_q | owned_q;
    end
  end

  cover property (@(posedge clk_i) disable iff (!rst_n)
                  rob_alloc_valid && used_before_q[rob_alloc.buf_idx]);

`ifndef FORMAL
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   rob_alloc_valid |-> !owned_q[rob_alloc.buf_idx])
  else $error("wz_formal_dispatch: buffer allocated while in use");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   rob_alloc_valid |-> rob_alloc.rob == rob_next_q && pf_req_valid &&
                   pf_req.buf_idx == rob_alloc.buf_idx)
  else $error("wz_formal_dispatch: reorder entry out of order");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   rr_blk_valid |-> owned_q[rr_blk.buf_idx] && prefilled_q[rr_blk.buf_idx])
  else $error("wz_formal_dispatch: rate recovery offered a buffer before its prefill");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   eng_start_valid != '0 |-> (eng_start_valid & ~start_owned) == '0)
  else $error("wz_formal_dispatch: engine started on a foreign or free buffer");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   wb_req_valid |-> owned_q[wb_req.alloc.buf_idx])
  else $error("wz_formal_dispatch: write-back requested for a free buffer");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   rob_alloc_valid |-> rob_used_q < (ROB_W + 1)'(ROB_ENTRIES))
  else $error("wz_formal_dispatch: more reorder entries than exist");
`endif

endmodule
