// Readout sequence, CRC early-termination checks and block result of one decoder engine.
module wz_ldpc_term
  import wz_pkg::*;
#(
    parameter  int unsigned RO_DEPTH = 8,
    localparam int unsigned BOUND_W  = ZC_W + 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic           [NUM_SLOTS-1:0] slot_abort_i,
    // block
    input  logic           [          4:0] sys_cols_i,
    input  logic           [     KP_W-1:0] kp_i,
    input  logic                           crc_en_i,
    input  crc_sel_e                       crc_sel_i,
    input  logic           [    ROB_W-1:0] rob_i,
    input  logic           [   SLOT_W-1:0] slot_i,
    input  logic           [   ITER_W-1:0] max_iter_i,
    input  logic                           no_data_i,
    // iterations
    input  logic                           et_crc_run_i,
    input  logic                           pass_i,
    input  logic                           kill_i,
    output logic                           chk_orphan_o,     // check of a killed block in the sink
    input  logic           [   ITER_W-1:0] iter_i,
    input  logic           [   ITER_W-1:0] wr_iters_i,
    input  logic           [          1:0] conv_iter_i,
    output logic                           chk_begin_o,
    output logic                           chk_due_o,
    output logic                           chk_busy_o,
    output logic                           chk_stop_o,
    output logic           [   ITER_W-1:0] chk_done_o,
    output logic                           chk_buf_o,
    // readout sequence
    input  logic                           ro_begin_i,
    output logic                           ro_issue_o,
    output logic                           ro_active_o,
    output logic                           ro_check_o,
    output logic                           ro_reading_o,     // columns not yet in the readout FIFO
    output logic           [          4:0] ro_col_o,
    output logic                           ro_last_o,
    // readout sink
    output logic                           ro_emit_o,
    output logic                           ro_crc_o,
    input  logic           [     ZC_W-1:0] ro_count_i,
    output crc_sel_e                       crc_sel_o,
    output logic           [     ZC_W-1:0] ro_count_o,
    output logic           [     KP_W-1:0] ro_kp_o,
    output logic           [  BOUND_W-1:0] ro_fill_lo_o,     // first filler lane of the next word
    output logic           [    ROB_W-1:0] rob_o,
    input  logic                           ro_pop_i,
    input  logic                           ro_push_i,
    input  logic                           ro_done_i,
    input  logic                           ro_crc_zero_i,
    input  logic                           ro_all_zero_i,
    // result
    input  logic                           release_block_i,
    input  logic                           release_wait_i,
    input  logic                           park_i,           // aborted block queues its result
    output logic                           parked_o,
    input  wz_eng_result_t                 res_now_i,
    input  logic                           converged_i,
    output logic                           res_busy_o,
    output wz_eng_result_t                 res_o,
    output logic                           res_valid_o,
    input  logic                           res_ready_i,
    output logic                           blk_done_o
);

  localparam int unsigned OUT_W = $clog2(RO_DEPTH + 1);
  localparam int unsigned FILL_W = KP_W + 1;  // K' minus the lanes of the columns pushed so far

  function automatic logic [BOUND_W-1:0] clamp_lanes(logic signed [FILL_W-1:0] diff);
    logic [BOUND_W-1:0] bound;
    if (diff < 0) begin
      bound = '0;
    end else if (diff > FILL_W'(MAX_LANES)) begin
      bound = BOUND_W'(MAX_LANES);
    end else begin
      bound = diff[BOUND_W-1:0];
    end
    return bound;
  endfunction

  // READOUT SEQUENCE
  // A readout runs beside the main sequence, so the final one can overlap the
  // next block's setup and load. Its parameters, the packer's word size among
  // them, are held until its result is out, because the next block's load
  // changes the datapath lifting size while the FIFO still drains.
  logic     [      4:0] ro_col_q;
  logic     [      4:0] ro_last_col_q;
  logic                 ro_active_q;
  logic     [OUT_W-1:0] ro_outstanding_q;
  logic     [OUT_W-1:0] ro_inflight_q;  // issued, not yet in the readout FIFO
  logic                 sink_emit_q;
  logic                 sink_crc_q;
  logic                 sink_check_q;  // readout from the snapshot for a CRC check
  crc_sel_e             sink_crc_sel_q;
  logic     [ ZC_W-1:0] sink_count_q;  // bits per readout word
  logic     [ROB_W-1:0] sink_rob_q;
  logic     [ KP_W-1:0] sink_kp_q;
  logic                 ro_idle;

  assign ro_issue_o   = ro_active_q && (ro_outstanding_q < OUT_W'(RO_DEPTH));
  assign ro_idle      = !ro_active_q && (ro_outstanding_q == '0) && (ro_inflight_q == '0);
  assign ro_active_o  = ro_active_q;
  assign ro_reading_o = ro_active_q || (ro_inflight_q != '0);
  assign ro_check_o   = sink_check_q;
  assign ro_col_o     = ro_col_q;
  assign ro_last_o    = (ro_col_q == ro_last_col_q);
  assign ro_emit_o    = sink_emit_q;
  assign ro_crc_o     = sink_crc_q;
  assign crc_sel_o    = sink_crc_sel_q;
  assign ro_count_o   = sink_count_q;
  assign rob_o        = sink_rob_q;
  assign ro_kp_o      = sink_kp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ro_col_q       <= '0;
      ro_last_col_q  <= '0;
      ro_active_q    <= 1'b0;
      ro_inflight_q  <= '0;
      sink_emit_q    <= 1'b0;
      sink_crc_q     <= 1'b0;
      sink_check_q   <= 1'b0;
      sink_crc_sel_q <= CRC_SEL_24A;
      sink_count_q   <= '0;
      sink_rob_q     <= '0;
      sink_kp_q      <= '0;
    end else begin
      ro_inflight_q <= ro_inflight_q + OUT_W'(ro_issue_o) - OUT_W'(ro_push_i);
      if (ro_begin_i || chk_begin_o) begin
        ro_col_q       <= '0;
        ro_last_col_q  <= sys_cols_i - 1'b1;
        ro_active_q    <= 1'b1;
        sink_emit_q    <= ro_begin_i;
        sink_crc_q     <= crc_en_i;
        sink_check_q   <= chk_begin_o;
        sink_crc_sel_q <= crc_sel_i;
        sink_count_q   <= ro_count_i;
        sink_kp_q      <= kp_i;
        sink_rob_q     <= rob_i;
      end else if (ro_issue_o) begin
        ro_col_q <= ro_col_q + 1'b1;
        if (ro_col_q == ro_last_col_q) begin
          ro_active_q <= 1'b0;
        end
      end
    end
  end

  // FILLER BOUND
  // Words reach the readout FIFO in column order, so the filler start drops by
  // Zc with every push. The clamped bound is registered, which leaves only a
  // lane compare in front of the FIFO.
  logic signed [ FILL_W-1:0] fill_diff_q;
  logic signed [ FILL_W-1:0] fill_next;
  logic        [BOUND_W-1:0] fill_lo_q;

  assign fill_next = (chk_begin_o || ro_begin_i) ? FILL_W'(kp_i) :
      fill_diff_q - FILL_W'(sink_count_q);
  assign ro_fill_lo_o = fill_lo_q;

  always_ff @(posedge clk_i) begin
    if (chk_begin_o || ro_begin_i || ro_push_i) begin
      fill_diff_q <= fill_next;
      fill_lo_q   <= clamp_lanes(fill_next);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ro_outstanding_q <= '0;
    end else begin
      ro_outstanding_q <= ro_outstanding_q + OUT_W'(ro_issue_o) - OUT_W'(ro_pop_i);
    end
  end

  // CRC CHECKS
  // The check of an iteration reads its snapshot while later iterations run.
  // The last iteration is left to the output readout.
  logic              chk_pass;
  logic [ITER_W-1:0] chk_done_q;  // iterations of this pass that failed their check
  logic              chk_busy_q;
  logic              chk_stop_q;  // a check passed
  logic              chk_buf_q;
  logic              chk_orphan_q;

  assign chk_due_o = et_crc_run_i && pass_i && !chk_busy_q && !chk_stop_q &&
      (chk_done_q < wr_iters_i) && (iter_i + chk_done_q + 1'b1 < max_iter_i);
  assign chk_begin_o = chk_due_o && ro_idle && !res_busy_o && !chk_orphan_q;
  assign chk_orphan_o = chk_orphan_q;
  assign chk_pass = ro_crc_zero_i && (!ro_all_zero_i || conv_iter_i[chk_buf_q]) && !no_data_i;
  assign chk_busy_o = chk_busy_q;
  assign chk_stop_o = chk_stop_q;
  assign chk_done_o = chk_done_q;
  assign chk_buf_o = chk_buf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_done_q <= '0;
      chk_busy_q <= 1'b0;
      chk_stop_q <= 1'b0;
      chk_buf_q  <= 1'b0;
    end else begin
      if (!pass_i) begin
        chk_done_q <= '0;
        chk_stop_q <= 1'b0;
      end else begin
        if (chk_begin_o) begin
          chk_busy_q <= 1'b1;
          chk_buf_q  <= iter_i[0] ^ chk_done_q[0];
        end
        if (chk_busy_q && ro_done_i) begin
          chk_busy_q <= 1'b0;
          if (chk_pass) begin
            chk_stop_q <= 1'b1;
          end else begin
            chk_done_q <= chk_done_q + 1'b1;
          end
        end
      end

      // A check cut off by a kill cannot be stopped, because the packer only
      // empties at its last word. It drains on its own and its verdict is
      // dropped, while the next block may already load.
      if (kill_i) begin
        chk_busy_q <= 1'b0;
        chk_done_q <= '0;
        chk_stop_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_orphan_q <= 1'b0;
    end else if (kill_i && ((chk_busy_q && !ro_done_i) || chk_begin_o)) begin
      chk_orphan_q <= 1'b1;
    end else if (ro_done_i) begin
      chk_orphan_q <= 1'b0;
    end
  end

  // RESULT
  // The result of a block is latched when the block lets go of the datapath.
  // Only the CRC flag waits for the readout sink.
  wz_eng_result_t              res_q;
  logic                        res_wait_q;  // final readout still in the sink
  logic                        res_crc_en_q;
  logic                        res_converged_q;
  logic                        res_no_data_q;
  logic           [SLOT_W-1:0] res_slot_q;
  logic                        res_abort;
  wz_eng_result_t              park_q;  // result of an aborted block behind res_q
  logic                        parked_q;

  assign res_busy_o = res_wait_q || res_valid_o || parked_q;
  assign parked_o   = parked_q;
  assign res_o      = res_q;
  assign res_abort  = slot_abort_i[res_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_q           <= '0;
      res_wait_q      <= 1'b0;
      res_valid_o     <= 1'b0;
      res_crc_en_q    <= 1'b0;
      res_converged_q <= 1'b0;
      res_no_data_q   <= 1'b0;
      res_slot_q      <= '0;
      blk_done_o      <= 1'b0;
      park_q          <= '0;
      parked_q        <= 1'b0;
    end else begin
      blk_done_o <= 1'b0;
      if (park_i) begin
        park_q   <= res_now_i;
        parked_q <= 1'b1;
      end
      if (release_block_i) begin
        res_q           <= res_now_i;
        res_wait_q      <= release_wait_i;
        res_valid_o     <= !release_wait_i;
        res_crc_en_q    <= crc_en_i;
        res_converged_q <= converged_i;
        res_no_data_q   <= no_data_i;
        res_slot_q      <= slot_i;
      end else if (res_wait_q && ro_done_i) begin
        // A job aborted during the readout reports the block as not decoded and aborted.
        if (res_abort) begin
          res_q.decoded                <= 1'b0;
          res_q.syn_ok                 <= 1'b0;
          res_q.no_data                <= 1'b0;
          res_q.info.flags[BF_ABORTED] <= 1'b1;
        end else begin
          res_q.crc_ok <= res_crc_en_q && ro_crc_zero_i && (!ro_all_zero_i || res_converged_q) &&
              !res_no_data_q;
        end
        res_wait_q  <= 1'b0;
        res_valid_o <= 1'b1;
      end else if (res_valid_o && res_ready_i) begin
        res_valid_o <= parked_q;
        blk_done_o  <= 1'b1;
        if (parked_q) begin
          res_q    <= park_q;
          parked_q <= 1'b0;
        end
      end else if (parked_q && !res_wait_q && !res_valid_o) begin
        res_q       <= park_q;
        res_valid_o <= 1'b1;
        parked_q    <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o && !res_ready_i |=>
                   res_valid_o && $stable(
      res_o
  ))
  else $error("wz_ldpc_term: result changed while stalled");
  assert property (@(posedge clk_i) !rst_ni |-> !res_valid_o && !blk_done_o)
  else $error("wz_ldpc_term: result active in reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ro_outstanding_q <= OUT_W'(RO_DEPTH))
  else $error("wz_ldpc_term: readout credit overrun");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ro_begin_i |->
                   ro_idle && !chk_busy_q && !chk_orphan_q)
  else $error("wz_ldpc_term: readout started while the sink is busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ro_begin_i && chk_begin_o))
  else $error("wz_ldpc_term: output readout and CRC check start together");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ro_push_i |->
                   !ro_begin_i && !chk_begin_o && !ro_idle)
  else $error("wz_ldpc_term: readout word pushed outside a pass, the filler bound would slip");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ro_done_i |->
                   res_wait_q || chk_busy_q || chk_orphan_q)
  else $error("wz_ldpc_term: readout done without a waiting pass");
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_wait_i |-> release_block_i)
  else $error("wz_ldpc_term: final readout without a released block");
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_busy_q |-> !res_busy_o)
  else $error("wz_ldpc_term: CRC check overlaps a pending result");
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_orphan_q |->
                   !chk_busy_q && !res_wait_q && !chk_begin_o && !ro_begin_i)
  else $error("wz_ldpc_term: sink reused before the check of a killed block drained");
  assert property (@(posedge clk_i) disable iff (!rst_ni) park_i |->
                   !parked_q && !release_block_i && (res_wait_q || res_valid_o))
  else $error("wz_ldpc_term: result parked without a result ahead of it");
  assert property (@(posedge clk_i) disable iff (!rst_ni) parked_q && !res_wait_q |=> res_valid_o)
  else $error("wz_ldpc_term: parked result not issued once the result ahead left");
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_i |=> !chk_busy_q && !chk_stop_q)
  else $error("wz_ldpc_term: CRC check still counted after a kill");
`endif

endmodule
