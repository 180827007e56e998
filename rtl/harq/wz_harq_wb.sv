// HARQ write-back of a block's headers and touched lines.
module wz_harq_wb
  import wz_pkg::*;
  import wz_harq_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic          [NUM_SLOTS-1:0] harq_wait_i,
    // Write-back uses the touched columns only, has_data is for the engines.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wz_blk_ready_t                 wb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          wb_req_valid_i,
    output logic                          wb_req_ready_o,
    input  blk_rec_t                      rec_i,
    output harq_ax_t                      aw_o,
    output logic                          aw_valid_o,
    input  logic                          aw_ready_i,
    output harq_w_t                       w_o,
    output logic                          w_valid_o,
    input  logic                          w_ready_i,
    input  harq_b_t                       b_i,
    input  logic                          b_valid_i,
    output logic                          b_ready_o,
    output logic                          wb_rd_valid_o,
    output wz_sb_gaddr_t                  wb_rd_addr_o,
    input  logic                          wb_rd_ready_i,
    input  logic          [   BANK_W-1:0] wb_rd_data_i,
    input  logic                          wb_rd_data_valid_i,
    output logic          [BUF_IDX_W-1:0] wb_rd_done_o,
    output logic                          wb_rd_done_valid_o,
    output wz_harq_done_t                 done_o,
    output logic                          done_valid_o,
    input  logic                          done_ready_i,
    output logic                          harq_err_o
);

  localparam int unsigned LINES_W = 7;

  typedef enum logic [1:0] {
    WB_NOTHING,
    WB_HEADER,
    WB_FULL
  } wb_mode_e;

  typedef enum logic [2:0] {
    WS_FREE,
    WS_ORDER,
    WS_HDR0,
    WS_HDR0_WAIT,
    WS_LINES,
    WS_HDR1,
    WS_HDR1_WAIT,
    WS_DONE
  } wb_state_e;

  // CONTEXTS
  wb_state_e                         state_q        [CTX_NUM];
  wb_mode_e                          mode_q         [CTX_NUM];
  blk_rec_t                          rec_q          [CTX_NUM];
  logic        [          ROB_W-1:0] rob_q          [CTX_NUM];
  logic        [      BUF_IDX_W-1:0] buf_q          [CTX_NUM];
  logic        [        SB_COLS-1:0] touched_q      [CTX_NUM];
  logic                              wr_err_q       [CTX_NUM];
  logic        [        LINES_W-1:0] lines_out_q    [CTX_NUM];
  logic                              lines_issued_q [CTX_NUM];
  logic                              li_passed_q    [CTX_NUM];
  logic        [         PAGE_W-5:0] page_next_q    [CTX_NUM];  // block page above bit 3, plus one
  logic        [          CTX_W-1:0] head_q;
  logic        [          CTX_W-1:0] tail_q;
  logic                              live_q;

  logic                              alloc;
  logic                              dtx_abort;
  wb_mode_e                          alloc_mode;
  logic                              done_fire;
  logic                              harq_err_q;

  // ORDER
  logic        [          CTX_W-1:0] ord_ptr_q;
  logic                              ord_waiting;
  logic                              ord_advance;
  logic                              gen_wait;
  logic                              li_wait;

  // HEADER GENERATOR
  logic                              gen_start;
  logic        [          CTX_W-1:0] gen_ctx;
  logic                              gen_found;
  logic                              g1_valid_q;
  logic        [          CTX_W-1:0] g1_ctx_q;
  write_kind_e                       g1_kind_q;
  logic        [         PAGE_W-1:0] g1_page_q;
  logic        [HDR_BYTES_CRC*8-1:0] g1_words_q;
  logic        [               31:0] g1_crc_next;
  logic                              g2_valid_q;
  hdr_addr_t                         g2_addr_q;
  logic        [    HARQ_DATA_W-1:0] g2_beat_q;
  logic        [      HDR_CNT_W-1:0] hdr_addr_count;
  logic        [      HDR_CNT_W-1:0] hdr_beat_count;

  // LINE ISSUER
  logic        [          CTX_W-1:0] li_ptr_q;
  logic                              li_run_q;
  logic        [        SB_COLS-1:0] li_map_q;
  logic        [          COL_W-1:0] li_col;
  logic                              li_last;
  logic                              li_pending;
  logic                              li_skip;
  logic        [         PAGE_W-1:0] li_page;
  logic        [            COL_W:0] li_offset;
  logic        [                4:0] page_low;
  line_t                             li_line;
  logic        [         ADDR_W-1:0] li_addr;
  logic                              take_line;
  logic                              lineq_ready;
  logic                              wcmd_ready;
  logic                              wcmd_valid;
  wcmd_t                             wcmd;

  // WRITE RESPONSES
  logic        [          CTX_W-1:0] aw_ctx;
  logic                              resp_valid;
  write_t                            resp;
  logic                              resp_err;

  // RELEASE
  logic                              rel_ret;
  logic                              rel_now;
  logic                              rel_ready;
  logic        [      BUF_IDX_W-1:0] rel_buf;
  logic        [                1:0] rel_count;
  logic                              release_valid;
  logic        [      BUF_IDX_W-1:0] release_buf;

  // ACCEPT
  // Integrity failures write the header invalid, and a DTX or aborted block
  // keeps its combine image untouched.
  assign wb_req_ready_o = live_q && (state_q[tail_q] == WS_FREE);
  assign alloc = wb_req_valid_i && wb_req_ready_o;
  assign dtx_abort = wb_req_i.info.flags[BF_DTX] || wb_req_i.info.flags[BF_ABORTED];

  always_comb begin
    if (rec_i.skip || (rec_i.combine && dtx_abort)) begin
      alloc_mode = WB_NOTHING;
    end else if (rec_i.integrity || dtx_abort || (wb_req_i.touched == '0)) begin
      alloc_mode = WB_HEADER;
    end else begin
      alloc_mode = WB_FULL;
    end
  end

  // DONE, in block order
  assign done_valid_o = live_q && (state_q[head_q] == WS_DONE) && li_passed_q[head_q];
  assign done_fire = done_valid_o && done_ready_i;
  assign done_o.rob = rob_q[head_q];
  assign done_o.flags.prior_absent = rec_q[head_q].prior_absent;
  assign done_o.flags.integrity = rec_q[head_q].integrity;
  assign done_o.flags.wr_err = wr_err_q[head_q];
  assign harq_err_o = harq_err_q;

  // SAME-BASE WAIT
  // The header-invalid, the lines and the header-valid each sample the wait
  // when they are issued.
  assign ord_waiting = (state_q[ord_ptr_q] == WS_ORDER);
  assign ord_advance = ord_waiting &&
      ((mode_q[ord_ptr_q] == WB_NOTHING) || !harq_wait_i[rec_q[ord_ptr_q].slot]);

  // HEADER GENERATOR
  always_comb begin
    gen_found = 1'b0;
    gen_ctx   = head_q;
    for (int unsigned i = CTX_NUM; i > 0; i--) begin
      if (state_q[head_q+CTX_W'(i-1)] inside {WS_HDR0, WS_HDR1}) begin
        gen_found = 1'b1;
        gen_ctx   = head_q + CTX_W'(i - 1);
      end
    end
  end

  assign gen_wait = harq_wait_i[rec_q[gen_ctx].slot];
  assign gen_start = gen_found && !gen_wait && !g1_valid_q && !g2_valid_q &&
      (hdr_addr_count < HDR_CNT_W'(HDR_DEPTH)) && (hdr_beat_count < HDR_CNT_W'(HDR_DEPTH));

  wz_harq_crc32 #(
      .DATA_W(HDR_BYTES_CRC * 8)
  ) u_header_crc (
      .data_i (g1_words_q),
      .state_i('1),
      .state_o(g1_crc_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_valid_q <= 1'b0;
      g1_ctx_q   <= '0;
      g1_kind_q  <= WK_HDR0;
      g1_page_q  <= '0;
      g1_words_q <= '0;
      g2_valid_q <= 1'b0;
      g2_addr_q  <= '0;
      g2_beat_q  <= '0;
    end else begin
      g1_valid_q <= gen_start;
      if (gen_start) begin
        g1_ctx_q  <= gen_ctx;
        g1_page_q <= rec_q[gen_ctx].blk_page;
        if (state_q[gen_ctx] == WS_HDR1 && !wr_err_q[gen_ctx]) begin
          g1_kind_q <= WK_HDR1;
          g1_words_q <= header_words(
              rec_q[gen_ctx].params, 1'b1, touched_q[gen_ctx] | rec_q[gen_ctx].prior_map
          );
        end else begin
          g1_kind_q  <= (state_q[gen_ctx] == WS_HDR1) ? WK_HDR1 : WK_HDR0;
          g1_words_q <= header_words(rec_q[gen_ctx].params, 1'b0, '0);
        end
      end
      g2_valid_q <= g1_valid_q;
      if (g1_valid_q) begin
        g2_addr_q <= '{ctx: g1_ctx_q, kind: g1_kind_q, page: g1_page_q};
        g2_beat_q <= {g1_crc_next ^ 32'hFFFF_FFFF, g1_words_q};
      end
    end
  end

  // LINE ISSUER
  // Lines are issued block by block in arrival order, so buffer reads, AW
  // bursts and W beats all follow one order.
  assign li_col = first_col(li_map_q);
  assign li_last = (clear_first(li_map_q) == '0);
  // Skipping blocks without lines can wrap the ring back to a block whose
  // lines are issued but not yet answered. The issuer waits there until the
  // context is reused, because a second pass would repeat its lines and its
  // wb_rd_done.
  assign li_pending = !li_run_q && !li_passed_q[li_ptr_q] && (state_q[li_ptr_q] != WS_FREE);
  assign li_skip = li_pending && (mode_q[li_ptr_q] != WB_FULL) && !rel_ret && rel_ready;
  assign li_wait = harq_wait_i[rec_q[li_ptr_q].slot];
  assign li_offset = {1'b0, li_col} + 1'b1;
  // As in prefill, the carry of the low four page bits picks a precomputed
  // upper part instead of a full-width add.
  assign page_low = {1'b0, rec_q[li_ptr_q].blk_page[3:0]} + 5'(li_offset[COL_W:3]);
  assign li_page = {
    page_low[4] ? page_next_q[li_ptr_q] : rec_q[li_ptr_q].blk_page[PAGE_W-1:4], page_low[3:0]
  };
  assign li_addr = {li_page, li_offset[2:0], 9'h000};

  always_comb begin
    li_line.buf_idx = buf_q[li_ptr_q];
    li_line.col = li_col;
    li_line.beats = data_beats(rec_q[li_ptr_q].params.zc);
    li_line.lanes = last_lanes(rec_q[li_ptr_q].params.zc[4:0]);
    li_line.meta = meta_word(rec_q[li_ptr_q].params.harq_id, rec_q[li_ptr_q].params.blk, li_col);
    li_line.last_line = li_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      li_ptr_q <= '0;
      li_run_q <= 1'b0;
      li_map_q <= '0;
    end else begin
      if (li_skip) begin
        li_ptr_q <= li_ptr_q + 1'b1;
      end else if (li_pending && (state_q[li_ptr_q] == WS_LINES)) begin
        li_run_q <= 1'b1;
        li_map_q <= touched_q[li_ptr_q];
      end else if (take_line) begin
        li_map_q <= clear_first(li_map_q);
        if (li_last) begin
          li_run_q <= 1'b0;
          li_ptr_q <= li_ptr_q + 1'b1;
        end
      end
    end
  end

  // AW CHANNEL AND RESPONSES
  wz_harq_wb_issue u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hdr_addr_i      (g2_addr_q),
      .hdr_addr_valid_i(g2_valid_q),
      .hdr_addr_count_o(hdr_addr_count),
      .line_valid_i    (li_run_q && !li_wait),
      .line_ctx_i      (li_ptr_q),
      .line_addr_i     (li_addr),
      .line_beats_i    (li_line.beats),
      .lineq_ready_i   (lineq_ready),
      .wcmd_ready_i    (wcmd_ready),
      .take_line_o     (take_line),
      .wcmd_valid_o    (wcmd_valid),
      .wcmd_o          (wcmd),
      .aw_o            (aw_o),
      .aw_valid_o      (aw_valid_o),
      .aw_ready_i      (aw_ready_i),
      .aw_ctx_o        (aw_ctx),
      .b_i             (b_i),
      .b_valid_i       (b_valid_i),
      .b_ready_o       (b_ready_o),
      .resp_valid_o    (resp_valid),
      .resp_o          (resp),
      .resp_err_o      (resp_err)
  );

  // BUFFER READS AND W CHANNEL
  wz_harq_wb_beats u_beats (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .line_i            (li_line),
      .line_valid_i      (take_line),
      .lineq_ready_o     (lineq_ready),
      .wcmd_i            (wcmd),
      .wcmd_valid_i      (wcmd_valid),
      .wcmd_ready_o      (wcmd_ready),
      .hdr_beat_i        (g2_beat_q),
      .hdr_beat_valid_i  (g2_valid_q),
      .hdr_beat_count_o  (hdr_beat_count),
      .wb_rd_valid_o     (wb_rd_valid_o),
      .wb_rd_addr_o      (wb_rd_addr_o),
      .wb_rd_ready_i     (wb_rd_ready_i),
      .wb_rd_data_i      (wb_rd_data_i),
      .wb_rd_data_valid_i(wb_rd_data_valid_i),
      .release_valid_o   (release_valid),
      .release_buf_o     (release_buf),
      .w_o               (w_o),
      .w_valid_o         (w_valid_o),
      .w_ready_i         (w_ready_i)
  );

  // RELEASE
  // A buffer is released after the data of its last line read has returned,
  // or at once when the block reads nothing. Returns win a tie.
  assign rel_ret = release_valid;
  assign rel_now = rel_ret || li_skip;
  assign rel_buf = rel_ret ? release_buf : buf_q[li_ptr_q];

  wz_fifo #(
      .data_t(logic [BUF_IDX_W-1:0]),
      .DEPTH (2)
  ) u_release (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (rel_buf),
      .in_valid_i (rel_now),
      .in_ready_o (rel_ready),
      .out_data_o (wb_rd_done_o),
      .out_valid_o(wb_rd_done_valid_o),
      .out_ready_i(1'b1),
      .count_o    (rel_count)
  );

  // CONTEXT UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= 1'b0;
      harq_err_q <= 1'b0;
      head_q     <= '0;
      tail_q     <= '0;
      ord_ptr_q  <= '0;
      for (int unsigned c = 0; c < CTX_NUM; c++) begin
        state_q[c]        <= WS_FREE;
        mode_q[c]         <= WB_NOTHING;
        rec_q[c]          <= '0;
        rob_q[c]          <= '0;
        buf_q[c]          <= '0;
        touched_q[c]      <= '0;
        wr_err_q[c]       <= 1'b0;
        lines_out_q[c]    <= '0;
        lines_issued_q[c] <= 1'b0;
        li_passed_q[c]    <= 1'b0;
        page_next_q[c]    <= '0;
      end
    end else begin
      live_q     <= 1'b1;
      harq_err_q <= done_fire && (rec_q[head_q].integrity || wr_err_q[head_q]);
      if (alloc) begin
        tail_q <= tail_q + 1'b1;
      end
      if (done_fire) begin
        head_q <= head_q + 1'b1;
      end
      if (ord_advance) begin
        ord_ptr_q <= ord_ptr_q + 1'b1;
      end

      for (int unsigned c = 0; c < CTX_NUM; c++) begin
        logic [LINES_W-1:0] lines_next;

        page_next_q[c] <= rec_q[c].blk_page[PAGE_W-1:4] + 1'b1;

        if (alloc && (CTX_W'(c) == tail_q)) begin
          state_q[c]        <= WS_ORDER;
          mode_q[c]         <= alloc_mode;
          rec_q[c]          <= rec_i;
          rob_q[c]          <= wb_req_i.alloc.rob;
          buf_q[c]          <= wb_req_i.alloc.buf_idx;
          touched_q[c]      <= wb_req_i.touched;
          wr_err_q[c]       <= 1'b0;
          lines_issued_q[c] <= 1'b0;
          li_passed_q[c]    <= 1'b0;
        end

        if (ord_advance && (CTX_W'(c) == ord_ptr_q)) begin
          state_q[c] <= (mode_q[c] == WB_NOTHING) ? WS_DONE : WS_HDR0;
        end

        if (gen_start && (CTX_W'(c) == gen_ctx)) begin
          state_q[c] <= (state_q[c] == WS_HDR1) ? WS_HDR1_WAIT : WS_HDR0_WAIT;
        end

        if (li_skip && (CTX_W'(c) == li_ptr_q)) begin
          li_passed_q[c] <= 1'b1;
        end
        if (take_line && li_last && (CTX_W'(c) == li_ptr_q)) begin
          lines_issued_q[c] <= 1'b1;
          li_passed_q[c]    <= 1'b1;
        end

        if ((state_q[c] == WS_LINES) && lines_issued_q[c] && (lines_out_q[c] == '0)) begin
          state_q[c] <= WS_HDR1;
        end

        lines_next = lines_out_q[c];
        if (take_line && (CTX_W'(c) == li_ptr_q)) begin
          lines_next = lines_next + 1'b1;
        end

        if (resp_valid && (CTX_W'(c) == resp.ctx)) begin
          if (resp_err) begin
            wr_err_q[c] <= 1'b1;
          end
          unique case (resp.kind)
            WK_HDR0: state_q[c] <= (mode_q[c] == WB_FULL) ? WS_LINES : WS_DONE;
            WK_LINE: lines_next = lines_next - 1'b1;
            WK_HDR1: state_q[c] <= WS_DONE;
          endcase
        end
        lines_out_q[c] <= lines_next;

        if (done_fire && (CTX_W'(c) == head_q)) begin
          state_q[c] <= WS_FREE;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o && !done_ready_i |=>
                   done_valid_o && $stable(
      done_o
  ))
  else $error("wz_harq_wb: done changed before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o |->
                   aw_o.addr[ADDR_W-1:12] - rec_q[aw_ctx].blk_page < PAGE_W'(BLK_PAGES))
  else $error("wz_harq_wb: write outside the block image");
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_line |->
                   state_q[li_ptr_q] == WS_LINES)
  else $error("wz_harq_wb: line written before the header invalid response");
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_line |->
                   li_page == rec_q[li_ptr_q].blk_page + PAGE_W'(li_offset[COL_W:3]))
  else $error("wz_harq_wb: line page differs from the block page plus the column offset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_line |-> !lines_issued_q[li_ptr_q])
  else $error("wz_harq_wb: lines of a block issued twice");
  assert property (@(posedge clk_i) disable iff (!rst_ni) gen_start &&
                   state_q[gen_ctx] == WS_HDR1 |-> lines_out_q[gen_ctx] == '0)
  else $error("wz_harq_wb: final header before all line responses");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_now |-> rel_ready)
  else $error("wz_harq_wb: release lost");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_count <= 2'd1)
  else $error("wz_harq_wb: release queue backed up");

  // Aborted and DTX blocks in flush mode, those of a job aborted at entry included
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc && !rec_i.skip && !rec_i.combine && dtx_abort |-> alloc_mode == WB_HEADER)
  else $error("wz_harq_wb: flush block without data leaves its header untouched");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ord_advance && (mode_q[ord_ptr_q] != WB_NOTHING) |-> !harq_wait_i[rec_q[ord_ptr_q].slot])
  else $error("wz_harq_wb: write-back started during the same-base wait");
  assert property (@(posedge clk_i) disable iff (!rst_ni) gen_start |-> !harq_wait_i[rec_q[gen_ctx].slot])
  else $error("wz_harq_wb: header written during the same-base wait");
  for (genvar c = 0; c < CTX_NUM; c++) begin : g_header_only
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (state_q[c] != WS_DONE) ##1 (state_q[c] == WS_DONE) && (mode_q[c] == WB_HEADER) |->
        $past(
        resp_valid && (resp.ctx == CTX_W'(c)) && (resp.kind == WK_HDR0)
    ))
    else $error("wz_harq_wb: header-only block done before its header was answered");
  end
`endif

endmodule
