// Polar UCI decode path from the UCI register page to the payload and completion writes.
module wz_uci
  import wz_pkg::*;
  import wz_uci_pkg::*;
  import wz_pol_src_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    parameter type apb_req_t = wz_pkg::apb_req_t,
    parameter type apb_rsp_t = wz_pkg::apb_rsp_t,
    parameter type axi_req_t = wz_pkg::axi_sys_req_t,
    parameter type axi_rsp_t = wz_pkg::axi_sys_rsp_t,
    parameter type job_t = wz_uci_pkg::wz_uci_job_t,
    parameter type blk_t = wz_uci_pkg::wz_pol_blk_t,
    parameter type dout_t = wz_uci_pkg::wz_pol_dout_t,
    parameter type done_t = wz_uci_pkg::wz_uci_done_t
) (
    input  logic     clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni in their disable condition.
    input  logic     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    // system port requesters SYS_ID_UCQ, SYS_ID_POL_SRC and SYS_ID_POL_OUT
    output axi_req_t ucq_axi_req_o,
    input  axi_rsp_t ucq_axi_rsp_i,
    output axi_req_t src_axi_req_o,
    input  axi_rsp_t src_axi_rsp_i,
    output axi_req_t out_axi_req_o,
    input  axi_rsp_t out_axi_rsp_i,
    output logic     busy_o,         // a UCI job is in the table
    output logic     irq_o
);

  // JOB QUEUE
  job_t                               job;
  logic                               job_valid;
  logic                               job_ready;
  wz_uci_slot_state_t                 slots;
  logic               [DTX_THR_W-1:0] dtx_thresh;
  done_t                              done;
  logic                               done_valid;
  logic                               done_ready;

  wz_ucq #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_ucq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .apb_req_i   (apb_req_i),
      .apb_rsp_o   (apb_rsp_o),
      .axi_req_o   (ucq_axi_req_o),
      .axi_rsp_i   (ucq_axi_rsp_i),
      .job_o       (job),
      .job_valid_o (job_valid),
      .job_ready_i (job_ready),
      .slots_o     (slots),
      .dtx_thresh_o(dtx_thresh),
      .done_i      (done),
      .done_valid_i(done_valid),
      .done_ready_o(done_ready),
      .irq_o       (irq_o)
  );

  assign busy_o = (slots.busy != '0);

  // RATE RECOVERY
  wz_pol_cons_req_t                                   cons_req;
  logic                                               cons_req_valid;
  logic                                               cons_req_ready;
  logic             [    POL_BUFS-1:0]                cons_done;
  logic                                               alloc_valid;
  logic                                               alloc_buf;
  logic                                               alloc_shorten;
  logic                                               upd_buf;
  logic             [POL_UPD_LLRS-1:0]                upd_valid;
  logic             [POL_UPD_LLRS-1:0][POL_IDX_W-1:0] upd_pos;
  logic             [POL_UPD_LLRS-1:0][ POL_CH_W-1:0] upd_llr;
  logic                                               upd_ready;
  logic                                               upd_idle;
  blk_t                                               blk;
  logic                                               blk_valid;
  logic                                               blk_ready;
  logic                                               rel_valid;
  logic                                               rel_buf;
  // verilator lint_off UNUSEDSIGNAL
  // Nothing waits on the source alone.
  logic                                               src_idle;
  // verilator lint_on UNUSEDSIGNAL

  wz_pol_src #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_src (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_i           (job),
      .job_valid_i     (job_valid),
      .job_ready_o     (job_ready),
      .slot_state_i    (slots),
      .dtx_thresh_i    (dtx_thresh),
      .axi_req_o       (src_axi_req_o),
      .axi_rsp_i       (src_axi_rsp_i),
      .cons_req_o      (cons_req),
      .cons_req_valid_o(cons_req_valid),
      .cons_req_ready_i(cons_req_ready),
      .cons_done_i     (cons_done),
      .alloc_valid_o   (alloc_valid),
      .alloc_buf_o     (alloc_buf),
      .alloc_shorten_o (alloc_shorten),
      .upd_buf_o       (upd_buf),
      .upd_valid_o     (upd_valid),
      .upd_pos_o       (upd_pos),
      .upd_llr_o       (upd_llr),
      .upd_ready_i     (upd_ready),
      .upd_idle_i      (upd_idle),
      .blk_o           (blk),
      .blk_valid_o     (blk_valid),
      .blk_ready_i     (blk_ready),
      .rel_valid_i     (rel_valid),
      .rel_buf_i       (rel_buf),
      .idle_o          (src_idle)
  );

  // CONSTRUCTION AND CHANNEL BUFFERS
  // Both read ports answer a fixed number of cycles after the request, which
  // is what the decoder counts on, so their valid flags serve the checks only.
  wz_pol_chrd_t      ch_rd;
  logic              ch_rd_valid;
  wz_pol_chword_t    ch_data;
  // verilator lint_off UNUSEDSIGNAL
  logic              ch_data_valid;
  logic              mask_data_valid;
  // verilator lint_on UNUSEDSIGNAL
  wz_pol_mask_rd_t   mask_rd;
  logic              mask_rd_valid;
  wz_pol_mask_word_t mask_data;

  wz_pol_cons u_cons (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_i          (cons_req),
      .req_valid_i    (cons_req_valid),
      .req_ready_o    (cons_req_ready),
      .done_o         (cons_done),
      .mask_rd_valid_i(mask_rd_valid),
      .mask_rd_i      (mask_rd),
      .mask_valid_o   (mask_data_valid),
      .mask_o         (mask_data)
  );

  wz_pol_chbuf #(
      .UPD_LLRS(POL_UPD_LLRS)
  ) u_chbuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_valid_i  (alloc_valid),
      .alloc_buf_i    (alloc_buf),
      .alloc_shorten_i(alloc_shorten),
      .upd_buf_i      (upd_buf),
      .upd_valid_i    (upd_valid),
      .upd_pos_i      (upd_pos),
      .upd_llr_i      (upd_llr),
      .upd_ready_o    (upd_ready),
      .upd_idle_o     (upd_idle),
      .rd_valid_i     (ch_rd_valid),
      .rd_i           (ch_rd),
      .rd_valid_o     (ch_data_valid),
      .rd_data_o      (ch_data)
  );

  // LIST DECODER
  dout_t dout;
  logic  dout_valid;
  logic  dout_ready;

  wz_pol_dec #(
      .CFG        (CFG),
      .blk_t      (blk_t),
      .chrd_t     (wz_pol_chrd_t),
      .chword_t   (wz_pol_chword_t),
      .mask_rd_t  (wz_pol_mask_rd_t),
      .mask_word_t(wz_pol_mask_word_t),
      .dout_t     (dout_t)
  ) u_dec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .blk_i          (blk),
      .blk_valid_i    (blk_valid),
      .blk_ready_o    (blk_ready),
      .chrd_o         (ch_rd),
      .chrd_valid_o   (ch_rd_valid),
      .chrd_data_i    (ch_data),
      .release_valid_o(rel_valid),
      .release_buf_o  (rel_buf),
      .mask_rd_o      (mask_rd),
      .mask_rd_valid_o(mask_rd_valid),
      .mask_rd_data_i (mask_data),
      .dout_o         (dout),
      .dout_valid_o   (dout_valid),
      .dout_ready_i   (dout_ready)
  );

  // PAYLOAD WRITER
  wz_pol_out #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dout_i      (dout),
      .dout_valid_i(dout_valid),
      .dout_ready_o(dout_ready),
      .axi_req_o   (out_axi_req_o),
      .axi_rsp_i   (out_axi_rsp_i),
      .done_o      (done),
      .done_valid_o(done_valid),
      .done_ready_i(done_ready)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  // Shadow of the jobs in the path in issue order, which the done records
  // follow, and of the buffers the decoder holds
  logic [UCI_SLOTS-1:0][UCI_SLOT_W-1:0] order_q;
  logic [UCI_SLOT_W:0] order_head_q;
  logic [UCI_SLOT_W:0] order_tail_q;
  logic [UCI_SLOT_W:0] order_count;
  logic [UCI_SLOT_W-1:0] order_oldest;
  logic [POL_BUFS-1:0] dec_buf_q;  // buffers the decoder holds for a decoded block
  logic blk_decoded;

  assign order_count  = order_tail_q - order_head_q;
  assign order_oldest = order_q[order_head_q[UCI_SLOT_W-1:0]];
  assign blk_decoded  = !blk.dtx && !blk.llr_err && !blk.aborted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q <= '0;
      order_head_q <= '0;
      order_tail_q <= '0;
      dec_buf_q <= '0;
    end else begin
      if (job_valid && job_ready) begin
        order_q[order_tail_q[UCI_SLOT_W-1:0]] <= job.slot;
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (done_valid && done_ready) begin
        order_head_q <= order_head_q + 1'b1;
      end
      for (int unsigned b = 0; b < POL_BUFS; b++) begin
        if (blk_valid && blk_ready && blk_decoded && blk.buf_idx == 1'(b)) dec_buf_q[b] <= 1'b1;
        else if (rel_valid && rel_buf == 1'(b)) dec_buf_q[b] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(order_count) <= UCI_SLOTS)
  else $error("wz_uci: more jobs in the path than slots");
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid |-> slots.busy[job.slot])
  else $error("wz_uci: job handed on from a free slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid |->
                   order_count != '0 && done.slot == order_oldest)
  else $error("wz_uci: done record out of issue order");
  assert property (@(posedge clk_i) disable iff (!rst_ni) dout_valid && dout_ready && dout.last |->
                   order_count != '0)
  else $error("wz_uci: decoded block without a job in the path");
  assert property (@(posedge clk_i) disable iff (!rst_ni) blk_valid && blk_decoded |->
                   cons_done[blk.buf_idx] && !dec_buf_q[blk.buf_idx])
  else $error("wz_uci: block handed to the decoder before its masks or into a held buffer");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_valid |-> dec_buf_q[rel_buf])
  else $error("wz_uci: release of a buffer the decoder was not given");
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid |-> !dec_buf_q[alloc_buf])
  else $error("wz_uci: allocation of a buffer the decoder holds");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ch_rd_valid |-> dec_buf_q[ch_rd.buf_idx])
  else $error("wz_uci: channel read of a buffer the decoder does not hold");
  assert property (@(posedge clk_i) disable iff (!rst_ni) mask_rd_valid |-> dec_buf_q[mask_rd.buf_idx])
  else $error("wz_uci: mask read of a buffer the decoder does not hold");
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid != '0 |-> !dec_buf_q[upd_buf])
  else $error("wz_uci: accumulation into a buffer the decoder holds");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ch_rd_valid |-> ##POL_CHBUF_RD_LAT ch_data_valid)
  else $error("wz_uci: channel data not back after its read latency");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ch_data_valid |-> $past(
      ch_rd_valid, POL_CHBUF_RD_LAT
  ))
  else $error("wz_uci: channel data without a read");
  assert property (@(posedge clk_i) disable iff (!rst_ni) mask_rd_valid |-> ##POL_MASK_RD_LAT mask_data_valid)
  else $error("wz_uci: mask data not back after its read latency");
  assert property (@(posedge clk_i) disable iff (!rst_ni) mask_data_valid |-> $past(
      mask_rd_valid, POL_MASK_RD_LAT
  ))
  else $error("wz_uci: mask data without a read");
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid && !job_ready |=> job_valid && $stable(
      job
  ))
  else $error("wz_uci: job withdrawn or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid && !done_ready |=> done_valid && $stable(
      done
  ))
  else $error("wz_uci: done record withdrawn or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_o |-> order_count == '0)
  else $error("wz_uci: path active with no job in the table");
  assert property (@(posedge clk_i) !rst_ni |-> !irq_o && !job_valid && !blk_valid && !dout_valid &&
                   !done_valid)
  else $error("wz_uci: handshake or irq high in reset");
`endif

endmodule
