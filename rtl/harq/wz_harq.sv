// HARQ soft-buffer engine on the 256-bit AXI4 master.
module wz_harq
  import wz_pkg::*;
  import wz_harq_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    parameter type axi_req_t = wz_pkg::axi_harq_req_t,
    parameter type axi_rsp_t = wz_pkg::axi_harq_rsp_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Only accepted and harq_wait are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wz_slot_state_t                 slots_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [   SLOT_W-1:0] ctx_slot_o,
    input  wz_harq_ctx_t                   ctx_i,
    output axi_req_t                       axi_req_o,
    input  axi_rsp_t                       axi_rsp_i,
    input  wz_blk_alloc_t                  pf_req_i,
    input  logic                           pf_req_valid_i,
    output logic                           pf_req_ready_o,
    output logic                           pf_wr_valid_o,
    output wz_sb_gaddr_t                   pf_wr_addr_o,
    output logic           [   BANK_W-1:0] pf_wr_data_o,
    output wz_pf_done_t                    pf_done_o,
    output logic                           pf_done_valid_o,
    input  logic                           pf_done_ready_i,
    input  wz_blk_ready_t                  wb_req_i,
    input  logic                           wb_req_valid_i,
    output logic                           wb_req_ready_o,
    output logic                           wb_rd_valid_o,
    output wz_sb_gaddr_t                   wb_rd_addr_o,
    input  logic                           wb_rd_ready_i,
    input  logic           [   BANK_W-1:0] wb_rd_data_i,
    input  logic                           wb_rd_data_valid_i,
    output logic           [BUF_IDX_W-1:0] wb_rd_done_o,
    output logic                           wb_rd_done_valid_o,
    output wz_harq_done_t                  done_o,
    output logic                           done_valid_o,
    input  logic                           done_ready_i,
    output logic                           harq_err_o
);

  // BLOCK RECORDS
  // One record per reorder entry carries a block from prefill to write-back.
  blk_rec_t                   records_q     [ROB_ENTRIES];
  logic     [ROB_ENTRIES-1:0] record_live_q;
  logic                       rec_valid;
  logic     [      ROB_W-1:0] rec_rob;
  blk_rec_t                   rec_in;
  logic                       wb_accept;

  // AXI CHANNELS
  harq_ax_t                   ar;
  logic                       ar_valid;
  logic                       r_ready;
  harq_ax_t                   aw;
  logic                       aw_valid;
  harq_w_t                    w;
  logic                       w_valid;
  logic                       b_ready;

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = r_ready;
    axi_req_o.aw       = aw;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w        = w;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = b_ready;
  end

  // PREFILL
  wz_harq_pf u_pf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accepted_i     (slots_i.accepted),
      .harq_wait_i    (slots_i.harq_wait),
      .ctx_slot_o     (ctx_slot_o),
      .ctx_i          (ctx_i),
      .pf_req_i       (pf_req_i),
      .pf_req_valid_i (pf_req_valid_i),
      .pf_req_ready_o (pf_req_ready_o),
      .ar_o           (ar),
      .ar_valid_o     (ar_valid),
      .ar_ready_i     (axi_rsp_i.ar_ready),
      .r_i            (axi_rsp_i.r),
      .r_valid_i      (axi_rsp_i.r_valid),
      .r_ready_o      (r_ready),
      .pf_wr_valid_o  (pf_wr_valid_o),
      .pf_wr_addr_o   (pf_wr_addr_o),
      .pf_wr_data_o   (pf_wr_data_o),
      .pf_done_o      (pf_done_o),
      .pf_done_valid_o(pf_done_valid_o),
      .pf_done_ready_i(pf_done_ready_i),
      .rec_valid_o    (rec_valid),
      .rec_rob_o      (rec_rob),
      .rec_o          (rec_in)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_live_q <= '0;
      for (int unsigned e = 0; e < ROB_ENTRIES; e++) begin
        records_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < ROB_ENTRIES; e++) begin
        if (wb_accept && (ROB_W'(e) == wb_req_i.alloc.rob)) begin
          record_live_q[e] <= 1'b0;
        end
        if (rec_valid && (ROB_W'(e) == rec_rob)) begin
          records_q[e]     <= rec_in;
          record_live_q[e] <= 1'b1;
        end
      end
    end
  end

  // WRITE-BACK
  assign wb_accept = wb_req_valid_i && wb_req_ready_o;

  wz_harq_wb u_wb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .harq_wait_i       (slots_i.harq_wait),
      .wb_req_i          (wb_req_i),
      .wb_req_valid_i    (wb_req_valid_i),
      .wb_req_ready_o    (wb_req_ready_o),
      .rec_i             (records_q[wb_req_i.alloc.rob]),
      .aw_o              (aw),
      .aw_valid_o        (aw_valid),
      .aw_ready_i        (axi_rsp_i.aw_ready),
      .w_o               (w),
      .w_valid_o         (w_valid),
      .w_ready_i         (axi_rsp_i.w_ready),
      .b_i               (axi_rsp_i.b),
      .b_valid_i         (axi_rsp_i.b_valid),
      .b_ready_o         (b_ready),
      .wb_rd_valid_o     (wb_rd_valid_o),
      .wb_rd_addr_o      (wb_rd_addr_o),
      .wb_rd_ready_i     (wb_rd_ready_i),
      .wb_rd_data_i      (wb_rd_data_i),
      .wb_rd_data_valid_i(wb_rd_data_valid_i),
      .wb_rd_done_o      (wb_rd_done_o),
      .wb_rd_done_valid_o(wb_rd_done_valid_o),
      .done_o            (done_o),
      .done_valid_o      (done_valid_o),
      .done_ready_i      (done_ready_i),
      .harq_err_o        (harq_err_o)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (CFG.harq_stride == HARQ_STRIDE && CFG.harq_id_w == HARQ_ID_W)
    else $fatal(1, "wz_harq: image stride and AXI ID width are fixed by wz_pkg");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_accept |->
                   record_live_q[wb_req_i.alloc.rob])
  else $error("wz_harq: write-back of a block that had no prefill");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid |-> !record_live_q[rec_rob])
  else $error("wz_harq: prefill record overwritten before its write-back");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_req_valid_i && !pf_req_ready_o |=>
                   pf_req_valid_i)
  else $error("wz_harq: pf_req dropped before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_req_valid_i && !wb_req_ready_o |=>
                   wb_req_valid_i && $stable(
      wb_req_i
  ))
  else $error("wz_harq: wb_req changed before ready");
`endif

endmodule
