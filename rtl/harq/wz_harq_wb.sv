// HARQ write-back of a block's headers and touched lines.
module wz_harq_wb
  import wz_pkg::*;
  import wz_harq_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  wz_job_t       [NUM_SLOTS-1:0] job_table_i,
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

  localparam int unsigned MAX_WRITES = 32;
  localparam int unsigned WCMD_DEPTH = 8;
  localparam int unsigned LINEQ_DEPTH = 4;
  localparam int unsigned DATA_DEPTH = 8;
  localparam int unsigned META_DEPTH = 8;
  localparam int unsigned HDR_DEPTH = 2;
  localparam int unsigned LINES_W = 7;
  localparam int unsigned DATA_CNT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned META_CNT_W = $clog2(META_DEPTH + 1);
  localparam int unsigned HDR_CNT_W = $clog2(HDR_DEPTH + 1);
  localparam int unsigned WRITES_W = $clog2(MAX_WRITES + 1);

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

  typedef enum logic [1:0] {
    WK_HDR0,
    WK_LINE,
    WK_HDR1
  } write_kind_e;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    write_kind_e      kind;
  } write_t;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    write_kind_e       kind;
    logic [PAGE_W-1:0] page;
  } hdr_addr_t;

  typedef struct packed {
    logic                  header;
    logic [BEAT_CNT_W-1:0] beats;   // data beats of a line
  } wcmd_t;

  typedef struct packed {
    logic [BUF_IDX_W-1:0]  buf_idx;
    logic [COL_W-1:0]      col;
    logic [BEAT_CNT_W-1:0] beats;
    logic [LANE_CNT_W-1:0] lanes;
    logic [31:0]           meta;
    logic                  last_line;
  } line_t;

  typedef struct packed {
    logic                  first;
    logic                  last;
    logic [LANE_CNT_W-1:0] lanes;
    logic [31:0]           meta;
    logic                  last_line;
    logic [BUF_IDX_W-1:0]  buf_idx;
  } rd_tag_t;

  typedef struct packed {
    logic [31:0] meta;
    logic [31:0] crc;
  } meta_t;

  // CONTEXTS
  wb_state_e                               state_q           [  CTX_NUM];
  wb_mode_e                                mode_q            [  CTX_NUM];
  blk_rec_t                                rec_q             [  CTX_NUM];
  logic        [                ROB_W-1:0] rob_q             [  CTX_NUM];
  logic        [            BUF_IDX_W-1:0] buf_q             [  CTX_NUM];
  logic        [              SB_COLS-1:0] touched_q         [  CTX_NUM];
  logic                                    wr_err_q          [  CTX_NUM];
  logic        [              LINES_W-1:0] lines_out_q       [  CTX_NUM];
  logic                                    lines_issued_q    [  CTX_NUM];
  logic                                    li_passed_q       [  CTX_NUM];
  logic        [                CTX_W-1:0] head_q;
  logic        [                CTX_W-1:0] tail_q;
  logic                                    live_q;

  logic                                    alloc;
  logic                                    dtx_abort;
  wb_mode_e                                alloc_mode;
  logic                                    done_fire;
  logic                                    harq_err_q;

  // ORDER
  logic        [                CTX_W-1:0] ord_ptr_q;
  logic                                    ord_settle_q;
  logic                                    ord_blocked;
  logic                                    ord_waiting;
  logic                                    ord_advance;

  // HEADER GENERATOR
  logic                                    gen_start;
  logic        [                CTX_W-1:0] gen_ctx;
  logic                                    gen_found;
  logic                                    g1_valid_q;
  logic        [                CTX_W-1:0] g1_ctx_q;
  write_kind_e                             g1_kind_q;
  logic        [               PAGE_W-1:0] g1_page_q;
  logic        [      HDR_BYTES_CRC*8-1:0] g1_words_q;
  logic        [                     31:0] g1_crc_next;
  logic                                    g2_valid_q;
  hdr_addr_t                               g2_addr_q;
  logic        [          HARQ_DATA_W-1:0] g2_beat_q;
  logic                                    hdr_addr_ready;
  logic                                    hdr_addr_valid;
  hdr_addr_t                               hdr_addr_head;
  logic                                    hdr_beat_ready;
  logic                                    hdr_beat_valid;
  logic        [          HARQ_DATA_W-1:0] hdr_beat_head;
  logic                                    hdr_beat_pop;
  logic        [            HDR_CNT_W-1:0] hdr_addr_count;
  logic        [            HDR_CNT_W-1:0] hdr_beat_count;

  // LINE ISSUER
  logic        [                CTX_W-1:0] li_ptr_q;
  logic                                    li_run_q;
  logic        [              SB_COLS-1:0] li_map_q;
  logic        [                COL_W-1:0] li_col;
  logic                                    li_last;
  logic                                    li_pending;
  logic                                    li_skip;
  logic        [               PAGE_W-1:0] li_page;
  logic        [                  COL_W:0] li_offset;
  line_t                                   li_line;

  // AW CHANNEL
  harq_ax_t                                aw_q;
  logic                                    aw_valid_q;
  logic        [                CTX_W-1:0] aw_ctx_q;
  logic                                    aw_free;
  logic                                    take_header;
  logic                                    take_line;
  write_t                                  write_in;
  write_t                                  write_head;
  logic                                    write_ready;
  logic                                    write_valid;
  logic        [             WRITES_W-1:0] write_count;
  wcmd_t                                   wcmd_in;
  wcmd_t                                   wcmd_head;
  logic                                    wcmd_ready;
  logic                                    wcmd_valid;
  logic                                    wcmd_pop;
  logic        [ $clog2(WCMD_DEPTH+1)-1:0] wcmd_count;

  // BUFFER READS
  logic                                    lineq_ready;
  logic                                    lineq_valid;
  line_t                                   lineq_head;
  logic                                    lineq_pop;
  logic        [$clog2(LINEQ_DEPTH+1)-1:0] lineq_count;
  logic        [           BEAT_CNT_W-1:0] rd_beat_q;
  logic                                    rd_last_beat;
  logic                                    rd_fire;
  logic        [           DATA_CNT_W-1:0] inflight_q;
  logic        [           DATA_CNT_W-1:0] data_count;
  logic        [           META_CNT_W-1:0] meta_credit_q;
  rd_tag_t                                 rd_tag;
  rd_tag_t                                 tag_q             [SB_RD_LAT];
  logic                                    tag_valid_q       [SB_RD_LAT];

  // RETURN AND LINE CRC
  logic                                    c1_valid_q;
  rd_tag_t                                 c1_tag_q;
  logic        [               BANK_W-1:0] c1_data_q;
  logic        [               BANK_W-1:0] lane_mask;
  logic        [               BANK_W-1:0] c1_masked;
  logic                                    c2_valid_q;
  logic                                    c2_first_q;
  logic                                    c2_last_q;
  logic        [                     31:0] c2_meta_q;
  logic        [                     31:0] c2_part_q;
  logic        [                     31:0] c2_tail_q;
  logic        [                     31:0] data_part;
  logic        [                     31:0] tail_part;
  logic        [                     31:0] line_init;
  logic        [                     31:0] line_shifted;
  logic        [                     31:0] tail_shifted;
  logic        [                     31:0] line_state_q;
  logic                                    c3_valid_q;
  logic        [                     31:0] c3_meta_q;
  logic        [                     31:0] c3_tail_q;
  meta_t                                   meta_in;
  meta_t                                   meta_head;
  logic                                    meta_valid;
  logic                                    meta_pop;
  logic                                    meta_unused_ready;
  logic        [           META_CNT_W-1:0] meta_count;
  logic                                    data_valid;
  logic        [               BANK_W-1:0] data_head;
  logic                                    data_pop;
  logic                                    data_unused_ready;

  // W CHANNEL
  harq_w_t                                 w_q;
  logic                                    w_valid_q;
  logic                                    w_free;
  logic        [           BEAT_CNT_W-1:0] w_beat_q;

  // B CHANNEL
  logic                                    b_ready_q;
  logic                                    b_fire;
  logic                                    b_err;

  // RELEASE
  logic                                    rel_ret;
  logic                                    rel_now;
  logic                                    rel_ready;
  logic        [            BUF_IDX_W-1:0] rel_buf;
  logic        [                      1:0] rel_count;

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
  wz_harq_order u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_table_i(job_table_i),
      .job_page_i (rec_q[ord_ptr_q].job_page),
      .job_idx_i  (rec_q[ord_ptr_q].job_idx),
      .blocked_o  (ord_blocked)
  );

  assign ord_waiting = (state_q[ord_ptr_q] == WS_ORDER);
  assign ord_advance = ord_waiting &&
      ((mode_q[ord_ptr_q] == WB_NOTHING) || (ord_settle_q && !ord_blocked));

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

  assign gen_start = gen_found && !g1_valid_q && !g2_valid_q &&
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

  wz_fifo #(
      .data_t(hdr_addr_t),
      .DEPTH (HDR_DEPTH)
  ) u_hdr_addr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (g2_addr_q),
      .in_valid_i (g2_valid_q),
      .in_ready_o (hdr_addr_ready),
      .out_data_o (hdr_addr_head),
      .out_valid_o(hdr_addr_valid),
      .out_ready_i(take_header),
      .count_o    (hdr_addr_count)
  );

  wz_fifo #(
      .data_t(logic [HARQ_DATA_W-1:0]),
      .DEPTH (HDR_DEPTH)
  ) u_hdr_beat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (g2_beat_q),
      .in_valid_i (g2_valid_q),
      .in_ready_o (hdr_beat_ready),
      .out_data_o (hdr_beat_head),
      .out_valid_o(hdr_beat_valid),
      .out_ready_i(hdr_beat_pop),
      .count_o    (hdr_beat_count)
  );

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
  assign li_offset = {1'b0, li_col} + 1'b1;
  assign li_page = rec_q[li_ptr_q].blk_page + PAGE_W'(li_offset[COL_W:3]);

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

  // AW CHANNEL
  assign aw_free = !aw_valid_q || aw_ready_i;
  assign take_header = aw_free && hdr_addr_valid && write_ready && wcmd_ready;
  assign take_line = aw_free && !hdr_addr_valid && li_run_q && write_ready && wcmd_ready &&
      lineq_ready;

  always_comb begin
    write_in.ctx   = take_header ? hdr_addr_head.ctx : li_ptr_q;
    write_in.kind  = take_header ? hdr_addr_head.kind : WK_LINE;
    wcmd_in.header = take_header;
    wcmd_in.beats  = take_header ? '0 : li_line.beats;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
      aw_ctx_q   <= '0;
    end else begin
      if (take_header || take_line) begin
        aw_valid_q <= 1'b1;
        aw_ctx_q   <= write_in.ctx;
        aw_q.id    <= HARQ_ID_W'(1);
        aw_q.size  <= 3'($clog2(HARQ_DATA_W / 8));
        aw_q.burst <= BURST_INCR;
        if (take_header) begin
          aw_q.addr <= {hdr_addr_head.page, 12'h000};
          aw_q.len  <= '0;
        end else begin
          aw_q.addr <= {li_page, li_offset[2:0], 9'h000};
          aw_q.len  <= 8'(li_line.beats);
        end
      end else if (aw_ready_i) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign aw_o       = aw_q;
  assign aw_valid_o = aw_valid_q;

  // Write responses return in AW order on ID 1.
  wz_fifo #(
      .data_t(write_t),
      .DEPTH (MAX_WRITES)
  ) u_writes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (write_in),
      .in_valid_i (take_header || take_line),
      .in_ready_o (write_ready),
      .out_data_o (write_head),
      .out_valid_o(write_valid),
      .out_ready_i(b_fire),
      .count_o    (write_count)
  );

  wz_fifo #(
      .data_t(wcmd_t),
      .DEPTH (WCMD_DEPTH)
  ) u_wcmd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (wcmd_in),
      .in_valid_i (take_header || take_line),
      .in_ready_o (wcmd_ready),
      .out_data_o (wcmd_head),
      .out_valid_o(wcmd_valid),
      .out_ready_i(wcmd_pop),
      .count_o    (wcmd_count)
  );

  wz_fifo #(
      .data_t(line_t),
      .DEPTH (LINEQ_DEPTH)
  ) u_lineq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (li_line),
      .in_valid_i (take_line),
      .in_ready_o (lineq_ready),
      .out_data_o (lineq_head),
      .out_valid_o(lineq_valid),
      .out_ready_i(lineq_pop),
      .count_o    (lineq_count)
  );

  // BUFFER READS
  // A read is issued only with room for its data and, on a line's first beat,
  // for its meta beat, because returned data cannot be held off.
  assign rd_last_beat = (rd_beat_q == lineq_head.beats - 1'b1);
  assign wb_rd_valid_o = lineq_valid && ((data_count + inflight_q) < DATA_CNT_W'(DATA_DEPTH)) &&
      ((rd_beat_q != '0) || (meta_credit_q != '0));
  assign wb_rd_addr_o.buf_idx = lineq_head.buf_idx;
  assign wb_rd_addr_o.addr.bank = rd_beat_q;
  assign wb_rd_addr_o.addr.col = lineq_head.col;
  assign rd_fire = wb_rd_valid_o && wb_rd_ready_i;
  assign lineq_pop = rd_fire && rd_last_beat;

  always_comb begin
    rd_tag.first     = (rd_beat_q == '0);
    rd_tag.last      = rd_last_beat;
    rd_tag.lanes     = lineq_head.lanes;
    rd_tag.meta      = lineq_head.meta;
    rd_tag.last_line = lineq_head.last_line && rd_last_beat;
    rd_tag.buf_idx   = lineq_head.buf_idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_beat_q     <= '0;
      inflight_q    <= '0;
      meta_credit_q <= META_CNT_W'(META_DEPTH);
      for (int unsigned s = 0; s < SB_RD_LAT; s++) begin
        tag_valid_q[s] <= 1'b0;
        tag_q[s]       <= '0;
      end
    end else begin
      if (rd_fire) begin
        rd_beat_q <= rd_last_beat ? '0 : rd_beat_q + 1'b1;
      end
      inflight_q <= inflight_q + DATA_CNT_W'(rd_fire) - DATA_CNT_W'(c1_valid_q);
      meta_credit_q <= meta_credit_q - META_CNT_W'(rd_fire && (rd_beat_q == '0)) +
          META_CNT_W'(meta_pop);
      tag_valid_q[0] <= rd_fire;
      tag_q[0] <= rd_tag;
      for (int unsigned s = 1; s < SB_RD_LAT; s++) begin
        tag_valid_q[s] <= tag_valid_q[s-1];
        tag_q[s]       <= tag_q[s-1];
      end
    end
  end

  // RETURN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c1_tag_q   <= '0;
      c1_data_q  <= '0;
    end else begin
      c1_valid_q <= wb_rd_data_valid_i;
      if (wb_rd_data_valid_i) begin
        c1_tag_q  <= tag_q[SB_RD_LAT-1];
        c1_data_q <= wb_rd_data_i;
      end
    end
  end

  // Lanes at or above Zc are written as zero whatever the buffer holds.
  always_comb begin
    for (int unsigned b = 0; b < BANK_LANES; b++) begin
      lane_mask[b*LLR_W+:LLR_W] = (!c1_tag_q.last || (LANE_CNT_W'(b) < c1_tag_q.lanes)) ? '1 : '0;
    end
  end
  assign c1_masked = c1_data_q & lane_mask;

  wz_fifo #(
      .data_t(logic [BANK_W-1:0]),
      .DEPTH (DATA_DEPTH)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (c1_masked),
      .in_valid_i (c1_valid_q),
      .in_ready_o (data_unused_ready),
      .out_data_o (data_head),
      .out_valid_o(data_valid),
      .out_ready_i(data_pop),
      .count_o    (data_count)
  );

  // LINE CRC
  wz_harq_crc32 #(
      .DATA_W(BANK_W)
  ) u_data_part (
      .data_i (c1_masked),
      .state_i('0),
      .state_o(data_part)
  );

  wz_harq_crc32 #(
      .DATA_W(32)
  ) u_tail_part (
      .data_i (c1_tag_q.meta),
      .state_i('0),
      .state_o(tail_part)
  );

  wz_harq_crc32 #(
      .DATA_W(BANK_W)
  ) u_line_init (
      .data_i ('0),
      .state_i('1),
      .state_o(line_init)
  );

  wz_harq_crc32 #(
      .DATA_W(BANK_W)
  ) u_line_state (
      .data_i ('0),
      .state_i(line_state_q),
      .state_o(line_shifted)
  );

  wz_harq_crc32 #(
      .DATA_W(32)
  ) u_tail_state (
      .data_i ('0),
      .state_i(line_state_q),
      .state_o(tail_shifted)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q   <= 1'b0;
      c2_first_q   <= 1'b0;
      c2_last_q    <= 1'b0;
      c2_meta_q    <= '0;
      c2_part_q    <= '0;
      c2_tail_q    <= '0;
      line_state_q <= '0;
      c3_valid_q   <= 1'b0;
      c3_meta_q    <= '0;
      c3_tail_q    <= '0;
    end else begin
      c2_valid_q <= c1_valid_q;
      if (c1_valid_q) begin
        c2_first_q <= c1_tag_q.first;
        c2_last_q  <= c1_tag_q.last;
        c2_meta_q  <= c1_tag_q.meta;
        c2_part_q  <= data_part;
        c2_tail_q  <= tail_part;
      end
      if (c2_valid_q) begin
        line_state_q <= (c2_first_q ? line_init : line_shifted) ^ c2_part_q;
      end
      c3_valid_q <= c2_valid_q && c2_last_q;
      if (c2_valid_q && c2_last_q) begin
        c3_meta_q <= c2_meta_q;
        c3_tail_q <= c2_tail_q;
      end
    end
  end

  assign meta_in.meta = c3_meta_q;
  assign meta_in.crc  = tail_shifted ^ c3_tail_q ^ 32'hFFFF_FFFF;

  wz_fifo #(
      .data_t(meta_t),
      .DEPTH (META_DEPTH)
  ) u_meta (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (meta_in),
      .in_valid_i (c3_valid_q),
      .in_ready_o (meta_unused_ready),
      .out_data_o (meta_head),
      .out_valid_o(meta_valid),
      .out_ready_i(meta_pop),
      .count_o    (meta_count)
  );

  // W CHANNEL
  assign w_free = !w_valid_q || w_ready_i;
  assign hdr_beat_pop = w_free && wcmd_valid && wcmd_head.header && hdr_beat_valid;
  assign data_pop = w_free && wcmd_valid && !wcmd_head.header &&
      (w_beat_q != wcmd_head.beats) && data_valid;
  assign meta_pop = w_free && wcmd_valid && !wcmd_head.header &&
      (w_beat_q == wcmd_head.beats) && meta_valid;
  assign wcmd_pop = hdr_beat_pop || meta_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_q       <= '0;
      w_beat_q  <= '0;
    end else begin
      if (hdr_beat_pop || data_pop || meta_pop) begin
        w_valid_q <= 1'b1;
        w_q.strb  <= '1;
        w_q.last  <= hdr_beat_pop || meta_pop;
        if (hdr_beat_pop) begin
          w_q.data <= hdr_beat_head;
        end else if (data_pop) begin
          w_q.data <= data_head;
          w_beat_q <= w_beat_q + 1'b1;
        end else begin
          w_q.data <= {192'h0, meta_head.meta, meta_head.crc};
          w_beat_q <= '0;
        end
      end else if (w_ready_i) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  assign w_o       = w_q;
  assign w_valid_o = w_valid_q;

  // B CHANNEL
  assign b_ready_o = b_ready_q;
  assign b_fire    = b_valid_i && b_ready_q;
  assign b_err     = b_i.resp[1];

  // RELEASE
  // A buffer is released after the data of its last line read has returned,
  // or at once when the block reads nothing. Returns win a tie.
  assign rel_ret   = c1_valid_q && c1_tag_q.last_line;
  assign rel_now   = rel_ret || li_skip;
  assign rel_buf   = rel_ret ? c1_tag_q.buf_idx : buf_q[li_ptr_q];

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
      live_q       <= 1'b0;
      b_ready_q    <= 1'b0;
      harq_err_q   <= 1'b0;
      head_q       <= '0;
      tail_q       <= '0;
      ord_ptr_q    <= '0;
      ord_settle_q <= 1'b0;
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
      end
    end else begin
      live_q       <= 1'b1;
      b_ready_q    <= 1'b1;
      harq_err_q   <= done_fire && (rec_q[head_q].integrity || wr_err_q[head_q]);
      ord_settle_q <= ord_waiting && !ord_advance;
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

        if (b_fire && (CTX_W'(c) == write_head.ctx)) begin
          if (b_err) begin
            wr_err_q[c] <= 1'b1;
          end
          unique case (write_head.kind)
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o && !aw_ready_i |=>
                   aw_valid_o && $stable(
      aw_o
  ))
  else $error("wz_harq_wb: AW changed before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_o && !w_ready_i |=>
                   w_valid_o && $stable(
      w_o
  ))
  else $error("wz_harq_wb: W changed before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_rd_valid_o && !wb_rd_ready_i |=>
                   wb_rd_valid_o && $stable(
      wb_rd_addr_o
  ))
  else $error("wz_harq_wb: buffer read dropped before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o && !done_ready_i |=>
                   done_valid_o && $stable(
      done_o
  ))
  else $error("wz_harq_wb: done changed before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wb_rd_data_valid_i == tag_valid_q[SB_RD_LAT-1])
  else $error("wz_harq_wb: buffer data not SB_RD_LAT cycles after its read");
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> write_valid &&
                   b_i.id == HARQ_ID_W'(1'b1))
  else $error("wz_harq_wb: write response without an outstanding write");
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o |->
                   aw_o.addr[ADDR_W-1:12] - rec_q[aw_ctx_q].blk_page < PAGE_W'(BLK_PAGES))
  else $error("wz_harq_wb: write outside the block image");
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_line |->
                   state_q[li_ptr_q] == WS_LINES)
  else $error("wz_harq_wb: line written before the header invalid response");
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_line |-> !lines_issued_q[li_ptr_q])
  else $error("wz_harq_wb: lines of a block issued twice");
  assert property (@(posedge clk_i) disable iff (!rst_ni) gen_start &&
                   state_q[gen_ctx] == WS_HDR1 |-> lines_out_q[gen_ctx] == '0)
  else $error("wz_harq_wb: final header before all line responses");
  assert property (@(posedge clk_i) disable iff (!rst_ni) c1_valid_q |-> data_unused_ready)
  else $error("wz_harq_wb: data FIFO overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) c3_valid_q |-> meta_unused_ready)
  else $error("wz_harq_wb: meta FIFO overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) g2_valid_q |->
                   hdr_addr_ready && hdr_beat_ready)
  else $error("wz_harq_wb: header FIFO overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   meta_credit_q + meta_count <= META_CNT_W'(META_DEPTH))
  else $error("wz_harq_wb: meta credit out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_count <= WRITES_W'(MAX_WRITES))
  else $error("wz_harq_wb: write tracking overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_now |-> rel_ready)
  else $error("wz_harq_wb: release lost");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_count <= 2'd1)
  else $error("wz_harq_wb: release queue backed up");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wcmd_count <= $bits(
      wcmd_count
  )'(WCMD_DEPTH) && lineq_count <= $bits(
      lineq_count
  )'(LINEQ_DEPTH))
  else $error("wz_harq_wb: command queue overflow");
`endif

endmodule
