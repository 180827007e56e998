// Puts decoded blocks back in order and writes their hard bits, reports and job completions.
module wz_out
  import wz_pkg::*;
  import wz_out_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    parameter type axi_req_t = wz_pkg::axi_sys_req_t,
    parameter type axi_rsp_t = wz_pkg::axi_sys_rsp_t,
    localparam int unsigned ENGINES = CFG.engines,
    localparam int unsigned LANES = CFG.lanes
) (
    input  logic                         clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Only part of the slot state and of the registers is read here.
    input  wz_slot_state_t               slots_i,
    input  wz_regs_t                     regs_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic           [ SLOT_W-1:0] ctx_slot_o,
    input  wz_out_ctx_t                  ctx_i,
    output logic           [ SLOT_W-1:0] cmpl_ctx_slot_o,
    input  wz_cmpl_ctx_t                 cmpl_ctx_i,
    input  wz_blk_alloc_t                rob_alloc_i,
    input  logic                         rob_alloc_valid_i,
    output logic                         rob_release_o,
    input  wz_hd_word_t    [ENGINES-1:0] hd_i,
    input  logic           [ENGINES-1:0] hd_valid_i,
    output logic           [ENGINES-1:0] hd_ready_o,
    input  wz_eng_result_t [ENGINES-1:0] res_i,
    input  logic           [ENGINES-1:0] res_valid_i,
    output logic           [ENGINES-1:0] res_ready_o,
    input  wz_harq_done_t                harq_done_i,
    input  logic                         harq_done_valid_i,
    output logic                         harq_done_ready_o,
    output axi_req_t                     axi_req_o,
    input  axi_rsp_t                     axi_rsp_i,
    output logic           [ SLOT_W-1:0] cmpl_start_slot_o,
    output logic                         cmpl_start_valid_o,
    output wz_cmpl_done_t                cmpl_done_o,
    output logic                         cmpl_done_valid_o,
    output logic                         out_err_o,
    output logic                         blk_fail_o
);

  localparam int unsigned CHUNK_CNT_W = $clog2(LANES + 1);
  localparam int unsigned BEAT_CNT_W = $clog2(SYS_DATA_W + 1);
  localparam int unsigned READ_DEPTH = 4;
  localparam int unsigned READ_CNT_W = $clog2(READ_DEPTH + 1);

  typedef struct packed {
    logic [LANES-1:0]       data;
    logic [CHUNK_CNT_W-1:0] count;
    logic                   last;   // last chunk of the TB
  } chunk_t;


  // REORDER BUFFER
  logic           [ROB_W-1:0] rob_q;  // next entry in global block order
  logic                       head_complete;
  wz_blk_tag_t                head_tag;
  wz_eng_result_t             head_result;
  wz_harq_flags_t             head_harq;
  logic                       rob_release;
  logic                       rd_en;
  logic           [      4:0] rd_col;
  logic           [LANES-1:0] rd_data;

  wz_out_rob #(
      .CFG(CFG)
  ) u_rob (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (rob_alloc_i),
      .alloc_valid_i    (rob_alloc_valid_i),
      .hd_i             (hd_i),
      .hd_valid_i       (hd_valid_i),
      .hd_ready_o       (hd_ready_o),
      .res_i            (res_i),
      .res_valid_i      (res_valid_i),
      .res_ready_o      (res_ready_o),
      .harq_done_i      (harq_done_i),
      .harq_done_valid_i(harq_done_valid_i),
      .harq_done_ready_o(harq_done_ready_o),
      .head_i           (rob_q),
      .head_complete_o  (head_complete),
      .head_tag_o       (head_tag),
      .head_result_o    (head_result),
      .head_harq_o      (head_harq),
      .release_i        (rob_release),
      .rd_en_i          (rd_en),
      .rd_rob_i         (rob_q),
      .rd_col_i         (rd_col),
      .rd_data_o        (rd_data)
  );

  assign rob_release_o = rob_release;

  // WALKER
  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_START,
    WALK_ENTRY,
    WALK_READ,
    WALK_BLOCK_END,
    WALK_SUMMARY
  } walk_state_e;

  walk_state_e                     walk_q;
  logic           [RING_IDX_W-1:0] seq_q;
  logic           [    SLOT_W-1:0] slot;
  wz_eng_result_t                  blk_res_q;
  logic           [RING_IDX_W-1:0] look_seq;  // job whose context is read
  logic           [    SLOT_W-1:0] look_slot;
  logic                            look_ready;
  logic                            ctx_ready_q;  // ctx_i holds the validated job at seq_q
  logic                            accepted_q;
  logic                            single_q;
  logic                            crc_none_q;
  logic           [      CB_W-1:0] last_blk_q;
  logic           [      CB_W-1:0] blk_q;
  logic           [      KP_W-1:0] payload_q;  // K' - L_CB
  logic           [      ZC_W-1:0] zc_q;
  addr_t                           out_addr_q;
  logic           [  B_BITS_W-1:0] b_bits_q;
  addr_t                           rpt_addr_q;
  logic           [      KP_W-1:0] bits_left_q;
  logic           [           4:0] col_q;
  wz_harq_flags_t                  blk_harq_q;
  out_summary_t                    acc_q;  // job outcome so far

  assign slot = seq_q[SLOT_W-1:0];

  // JOB CONTEXT
  // While the summary of a job is pushed, the context of the next job is
  // already read, so a job that is ready by then starts without a lost cycle.
  // The lap bit tells the job at seq from the one eight before it, which may
  // still be waiting for its completion record.
  assign look_seq = (walk_q == WALK_SUMMARY) ? seq_q + 1'b1 : seq_q;
  assign look_slot = look_seq[SLOT_W-1:0];
  assign look_ready = slots_i.busy[look_slot] && slots_i.ready[look_slot] &&
      (slots_i.lap[look_slot] == look_seq[SLOT_W]);
  assign ctx_slot_o = look_slot;

  // Read credits
  logic                   rd_pending_q;
  logic [ READ_CNT_W-1:0] read_count;
  logic                   read_credit;
  logic                   last_chunk;
  logic [CHUNK_CNT_W-1:0] chunk_bits;

  assign read_credit = (read_count + READ_CNT_W'(rd_pending_q)) < READ_CNT_W'(READ_DEPTH);
  assign last_chunk = (bits_left_q <= KP_W'(zc_q));
  assign chunk_bits = CHUNK_CNT_W'(last_chunk ? bits_left_q : KP_W'(zc_q));
  assign rd_en = (walk_q == WALK_READ) && read_credit;
  assign rd_col = col_q;

  // Side queues
  out_tb_t      tb_push;
  logic         tb_push_ready;
  logic         crc_slot_ready;
  out_rpt_t     rpt_push;
  logic         rpt_push_ready;
  out_summary_t summary_push;
  logic         summary_push_ready;
  logic         start_accepted;
  logic         block_done;
  logic         summary_done;

  assign start_accepted = (walk_q == WALK_START) && accepted_q && tb_push_ready && crc_slot_ready;
  assign block_done = (walk_q == WALK_BLOCK_END) && rpt_push_ready;
  assign summary_done = (walk_q == WALK_SUMMARY) && summary_push_ready;
  assign rob_release = block_done;

  assign tb_push.slot = slot;
  assign tb_push.addr = out_addr_q;
  assign tb_push.b_bits = b_bits_q;

  // BLOCK OUTCOME
  logic         blk_pass;
  out_summary_t acc_next;

  wz_out_blk u_blk (
      .slot_i    (slot),
      .res_i     (blk_res_q),
      .harq_i    (blk_harq_q),
      .crc_none_i(crc_none_q),
      .rpt_addr_i(rpt_addr_q),
      .blk_i     (blk_q),
      .last_i    (blk_q == last_blk_q),
      .acc_i     (acc_q),
      .pass_o    (blk_pass),
      .rpt_o     (rpt_push),
      .acc_o     (acc_next)
  );

  assign summary_push = acc_q;
  assign blk_fail_o   = block_done && !blk_pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q       <= WALK_IDLE;
      seq_q        <= '0;
      rob_q        <= '0;
      rd_pending_q <= 1'b0;
      ctx_ready_q  <= 1'b0;
      accepted_q   <= 1'b0;
      single_q     <= 1'b0;
      crc_none_q   <= 1'b0;
      last_blk_q   <= '0;
      blk_q        <= '0;
      payload_q    <= '0;
      zc_q         <= '0;
      out_addr_q   <= '0;
      b_bits_q     <= '0;
      rpt_addr_q   <= '0;
      bits_left_q  <= '0;
      col_q        <= '0;
      blk_res_q    <= '0;
      blk_harq_q   <= '0;
      acc_q        <= '0;
    end else begin
      rd_pending_q <= rd_en;
      ctx_ready_q  <= look_ready && !ctx_ready_q &&
          ((walk_q == WALK_IDLE) || (walk_q == WALK_SUMMARY && summary_done));
      case (walk_q)
        WALK_IDLE: begin
          if (ctx_ready_q) begin
            walk_q     <= WALK_START;
            accepted_q <= slots_i.accepted[slot];
            single_q   <= (ctx_i.c == (CB_W + 2)'(1'b1));
            crc_none_q <= ctx_i.crc_none;
            last_blk_q <= CB_W'(ctx_i.c - 1'b1);
            payload_q  <= ctx_i.kp - KP_W'(ctx_i.l_cb);
            zc_q       <= ctx_i.zc;
            out_addr_q <= ctx_i.out_addr;
            b_bits_q   <= ctx_i.b_bits;
            rpt_addr_q <= ctx_i.rpt_addr;
            blk_q      <= '0;
            acc_q      <= '0;
          end
        end
        WALK_START: begin
          acc_q.slot     <= slot;
          acc_q.accepted <= accepted_q;
          acc_q.single   <= single_q;
          acc_q.all_pass <= 1'b1;
          if (!accepted_q) begin
            walk_q <= WALK_SUMMARY;
          end else if (start_accepted) begin
            walk_q <= WALK_ENTRY;
          end
        end
        WALK_ENTRY: begin
          if (head_complete) begin
            walk_q      <= WALK_READ;
            blk_res_q   <= head_result;
            blk_harq_q  <= head_harq;
            bits_left_q <= payload_q;
            col_q       <= '0;
          end
        end
        WALK_READ: begin
          if (rd_en) begin
            bits_left_q <= bits_left_q - KP_W'(chunk_bits);
            col_q       <= col_q + 1'b1;
            if (last_chunk) walk_q <= WALK_BLOCK_END;
          end
        end
        WALK_BLOCK_END: begin
          if (block_done) begin
            acc_q      <= acc_next;
            rob_q      <= rob_q + 1'b1;
            blk_q      <= blk_q + 1'b1;
            rpt_addr_q <= rpt_addr_q + addr_t'(REPORT_BYTES);
            walk_q     <= (blk_q == last_blk_q) ? WALK_SUMMARY : WALK_ENTRY;
          end
        end
        WALK_SUMMARY: begin
          if (summary_done) begin
            seq_q  <= seq_q + 1'b1;
            walk_q <= WALK_IDLE;
          end
        end
        // verilator coverage_off
        // Coverage: default arm of a case over every state, unreachable from reset
        default: walk_q <= WALK_IDLE;
        // verilator coverage_on
      endcase
    end
  end

  // READ DATA
  // Blocks that were not decoded still walk their columns, as zeros.
  logic read_zero_q;
  logic read_last_q;
  logic [CHUNK_CNT_W-1:0] read_bits_q;
  chunk_t read_chunk;
  chunk_t chunk;
  logic chunk_valid;
  logic chunk_ready;
  logic read_push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_zero_q <= 1'b0;
      read_last_q <= 1'b0;
      read_bits_q <= '0;
    end else if (rd_en) begin
      read_zero_q <= !blk_res_q.decoded;
      read_last_q <= last_chunk && (blk_q == last_blk_q);
      read_bits_q <= chunk_bits;
    end
  end

  assign read_chunk.data  = read_zero_q ? '0 : rd_data;
  assign read_chunk.count = read_bits_q;
  assign read_chunk.last  = read_last_q;

  wz_fifo #(
      .data_t(chunk_t),
      .DEPTH (READ_DEPTH)
  ) u_read_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (read_chunk),
      .in_valid_i (rd_pending_q),
      .in_ready_o (read_push_ready),
      .out_data_o (chunk),
      .out_valid_o(chunk_valid),
      .out_ready_i(chunk_ready),
      .count_o    (read_count)
  );

  // TB ASSEMBLY
  logic [SYS_DATA_W-1:0] beat;
  logic [BEAT_CNT_W-1:0] beat_bits;
  logic                  beat_valid;
  logic                  beat_ready;
  logic                  beat_last;
  logic                  beat_fire;

  wz_bitpack #(
      .IN_W (LANES),
      .OUT_W(SYS_DATA_W)
  ) u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (chunk_valid),
      .in_ready_o (chunk_ready),
      .in_data_i  (chunk.data),
      .in_count_i (chunk.count),
      .in_last_i  (chunk.last),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_ready),
      .out_data_o (beat),
      .out_count_o(beat_bits),
      .out_last_o (beat_last)
  );

  assign beat_fire = beat_valid && beat_ready;

  // TB CRC
  logic [        2:0] crc_slot_count;
  logic [ SLOT_W-1:0] crc_slot;
  logic               crc_slot_valid;
  logic               first_beat_q;
  // verilator lint_off UNUSEDSIGNAL
  // The TB check needs only the zero flag.
  logic [       23:0] crc_rem;
  // verilator lint_on UNUSEDSIGNAL
  logic               crc_zero;
  logic [CRC_LAT-1:0] crc_wait_q;
  logic [ SLOT_W-1:0] crc_wait_slot_q[CRC_LAT];
  logic               crc_done;
  logic [ SLOT_W-1:0] crc_done_slot;

  wz_fifo #(
      .data_t(logic [SLOT_W-1:0]),
      .DEPTH (4)
  ) u_crc_slot_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (slot),
      .in_valid_i (start_accepted),
      .in_ready_o (crc_slot_ready),
      .out_data_o (crc_slot),
      .out_valid_o(crc_slot_valid),
      .out_ready_i(beat_fire && beat_last),
      .count_o    (crc_slot_count)
  );

  wz_crc #(
      .DATA_W(SYS_DATA_W)
  ) u_crc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .sel_i     (CRC_SEL_24A),
      .clear_i   (first_beat_q),
      .valid_i   (beat_fire),
      .data_i    (beat),
      .rem_o     (crc_rem),
      .rem_zero_o(crc_zero)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_beat_q <= 1'b1;
      crc_wait_q   <= '0;
      for (int unsigned i = 0; i < CRC_LAT; i++) crc_wait_slot_q[i] <= '0;
    end else begin
      if (beat_fire) first_beat_q <= beat_last;
      crc_wait_q[0]      <= beat_fire && beat_last;
      crc_wait_slot_q[0] <= crc_slot;
      for (int unsigned i = 1; i < CRC_LAT; i++) begin
        crc_wait_q[i]      <= crc_wait_q[i-1];
        crc_wait_slot_q[i] <= crc_wait_slot_q[i-1];
      end
    end
  end

  assign crc_done = crc_wait_q[CRC_LAT-1];
  assign crc_done_slot = crc_wait_slot_q[CRC_LAT-1];

  // SIDE QUEUES
  logic     [2:0] tb_count;
  logic     [1:0] rpt_count;
  out_tb_t        tb_head;
  logic           tb_head_valid;
  logic           tb_head_ready;
  out_rpt_t       rpt_head;
  logic           rpt_head_valid;
  logic           rpt_head_ready;

  wz_fifo #(
      .data_t(out_tb_t),
      .DEPTH (4)
  ) u_tb_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (tb_push),
      .in_valid_i (start_accepted),
      .in_ready_o (tb_push_ready),
      .out_data_o (tb_head),
      .out_valid_o(tb_head_valid),
      .out_ready_i(tb_head_ready),
      .count_o    (tb_count)
  );

  wz_fifo #(
      .data_t(out_rpt_t),
      .DEPTH (2)
  ) u_rpt_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (rpt_push),
      .in_valid_i (walk_q == WALK_BLOCK_END),
      .in_ready_o (rpt_push_ready),
      .out_data_o (rpt_head),
      .out_valid_o(rpt_head_valid),
      .out_ready_i(rpt_head_ready),
      .count_o    (rpt_count)
  );

  // WRITE ENGINE
  logic        [      SLOT_W-1:0] cmpl_slot;
  addr_t                          cmpl_addr;
  logic        [2*SYS_DATA_W-1:0] cmpl_data;
  logic                           cmpl_valid;
  logic                           cmpl_taken;
  logic                           cmpl_hold;
  logic                           issue_valid;
  out_wr_tag_t                    issue_tag;
  logic                           issue_end;
  logic                           resp_valid;
  out_wr_tag_t                    resp_tag;
  logic                           resp_err;

  wz_out_wr #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_i       (beat),
      .beat_valid_i (beat_valid),
      .beat_ready_o (beat_ready),
      .tb_i         (tb_head),
      .tb_valid_i   (tb_head_valid),
      .tb_ready_o   (tb_head_ready),
      .rpt_i        (rpt_head),
      .rpt_valid_i  (rpt_head_valid),
      .rpt_ready_o  (rpt_head_ready),
      .cmpl_slot_i  (cmpl_slot),
      .cmpl_addr_i  (cmpl_addr),
      .cmpl_data_i  (cmpl_data),
      .cmpl_valid_i (cmpl_valid),
      .cmpl_taken_o (cmpl_taken),
      .cmpl_hold_i  (cmpl_hold),
      .axi_req_o    (axi_req_o),
      .axi_rsp_i    (axi_rsp_i),
      .issue_valid_o(issue_valid),
      .issue_tag_o  (issue_tag),
      .issue_end_o  (issue_end),
      .resp_valid_o (resp_valid),
      .resp_tag_o   (resp_tag),
      .resp_err_o   (resp_err)
  );

  // COMPLETION
  wz_out_cmpl u_cmpl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slots_i           (slots_i),
      .ctx_slot_o        (cmpl_ctx_slot_o),
      .ctx_i             (cmpl_ctx_i),
      .regs_i            (regs_i),
      .summary_i         (summary_push),
      .summary_valid_i   (walk_q == WALK_SUMMARY),
      .summary_ready_o   (summary_push_ready),
      .job_start_i       (walk_q == WALK_START),
      .job_start_slot_i  (slot),
      .issue_valid_i     (issue_valid),
      .issue_tag_i       (issue_tag),
      .issue_end_i       (issue_end),
      .resp_valid_i      (resp_valid),
      .resp_tag_i        (resp_tag),
      .resp_err_i        (resp_err),
      .crc_done_i        (crc_done),
      .crc_done_slot_i   (crc_done_slot),
      .crc_zero_i        (crc_zero),
      .cmpl_slot_o       (cmpl_slot),
      .cmpl_addr_o       (cmpl_addr),
      .cmpl_data_o       (cmpl_data),
      .cmpl_valid_o      (cmpl_valid),
      .cmpl_taken_i      (cmpl_taken),
      .cmpl_hold_o       (cmpl_hold),
      .cmpl_start_slot_o (cmpl_start_slot_o),
      .cmpl_start_valid_o(cmpl_start_valid_o),
      .cmpl_done_o       (cmpl_done_o),
      .cmpl_done_valid_o (cmpl_done_valid_o),
      .out_err_o         (out_err_o)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) !rst_ni |-> !rob_release_o && !cmpl_start_valid_o &&
                   !cmpl_done_valid_o && !out_err_o && !blk_fail_o && hd_ready_o == '0 &&
                   res_ready_o == '0 && !harq_done_ready_o)
  else $error("wz_out: valid or ready in reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_q == WALK_ENTRY && head_complete |->
                   head_tag.slot == slot && head_tag.idx == seq_q && head_tag.blk == blk_q &&
                   head_tag.last == (blk_q == last_blk_q))
  else $error("wz_out: reorder entry out of global block order");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rob_release_o |=> rob_q == $past(
      rob_q
  ) + 1'b1)
  else $error("wz_out: entries not released in order");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_pending_q |-> read_push_ready)
  else $error("wz_out: read FIFO overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_fire && beat_last |-> crc_slot_valid)
  else $error("wz_out: TB end without its slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_fire && !beat_last |->
                   beat_bits == BEAT_CNT_W'(SYS_DATA_W))
  else $error("wz_out: partial beat inside a TB");
  assert property (@(posedge clk_i) disable iff (!rst_ni) crc_slot_count <= 3'd4 && tb_count <= 3'd4
                   && rpt_count <= 2'd2)
  else $error("wz_out: side queue above its depth");
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_q == WALK_START && accepted_q |->
                   payload_q != '0 && zc_q != '0)
  else $error("wz_out: accepted job without payload");
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_q == WALK_BLOCK_END &&
                   !blk_res_q.decoded |-> !blk_pass && !blk_res_q.syn_ok)
  else $error("wz_out: block not decoded but reported as passing");
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_q == WALK_IDLE && ctx_ready_q |->
                   slots_i.busy[slot] && slots_i.ready[slot] && slots_i.lap[slot] == seq_q[SLOT_W])
  else $error("wz_out: job left the table before the walker took it");
`endif

endmodule
