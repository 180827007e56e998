// Tracks the writes of each job and writes its completion record once they are answered.
module wz_out_cmpl
  import wz_pkg::*;
  import wz_out_pkg::*;
(
    input  logic                              clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic                              rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Only the abort bits of the slot state and part of the registers are read here.
    input  wz_slot_state_t                    slots_i,
    input  wz_regs_t                          regs_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic           [      SLOT_W-1:0] ctx_slot_o,
    input  wz_cmpl_ctx_t                      ctx_i,
    input  out_summary_t                      summary_i,
    input  logic                              summary_valid_i,
    output logic                              summary_ready_o,
    input  logic                              job_start_i,         // walker took a new job
    input  logic           [      SLOT_W-1:0] job_start_slot_i,
    input  logic                              issue_valid_i,
    input  out_wr_tag_t                       issue_tag_i,
    input  logic                              issue_end_i,
    input  logic                              resp_valid_i,
    input  out_wr_tag_t                       resp_tag_i,
    input  logic                              resp_err_i,
    input  logic                              crc_done_i,
    input  logic           [      SLOT_W-1:0] crc_done_slot_i,
    input  logic                              crc_zero_i,
    output logic           [      SLOT_W-1:0] cmpl_slot_o,
    output addr_t                             cmpl_addr_o,
    output logic           [2*SYS_DATA_W-1:0] cmpl_data_o,
    output logic                              cmpl_valid_o,
    input  logic                              cmpl_taken_i,
    output logic                              cmpl_hold_o,         // late flag decided this cycle
    output logic           [      SLOT_W-1:0] cmpl_start_slot_o,
    output logic                              cmpl_start_valid_o,
    output wz_cmpl_done_t                     cmpl_done_o,
    output logic                              cmpl_done_valid_o,
    output logic                              out_err_o
);

  // JOB QUEUE
  // One entry per job slot, so a halted ring never stalls the walker.
  out_summary_t                           head;
  logic                                   head_valid;
  logic                                   head_pop;
  logic         [$clog2(NUM_SLOTS+1)-1:0] summary_count;

  wz_fifo #(
      .data_t(out_summary_t),
      .DEPTH (NUM_SLOTS)
  ) u_summary_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (summary_i),
      .in_valid_i (summary_valid_i),
      .in_ready_o (summary_ready_o),
      .out_data_o (head),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .count_o    (summary_count)
  );

  // PER-SLOT WRITE STATE
  localparam int unsigned OUTSTANDING_W = 5;  // holds the 16 writes the engine allows

  logic [OUTSTANDING_W-1:0] outstanding_q [NUM_SLOTS];
  logic [    NUM_SLOTS-1:0] data_issued_q;
  logic [    NUM_SLOTS-1:0] rpt_issued_q;
  logic [    NUM_SLOTS-1:0] out_err_q;
  logic [    NUM_SLOTS-1:0] crc_done_q;
  logic [    NUM_SLOTS-1:0] crc_zero_q;
  logic                     issue_counted;
  logic                     resp_counted;

  assign issue_counted = issue_valid_i && issue_tag_i.kind != WR_CMPL;
  assign resp_counted = resp_valid_i && resp_tag_i.kind != WR_CMPL;
  assign out_err_o = resp_counted && resp_err_i && !out_err_q[resp_tag_i.slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) outstanding_q[s] <= '0;
      data_issued_q <= '0;
      rpt_issued_q  <= '0;
      out_err_q     <= '0;
      crc_done_q    <= '0;
      crc_zero_q    <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        logic inc;
        logic dec;
        inc = issue_counted && issue_tag_i.slot == SLOT_W'(s);
        dec = resp_counted && resp_tag_i.slot == SLOT_W'(s);
        if (inc && !dec) outstanding_q[s] <= outstanding_q[s] + 1'b1;
        if (dec && !inc) outstanding_q[s] <= outstanding_q[s] - 1'b1;

        if (job_start_i && job_start_slot_i == SLOT_W'(s)) begin
          data_issued_q[s] <= 1'b0;
          rpt_issued_q[s]  <= 1'b0;
          out_err_q[s]     <= 1'b0;
          crc_done_q[s]    <= 1'b0;
        end else begin
          if (issue_counted && issue_end_i && issue_tag_i.slot == SLOT_W'(s)) begin
            if (issue_tag_i.kind == WR_DATA) data_issued_q[s] <= 1'b1;
            else rpt_issued_q[s] <= 1'b1;
          end
          if (dec && resp_err_i) out_err_q[s] <= 1'b1;
          if (crc_done_i && crc_done_slot_i == SLOT_W'(s)) begin
            crc_done_q[s] <= 1'b1;
            crc_zero_q[s] <= crc_zero_i;
          end
        end
      end
    end
  end

  // COMPLETION
  typedef enum logic [2:0] {
    CMPL_WAIT,
    CMPL_ISSUE,
    CMPL_RESP,
    CMPL_HALTED,
    CMPL_RESUME
  } cmpl_state_e;

  cmpl_state_e                    cmpl_q;
  logic        [      SLOT_W-1:0] next_slot_q;  // slot of the next job to complete
  logic                           head_abort;
  logic                           head_dl_abort;
  logic                           writes_done;
  logic                           tb_pass;
  status_e                        status;
  logic        [ JOB_FLAGS_W-1:0] job_flags;
  logic        [             7:0] c_field;
  logic        [       TAG_W-1:0] tag_field;
  logic        [CMPL_BYTES*8-1:0] record;
  logic                           cmpl_resp;
  logic                           has_deadline;
  logic        [  RING_IDX_W-1:0] ring_pos;
  logic        [      SLOT_W-1:0] cmpl_slot_q;
  logic        [      CELL_W-1:0] cmpl_cell_q;
  logic        [  RING_IDX_W-1:0] cmpl_ring_idx_q;
  logic        [2*SYS_DATA_W-1:0] cmpl_data_q;
  logic        [      TIME_W-1:0] deadline_q;
  logic                           late_open_q;  // late flag not decided yet
  logic                           late_decide_q;  // first cycle of the record's AWVALID
  logic        [      TIME_W-1:0] lateness;  // TIME minus the deadline, signed
  logic                           miss_q;  // status DEADLINE or flag LATE

  // JOB CONTEXT
  // Jobs complete in sequence order, one summary each, so the slot of the next
  // head is known in advance. Once a record is latched the read moves on to
  // that slot, and ctx_i belongs to the head job whenever a record is formed.
  assign ctx_slot_o = (cmpl_q == CMPL_WAIT) ? next_slot_q : next_slot_q + 1'b1;
  assign head_abort = slots_i.abort[head.slot];
  assign head_dl_abort = head_abort && slots_i.dl_abort[head.slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_slot_q <= '0;
    end else if (head_pop) begin
      next_slot_q <= next_slot_q + 1'b1;
    end
  end

  assign writes_done = !head.accepted || (data_issued_q[head.slot] && rpt_issued_q[head.slot] &&
                                          outstanding_q[head.slot] == '0 &&
                                          crc_done_q[head.slot]);
  assign tb_pass = head.accepted && head.all_pass && (head.single || crc_zero_q[head.slot]);

  always_comb begin
    if (ctx_i.status != ST_OK) status = ctx_i.status;
    else if (head_abort && !head_dl_abort) status = ST_ABORTED;
    else if (head_dl_abort && head.undecoded) status = ST_DEADLINE;
    else if (out_err_q[head.slot]) status = ST_OUTPUT_ERR;
    else if (!tb_pass) status = ST_DECODE_FAIL;
    else status = ST_OK;

    job_flags = '0;
    job_flags[JF_ABORT_SEEN] = head_abort;
    if (head.accepted) begin
      job_flags[JF_TRUNCATED]      = ctx_i.ing_truncated;
      job_flags[JF_OVERRUN]        = ctx_i.ing_overrun;
      job_flags[JF_TIMEOUT]        = ctx_i.ing_timeout;
      job_flags[JF_DTX]            = head.dtx;
      job_flags[JF_PRIOR_ABSENT]   = head.prior_absent;
      job_flags[JF_HARQ_INTEGRITY] = head.integrity;
      job_flags[JF_HARQ_WR_ERR]    = head.wr_err;
      job_flags[JF_NO_DATA]        = head.no_data;
      job_flags[JF_TB_CRC_OK]      = tb_pass;
    end

    if (ctx_i.status inside {ST_DESC_ERR, ST_BAD_CRC_TYPE, ST_BAD_TBS}) c_field = '0;
    else c_field = ctx_i.c[7:0];
    // A descriptor that failed to read has no tag or cookie to return.
    tag_field = (ctx_i.status == ST_DESC_ERR) ? '0 : ctx_i.tag;

    record = '0;
    record[0+:TAG_W] = tag_field;
    record[16+:8] = status;
    record[24+:8] = c_field;
    record[32+:JOB_FLAGS_W] = job_flags;
    record[48+:ITER_W] = head.accepted ? head.max_iter : '0;
    record[64+:CB_W] = head.accepted ? head.fail_count : '0;
    record[80+:RING_IDX_W] = ctx_i.ring_idx;
    record[128+:64] = (ctx_i.status == ST_DESC_ERR) ? '0 : ctx_i.cookie;
  end

  // A descriptor deadline counts only in deadline mode.
  // A descriptor-error job has no descriptor fields, its deadline word included.
  assign has_deadline = regs_i.deadline_mode && ctx_i.deadline_valid && status != ST_DEADLINE &&
      status != ST_DESC_ERR;

  // The address is formed again on every attempt, so a retry after RESTART
  // picks up a CMPL_BASE that software corrected while halted.
  assign ring_pos = cmpl_ring_idx_q & regs_i.ring_mask[cmpl_cell_q];
  assign cmpl_addr_o = regs_i.cmpl_base[cmpl_cell_q] + addr_t'(ring_pos) * addr_t'(CMPL_BYTES);
  assign cmpl_valid_o = (cmpl_q == CMPL_ISSUE) && regs_i.rings_running;
  assign cmpl_resp = resp_valid_i && resp_tag_i.kind == WR_CMPL;
  assign head_pop = cmpl_resp && !resp_err_i;

  assign cmpl_start_valid_o = (cmpl_q == CMPL_WAIT) && head_valid && writes_done &&
      regs_i.rings_running;
  assign cmpl_start_slot_o = head.slot;
  assign cmpl_slot_o = cmpl_slot_q;
  assign cmpl_data_o = cmpl_data_q;
  assign cmpl_done_valid_o = cmpl_resp;
  assign cmpl_done_o.slot = resp_tag_i.slot;
  assign cmpl_done_o.ok = !resp_err_i;
  assign cmpl_done_o.miss = miss_q;

  // LATE FLAG
  // The first attempt decides the flag, and a retry after RESTART writes the
  // same record again.
  assign lateness = regs_i.time_now - deadline_q;
  assign cmpl_hold_o = late_decide_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmpl_q          <= CMPL_WAIT;
      cmpl_slot_q     <= '0;
      cmpl_cell_q     <= '0;
      cmpl_ring_idx_q <= '0;
      cmpl_data_q     <= '0;
      deadline_q      <= '0;
      late_open_q     <= 1'b0;
      late_decide_q   <= 1'b0;
      miss_q          <= 1'b0;
    end else begin
      late_decide_q <= cmpl_taken_i && late_open_q;
      if (late_decide_q) begin
        late_open_q <= 1'b0;
        if (!lateness[TIME_W-1]) begin
          cmpl_data_q[32+JF_LATE] <= 1'b1;
          miss_q                  <= 1'b1;
        end
      end

      case (cmpl_q)
        CMPL_WAIT: begin
          if (cmpl_start_valid_o) begin
            cmpl_q          <= CMPL_ISSUE;
            cmpl_slot_q     <= head.slot;
            cmpl_cell_q     <= ctx_i.cell_id;
            cmpl_ring_idx_q <= ctx_i.ring_idx;
            cmpl_data_q     <= record;
            deadline_q      <= ctx_i.deadline;
            late_open_q     <= has_deadline;
            miss_q          <= (status == ST_DEADLINE);
          end
        end
        CMPL_ISSUE: if (cmpl_taken_i) cmpl_q <= CMPL_RESP;
        CMPL_RESP: if (cmpl_resp) cmpl_q <= resp_err_i ? CMPL_HALTED : CMPL_WAIT;
        CMPL_HALTED: if (!regs_i.rings_running) cmpl_q <= CMPL_RESUME;
        CMPL_RESUME: if (regs_i.rings_running) cmpl_q <= CMPL_ISSUE;
        // verilator coverage_off
        // Coverage: default arm of a case over every state, unreachable from reset
        default: cmpl_q <= CMPL_WAIT;
        // verilator coverage_on
      endcase
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) !rst_ni |-> !cmpl_start_valid_o && !cmpl_done_valid_o &&
                   !cmpl_valid_o && !out_err_o)
  else $error("wz_out_cmpl: valid in reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_taken_i |-> cmpl_valid_o &&
                   (!head.accepted || (outstanding_q[head.slot] == '0 &&
                   data_issued_q[head.slot] && rpt_issued_q[head.slot])))
  else $error("wz_out_cmpl: completion before the job's write responses");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_taken_i |-> regs_i.rings_running)
  else $error("wz_out_cmpl: completion written while halted");
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_counted |->
                   outstanding_q[resp_tag_i.slot] != '0)
  else $error("wz_out_cmpl: response for a slot with nothing outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_resp |-> cmpl_q == CMPL_RESP &&
                   resp_tag_i.slot == cmpl_slot_q)
  else $error("wz_out_cmpl: completion response out of turn");
  assert property (@(posedge clk_i) disable iff (!rst_ni) summary_count <= 4'(NUM_SLOTS))
  else $error("wz_out_cmpl: job queue above its depth");
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid |-> head.slot == next_slot_q)
  else $error("wz_out_cmpl: job summaries out of sequence order");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_valid_o |->
                   cmpl_addr_o[4:0] == '0 && cmpl_addr_o - regs_i.cmpl_base[cmpl_cell_q] <=
                   addr_t'(regs_i.ring_mask[cmpl_cell_q]) * addr_t'(CMPL_BYTES))
  else $error("wz_out_cmpl: completion address outside its cell's ring");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_q != CMPL_WAIT |->
                   !(cmpl_data_q[16+:8] == ST_DEADLINE && cmpl_data_q[32+JF_LATE]))
  else $error("wz_out_cmpl: late flag with status DEADLINE");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_q != CMPL_WAIT && !late_decide_q
                   |=> $stable(
      cmpl_data_q
  ))
  else $error("wz_out_cmpl: record changed after the late decision");
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_decide_q |-> late_open_q &&
                   cmpl_q == CMPL_RESP)
  else $error("wz_out_cmpl: late flag decided twice or out of turn");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_resp |-> !late_open_q &&
                   cmpl_done_o.miss == (cmpl_data_q[16+:8] == ST_DEADLINE ||
                                        cmpl_data_q[32+JF_LATE]))
  else $error("wz_out_cmpl: miss does not match the record");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_start_valid_o |->
                   slots_i.abort[head.slot] || !slots_i.dl_abort[head.slot])
  else $error("wz_out_cmpl: deadline abort without the abort bit");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_start_valid_o &&
                   !regs_i.deadline_mode |-> ctx_i.cell_id == '0 && ctx_i.ring_idx == ctx_i.idx)
  else $error("wz_out_cmpl: in-order job outside cell 0's ring");
`endif

endmodule
