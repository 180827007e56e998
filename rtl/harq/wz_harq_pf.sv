// HARQ prefill, reading a block's header and lines into its soft buffer.
module wz_harq_pf
  import wz_pkg::*;
  import wz_harq_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic          [NUM_SLOTS-1:0] accepted_i,
    input  logic          [NUM_SLOTS-1:0] harq_wait_i,
    output logic          [   SLOT_W-1:0] ctx_slot_o,
    input  wz_harq_ctx_t                  ctx_i,
    input  wz_blk_alloc_t                 pf_req_i,
    input  logic                          pf_req_valid_i,
    output logic                          pf_req_ready_o,
    output harq_ax_t                      ar_o,
    output logic                          ar_valid_o,
    input  logic                          ar_ready_i,
    input  harq_r_t                       r_i,
    input  logic                          r_valid_i,
    output logic                          r_ready_o,
    output logic                          pf_wr_valid_o,
    output wz_sb_gaddr_t                  pf_wr_addr_o,
    output logic          [   BANK_W-1:0] pf_wr_data_o,
    output wz_pf_done_t                   pf_done_o,
    output logic                          pf_done_valid_o,
    input  logic                          pf_done_ready_i,
    output logic                          rec_valid_o,
    output logic          [    ROB_W-1:0] rec_rob_o,
    output blk_rec_t                      rec_o
);

  localparam int unsigned MAX_READS = 32;
  localparam int unsigned READS_W = $clog2(MAX_READS + 2);
  localparam int unsigned PEND_W = 7;  // bursts of one block, at most 67

  typedef enum logic [1:0] {
    PF_FREE,
    PF_LOAD,
    PF_ACTIVE
  } ctx_state_e;

  typedef enum logic {
    HS_SCAN,
    HS_WAIT
  } header_state_e;

  typedef enum logic {
    LS_WAIT,
    LS_LINES
  } issue_state_e;

  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic                  header;
    logic [COL_W-1:0]      col;
    logic [BEAT_CNT_W-1:0] beats;   // data beats, the meta beat follows
  } burst_t;

  // CONTEXTS
  ctx_state_e                      state_q          [CTX_NUM];
  blk_rec_t                        rec_q            [CTX_NUM];
  logic          [      ROB_W-1:0] rob_q            [CTX_NUM];
  logic          [  BUF_IDX_W-1:0] buf_q            [CTX_NUM];
  logic                            header_ok_q      [CTX_NUM];  // verdict known
  logic                            usable_q         [CTX_NUM];
  logic                            header_passed_q  [CTX_NUM];  // header issued or not needed
  logic                            issued_q         [CTX_NUM];  // no more reads will be issued
  logic          [     PEND_W-1:0] pending_q        [CTX_NUM];  // bursts not yet checked
  logic          [     PAGE_W-5:0] page_next_q      [CTX_NUM];  // block page above bit 3, plus one
  logic          [      CTX_W-1:0] head_q;
  logic          [      CTX_W-1:0] tail_q;

  logic                            alloc;
  logic          [     SLOT_W-1:0] alloc_slot;
  logic                            done_fire;

  // HEADER ISSUER
  header_state_e                   header_state_q;
  logic          [      CTX_W-1:0] header_ctx_q;
  logic                            header_wait;
  logic                            header_pending;
  logic                            header_bypass;
  logic                            header_want;
  logic                            issue_header;

  // LINE ISSUER
  issue_state_e                    issue_state_q;
  logic          [      CTX_W-1:0] line_ctx_q;
  logic          [    SB_COLS-1:0] line_map_q;
  logic                            line_pending;
  logic                            line_bypass;
  logic                            line_wait;
  logic                            line_start;
  logic          [    SB_COLS-1:0] issue_map;
  logic                            issue_line;
  logic                            issue_finish;
  logic          [      CTX_W-1:0] issue_ctx;
  logic          [      COL_W-1:0] issue_col;
  logic          [     PAGE_W-1:0] line_page;
  logic          [        COL_W:0] line_offset;
  logic          [            4:0] page_low;

  // READ TRACKING
  harq_ax_t                        ar_q;
  logic          [      CTX_W-1:0] ar_ctx_q;
  logic                            live_q;
  logic                            ar_valid_q;
  logic                            ar_free;
  burst_t                          track_in;
  burst_t                          track_head;
  logic                            track_push;
  logic                            track_ready;
  logic                            read_room;
  logic                            track_valid;
  logic                            track_pop;
  logic          [    READS_W-1:0] track_count;
  logic          [ BEAT_CNT_W-1:0] beat_q;
  logic                            r_ready_q;

  // CHECK PIPELINE
  logic                            s1_valid_q;
  logic                            s1_header_q;
  logic                            s1_meta_q;
  logic                            s1_first_q;
  logic                            s1_err_q;
  logic          [      CTX_W-1:0] s1_ctx_q;
  logic          [      COL_W-1:0] s1_col_q;
  logic          [ BEAT_CNT_W-1:0] s1_beat_q;
  logic          [  BUF_IDX_W-1:0] s1_buf_q;
  logic          [HARQ_DATA_W-1:0] s1_data_q;
  hdr_params_t                     s1_params;

  logic                            h2_valid_q;
  logic          [      CTX_W-1:0] h2_ctx_q;
  logic                            h2_err_q;
  logic                            h2_magic_q;
  logic                            h2_match_q;
  logic          [           31:0] h2_sum_q;
  logic          [           31:0] h2_crc_q;
  logic          [    SB_COLS-1:0] h2_map_q;
  logic          [           31:0] header_next;
  logic                            header_crc_ok;
  logic                            header_verdict;
  logic                            header_usable;
  logic                            header_absent;
  logic                            header_integrity;

  logic                            l2_valid_q;
  logic                            l2_meta_q;
  logic                            l2_first_q;
  logic                            l2_err_q;
  logic          [      CTX_W-1:0] l2_ctx_q;
  logic          [           31:0] l2_part_q;
  logic          [           31:0] l2_meta_crc_q;
  logic                            l2_meta_ok_q;
  logic          [           31:0] line_part;
  logic          [           31:0] tail_part;
  logic          [           31:0] line_init;

  logic          [           31:0] line_state_q;
  logic          [           31:0] line_shifted;
  logic          [           31:0] tail_shifted;
  logic                            l3_valid_q;
  logic          [      CTX_W-1:0] l3_ctx_q;
  logic                            l3_bad_q;
  logic          [           31:0] l3_crc_q;
  logic          [           31:0] l3_meta_crc_q;
  logic                            line_verdict;
  logic                            line_bad;

  // ACCEPT
  assign pf_req_ready_o = live_q && (state_q[tail_q] == PF_FREE);
  assign alloc = pf_req_valid_i && pf_req_ready_o;
  assign alloc_slot = pf_req_i.tag.slot;
  assign ctx_slot_o = alloc_slot;

  // DONE, in block order
  assign pf_done_valid_o = (state_q[head_q] == PF_ACTIVE) && issued_q[head_q] &&
      (pending_q[head_q] == '0);
  assign done_fire = pf_done_valid_o && pf_done_ready_i;
  assign pf_done_o.buf_idx = buf_q[head_q];
  assign pf_done_o.clear = rec_q[head_q].combine && !rec_q[head_q].skip &&
      !(usable_q[head_q] && !rec_q[head_q].integrity);

  always_comb begin
    rec_o = rec_q[head_q];
    if (!usable_q[head_q] || rec_q[head_q].integrity) begin
      rec_o.prior_map = '0;
    end
  end
  assign rec_valid_o = done_fire;
  assign rec_rob_o = rob_q[head_q];

  // SAME-BASE WAIT
  // Sampled on every issue, never latched, because the older job can leave
  // and its slot can be refilled while this block waits.
  assign header_wait = harq_wait_i[rec_q[header_ctx_q].slot];
  assign line_wait = harq_wait_i[rec_q[line_ctx_q].slot];

  // HEADER ISSUER
  assign ar_free = !ar_valid_q || ar_ready_i;
  assign header_pending = (state_q[header_ctx_q] == PF_ACTIVE) && !header_passed_q[header_ctx_q];
  assign header_bypass = (header_state_q == HS_SCAN) && header_pending &&
      (!rec_q[header_ctx_q].combine || rec_q[header_ctx_q].skip);
  assign header_want = (header_state_q == HS_WAIT) && !header_wait;
  assign issue_header = header_want && ar_free && read_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_state_q <= HS_SCAN;
      header_ctx_q   <= '0;
    end else begin
      if (header_bypass || issue_header) begin
        header_state_q <= HS_SCAN;
        header_ctx_q   <= header_ctx_q + 1'b1;
      end else if (header_pending) begin
        header_state_q <= HS_WAIT;
      end
    end
  end

  // LINE ISSUER
  // The first line of a block comes straight from the verdict's bitmap, so
  // moving on to a block whose header is in costs no AR cycle.
  assign line_pending = (state_q[line_ctx_q] == PF_ACTIVE) && header_passed_q[line_ctx_q] &&
      !issued_q[line_ctx_q];
  assign line_bypass = (issue_state_q == LS_WAIT) && line_pending &&
      (!rec_q[line_ctx_q].combine || rec_q[line_ctx_q].skip ||
       (header_ok_q[line_ctx_q] && !usable_q[line_ctx_q]));
  assign line_start = (issue_state_q == LS_WAIT) && line_pending && rec_q[line_ctx_q].combine &&
      !rec_q[line_ctx_q].skip && header_ok_q[line_ctx_q] && usable_q[line_ctx_q];

  assign issue_map = (issue_state_q == LS_LINES) ? line_map_q : rec_q[line_ctx_q].prior_map;
  assign issue_col = first_col(issue_map);
  assign issue_line = (line_start || (issue_state_q == LS_LINES)) && (issue_map != '0) &&
      !rec_q[line_ctx_q].integrity && !line_wait && !header_want && ar_free && read_room;

  always_comb begin
    issue_finish = line_bypass;
    if (line_start || (issue_state_q == LS_LINES)) begin
      issue_finish = (issue_map == '0) || rec_q[line_ctx_q].integrity ||
          (issue_line && (clear_first(issue_map) == '0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_state_q <= LS_WAIT;
      line_ctx_q <= '0;
      line_map_q <= '0;
    end else begin
      if (issue_finish) begin
        issue_state_q <= LS_WAIT;
        line_ctx_q <= line_ctx_q + 1'b1;
      end else if (line_start) begin
        issue_state_q <= LS_LINES;
      end
      if (issue_line) begin
        line_map_q <= clear_first(issue_map);
      end else if (line_start) begin
        line_map_q <= issue_map;
      end
    end
  end

  // AR CHANNEL
  // Lines sit at 512 (j + 1) inside the 4 KiB aligned block image, so the page
  // takes the carry of (j + 1) / 8 and no burst crosses a page.
  assign issue_ctx = issue_header ? header_ctx_q : line_ctx_q;
  assign line_offset = {1'b0, issue_col} + 1'b1;

  // A line lies at most 8 pages above the block page, so only the low four
  // bits are added and their carry picks the precomputed upper part. This
  // keeps a full-width add off the issue path.
  assign page_low = {1'b0, rec_q[line_ctx_q].blk_page[3:0]} + 5'(line_offset[COL_W:3]);
  assign line_page = {
    page_low[4] ? page_next_q[line_ctx_q] : rec_q[line_ctx_q].blk_page[PAGE_W-1:4], page_low[3:0]
  };

  always_comb begin
    track_in.ctx    = issue_ctx;
    track_in.header = issue_header;
    track_in.col    = issue_col;
    track_in.beats  = data_beats(rec_q[line_ctx_q].params.zc);
  end
  assign track_push = issue_header || issue_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
      ar_ctx_q   <= '0;
    end else begin
      if (track_push) begin
        ar_valid_q <= 1'b1;
        ar_ctx_q   <= issue_ctx;
        ar_q.id    <= '0;
        ar_q.size  <= 3'($clog2(HARQ_DATA_W / 8));
        ar_q.burst <= BURST_INCR;
        if (issue_header) begin
          ar_q.addr <= {rec_q[header_ctx_q].blk_page, 12'h000};
          ar_q.len  <= '0;
        end else begin
          ar_q.addr <= {line_page, line_offset[2:0], 9'h000};
          ar_q.len  <= 8'(track_in.beats);
        end
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign ar_o       = ar_q;
  assign ar_valid_o = ar_valid_q;

  // Reads return in order on one ID, so a FIFO of issued bursts names every beat.
  // The spare entry lets a read reuse the slot freed by RLAST in the same
  // cycle, and read_room still keeps 32 reads outstanding at most.
  assign read_room  = (track_count < READS_W'(MAX_READS)) || track_pop;

  wz_fifo #(
      .data_t(burst_t),
      .DEPTH (MAX_READS + 1)
  ) u_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (track_in),
      .in_valid_i (track_push),
      .in_ready_o (track_ready),
      .out_data_o (track_head),
      .out_valid_o(track_valid),
      .out_ready_i(track_pop),
      .count_o    (track_count)
  );

  // R CHANNEL
  // RREADY is high from the first cycle after reset. Every beat lands in the
  // block's own buffer or the check pipeline, so nothing can back-pressure it.
  assign track_pop = r_valid_i && r_ready_q && r_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q   <= 1'b0;
      live_q      <= 1'b0;
      beat_q      <= '0;
      s1_valid_q  <= 1'b0;
      s1_header_q <= 1'b0;
      s1_meta_q   <= 1'b0;
      s1_first_q  <= 1'b0;
      s1_err_q    <= 1'b0;
      s1_ctx_q    <= '0;
      s1_col_q    <= '0;
      s1_beat_q   <= '0;
      s1_buf_q    <= '0;
    end else begin
      r_ready_q  <= 1'b1;
      live_q     <= 1'b1;
      s1_valid_q <= r_valid_i && r_ready_q;
      if (r_valid_i && r_ready_q) begin
        beat_q      <= r_i.last ? '0 : beat_q + 1'b1;
        s1_header_q <= track_head.header;
        s1_meta_q   <= track_head.header || (beat_q == track_head.beats);
        s1_first_q  <= (beat_q == '0);
        s1_err_q    <= r_i.resp[1];
        s1_ctx_q    <= track_head.ctx;
        s1_col_q    <= track_head.col;
        s1_beat_q   <= beat_q;
        s1_buf_q    <= buf_q[track_head.ctx];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i && r_ready_q) begin
      s1_data_q <= r_i.data;
    end
  end

  // Data beats go straight to the buffer. A failed block is cleared by
  // dispatch after pf_done, which waits for its last beat.
  assign pf_wr_valid_o = s1_valid_q && !s1_meta_q;
  assign pf_wr_addr_o.buf_idx = s1_buf_q;
  assign pf_wr_addr_o.addr.bank = s1_beat_q;
  assign pf_wr_addr_o.addr.col = s1_col_q;
  assign pf_wr_data_o = s1_data_q;

  // HEADER CHECK
  assign s1_params = rec_q[s1_ctx_q].params;

  wz_harq_crc32 #(
      .DATA_W(HDR_BYTES_CRC * 8)
  ) u_header_crc (
      .data_i (s1_data_q[HDR_BYTES_CRC*8-1:0]),
      .state_i('1),
      .state_o(header_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h2_valid_q <= 1'b0;
      h2_ctx_q   <= '0;
      h2_err_q   <= 1'b0;
      h2_magic_q <= 1'b0;
      h2_match_q <= 1'b0;
      h2_sum_q   <= '0;
      h2_crc_q   <= '0;
      h2_map_q   <= '0;
    end else begin
      h2_valid_q <= s1_valid_q && s1_header_q;
      if (s1_valid_q && s1_header_q) begin
        h2_ctx_q <= s1_ctx_q;
        h2_err_q <= s1_err_q;
        h2_magic_q <= (s1_data_q[31:0] == HDR_MAGIC);
        h2_match_q <= s1_data_q[49] && (s1_data_q[47:32] == s1_params.harq_id) &&
            (s1_data_q[48] == s1_params.bg2) && (s1_data_q[72:64] == s1_params.zc) &&
            (s1_data_q[95:80] == 16'(s1_params.ncb)) && (s1_data_q[109:96] == s1_params.kp) &&
            (s1_data_q[119:112] == s1_params.blk);
        h2_sum_q <= header_next;
        h2_crc_q <= s1_data_q[255:224];
        h2_map_q <= s1_data_q[128+:SB_COLS];
      end
    end
  end

  // A wrong magic means no image was ever written, which is an absent prior. A
  // bad CRC under a good magic is corruption.
  assign header_crc_ok = ((h2_sum_q ^ 32'hFFFF_FFFF) == h2_crc_q);
  assign header_verdict = h2_valid_q;
  assign header_integrity = h2_err_q || (h2_magic_q && !header_crc_ok);
  assign header_absent = !h2_err_q && (!h2_magic_q || (header_crc_ok && !h2_match_q));
  assign header_usable = !h2_err_q && h2_magic_q && header_crc_ok && h2_match_q;

  // LINE CHECK
  wz_harq_crc32 #(
      .DATA_W(HARQ_DATA_W)
  ) u_line_data (
      .data_i (s1_data_q),
      .state_i('0),
      .state_o(line_part)
  );

  wz_harq_crc32 #(
      .DATA_W(HARQ_DATA_W)
  ) u_line_init (
      .data_i ('0),
      .state_i('1),
      .state_o(line_init)
  );

  wz_harq_crc32 #(
      .DATA_W(32)
  ) u_line_tail (
      .data_i (meta_word(s1_params.harq_id, s1_params.blk, s1_col_q)),
      .state_i('0),
      .state_o(tail_part)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_valid_q    <= 1'b0;
      l2_meta_q     <= 1'b0;
      l2_first_q    <= 1'b0;
      l2_err_q      <= 1'b0;
      l2_ctx_q      <= '0;
      l2_part_q     <= '0;
      l2_meta_crc_q <= '0;
      l2_meta_ok_q  <= 1'b0;
    end else begin
      l2_valid_q <= s1_valid_q && !s1_header_q;
      if (s1_valid_q && !s1_header_q) begin
        l2_meta_q  <= s1_meta_q;
        l2_first_q <= s1_first_q;
        l2_err_q   <= (s1_first_q ? 1'b0 : l2_err_q) | s1_err_q;
        l2_ctx_q   <= s1_ctx_q;
        l2_part_q  <= s1_meta_q ? tail_part : line_part;
        if (s1_meta_q) begin
          l2_meta_crc_q <= s1_data_q[31:0];
          l2_meta_ok_q <= (s1_data_q[63:32] == meta_word(
              s1_params.harq_id, s1_params.blk, s1_col_q
          )) && (s1_data_q[255:64] == '0);
        end
      end
    end
  end

  wz_harq_crc32 #(
      .DATA_W(HARQ_DATA_W)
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
      line_state_q  <= '0;
      l3_valid_q    <= 1'b0;
      l3_ctx_q      <= '0;
      l3_bad_q      <= 1'b0;
      l3_crc_q      <= '0;
      l3_meta_crc_q <= '0;
    end else begin
      l3_valid_q <= l2_valid_q && l2_meta_q;
      if (l2_valid_q && !l2_meta_q) begin
        line_state_q <= (l2_first_q ? line_init : line_shifted) ^ l2_part_q;
      end
      if (l2_valid_q && l2_meta_q) begin
        l3_ctx_q      <= l2_ctx_q;
        l3_bad_q      <= l2_err_q || !l2_meta_ok_q;
        l3_crc_q      <= tail_shifted ^ l2_part_q ^ 32'hFFFF_FFFF;
        l3_meta_crc_q <= l2_meta_crc_q;
      end
    end
  end

  assign line_verdict = l3_valid_q;
  assign line_bad = l3_bad_q || (l3_crc_q != l3_meta_crc_q);

  // CONTEXT UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      for (int unsigned c = 0; c < CTX_NUM; c++) begin
        state_q[c]         <= PF_FREE;
        rec_q[c]           <= '0;
        rob_q[c]           <= '0;
        buf_q[c]           <= '0;
        header_ok_q[c]     <= 1'b0;
        usable_q[c]        <= 1'b0;
        header_passed_q[c] <= 1'b0;
        issued_q[c]        <= 1'b0;
        pending_q[c]       <= '0;
        page_next_q[c]     <= '0;
      end
    end else begin
      if (alloc) begin
        tail_q <= tail_q + 1'b1;
      end
      if (done_fire) begin
        head_q <= head_q + 1'b1;
      end

      for (int unsigned c = 0; c < CTX_NUM; c++) begin
        logic [PEND_W-1:0] pending_next;

        // The job context arrives one cycle after the request is taken, and
        // is latched then, as the job can leave the table before write-back ends.
        if (alloc && (CTX_W'(c) == tail_q)) begin
          state_q[c]          <= PF_LOAD;
          rob_q[c]            <= pf_req_i.rob;
          buf_q[c]            <= pf_req_i.buf_idx;
          header_ok_q[c]      <= 1'b0;
          usable_q[c]         <= 1'b0;
          header_passed_q[c]  <= 1'b0;
          issued_q[c]         <= 1'b0;
          rec_q[c]            <= '0;
          rec_q[c].slot       <= alloc_slot;
          rec_q[c].params.blk <= pf_req_i.tag.blk;
          rec_q[c].skip       <= !accepted_i[alloc_slot];
        end

        page_next_q[c] <= rec_q[c].blk_page[PAGE_W-1:4] + 1'b1;

        if (state_q[c] == PF_LOAD) begin
          state_q[c] <= PF_ACTIVE;
          rec_q[c].params.harq_id <= ctx_i.harq_id;
          rec_q[c].params.bg2 <= ctx_i.bg2;
          rec_q[c].params.zc <= ctx_i.zc;
          rec_q[c].params.ncb <= ctx_i.ncb;
          rec_q[c].params.kp <= ctx_i.kp;
          rec_q[c].combine <= ctx_i.combine;

          rec_q[c].blk_page <= ctx_i.page +
              PAGE_W'({rec_q[c].params.blk, 3'b000}) + PAGE_W'(rec_q[c].params.blk);
        end

        if ((header_bypass || issue_header) && (CTX_W'(c) == header_ctx_q)) begin
          header_passed_q[c] <= 1'b1;
        end
        if (issue_finish && (CTX_W'(c) == line_ctx_q)) begin
          issued_q[c] <= 1'b1;
        end

        if (header_verdict && (CTX_W'(c) == h2_ctx_q)) begin
          header_ok_q[c]        <= 1'b1;
          usable_q[c]           <= header_usable;
          rec_q[c].prior_absent <= header_absent;
          rec_q[c].integrity    <= header_integrity;
          rec_q[c].prior_map    <= h2_map_q;
        end

        if (line_verdict && line_bad && (CTX_W'(c) == l3_ctx_q)) begin
          rec_q[c].integrity <= 1'b1;
        end

        pending_next = pending_q[c];
        if (track_push && (CTX_W'(c) == issue_ctx)) begin
          pending_next = pending_next + 1'b1;
        end
        if (header_verdict && (CTX_W'(c) == h2_ctx_q)) begin
          pending_next = pending_next - 1'b1;
        end
        if (line_verdict && (CTX_W'(c) == l3_ctx_q)) begin
          pending_next = pending_next - 1'b1;
        end
        pending_q[c] <= pending_next;

        if (done_fire && (CTX_W'(c) == head_q)) begin
          state_q[c] <= PF_FREE;
        end
      end
    end
  end

  assign r_ready_o = r_ready_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_o && !ar_ready_i |=>
                   ar_valid_o && $stable(
      ar_o
  ))
  else $error("wz_harq_pf: AR changed before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_done_valid_o && !pf_done_ready_i |=>
                   pf_done_valid_o && $stable(
      pf_done_o
  ))
  else $error("wz_harq_pf: pf_done changed before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_count <= READS_W'(MAX_READS))
  else $error("wz_harq_pf: more than 32 reads outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_push |-> track_ready)
  else $error("wz_harq_pf: read issued without a tracking entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> track_valid)
  else $error("wz_harq_pf: read data without an outstanding burst");
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> r_i.id == '0)
  else $error("wz_harq_pf: read data on a foreign ID");
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i && track_valid |->
                   r_i.last == (track_head.header || beat_q == track_head.beats))
  else $error("wz_harq_pf: RLAST does not match the burst length");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_o |->
                   ar_o.addr[ADDR_W-1:12] - rec_q[ar_ctx_q].blk_page < PAGE_W'(BLK_PAGES))
  else $error("wz_harq_pf: read outside the block image");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_wr_valid_o |->
                   s1_beat_q < BEAT_CNT_W'(MAX_BANKS))
  else $error("wz_harq_pf: prefill bank out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_fire |-> !header_verdict ||
                   h2_ctx_q != head_q)
  else $error("wz_harq_pf: verdict for a block already done");
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_line |->
                   header_ok_q[line_ctx_q] && usable_q[line_ctx_q])
  else $error("wz_harq_pf: line read without a usable header");
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_line |->
                   line_page == rec_q[line_ctx_q].blk_page + PAGE_W'(line_offset[COL_W:3]))
  else $error("wz_harq_pf: line page differs from the block page plus the column offset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_header |->
                   rec_q[header_ctx_q].combine && !rec_q[header_ctx_q].skip)
  else $error("wz_harq_pf: header read for a block that needs none");
  assert property (@(posedge clk_i) disable iff (!rst_ni) header_state_q == HS_WAIT |->
                   header_pending)
  else $error("wz_harq_pf: header issuer waiting on a passed block");
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_state_q == LS_LINES |->
                   line_pending)
  else $error("wz_harq_pf: line issuer on a finished block");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_fire |->
                   header_passed_q[head_q] && issued_q[head_q])
  else $error("wz_harq_pf: block done before both issuers passed it");
`endif

endmodule
