// Output unit at a reduced lane count, placed on its own by the layout flow.
module wz_out_pnr_top
  import wz_pkg::*;
#(
    parameter  int unsigned LANES   = 32,
    localparam int unsigned NUM_ENG = WZ_CFG_DEFAULT.engines
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  wz_slot_state_t               slots_i,
    output logic           [ SLOT_W-1:0] ctx_slot_o,
    input  wz_out_ctx_t                  ctx_i,
    output logic           [ SLOT_W-1:0] cmpl_ctx_slot_o,
    input  wz_cmpl_ctx_t                 cmpl_ctx_i,
    input  wz_regs_t                     regs_i,
    input  wz_blk_alloc_t                rob_alloc_i,
    input  logic                         rob_alloc_valid_i,
    output logic                         rob_release_o,
    input  wz_hd_word_t    [NUM_ENG-1:0] hd_i,
    input  logic           [NUM_ENG-1:0] hd_valid_i,
    output logic           [NUM_ENG-1:0] hd_ready_o,
    input  wz_eng_result_t [NUM_ENG-1:0] res_i,
    input  logic           [NUM_ENG-1:0] res_valid_i,
    output logic           [NUM_ENG-1:0] res_ready_o,
    input  wz_harq_done_t                harq_done_i,
    input  logic                         harq_done_valid_i,
    output logic                         harq_done_ready_o,
    output axi_sys_req_t                 axi_req_o,
    input  axi_sys_rsp_t                 axi_rsp_i,
    output logic           [ SLOT_W-1:0] cmpl_start_slot_o,
    output logic                         cmpl_start_valid_o,
    output wz_cmpl_done_t                cmpl_done_o,
    output logic                         cmpl_done_valid_o,
    output logic                         out_err_o,
    output logic                         blk_fail_o
);

  localparam wz_cfg_t OutCfg = '{
      lanes: LANES,
      engines: WZ_CFG_DEFAULT.engines,
      job_slots: WZ_CFG_DEFAULT.job_slots,
      rob_entries: WZ_CFG_DEFAULT.rob_entries,
      max_cb: WZ_CFG_DEFAULT.max_cb,
      tag_w: WZ_CFG_DEFAULT.tag_w,
      sys_id_w: WZ_CFG_DEFAULT.sys_id_w,
      harq_id_w: WZ_CFG_DEFAULT.harq_id_w,
      harq_stride: WZ_CFG_DEFAULT.harq_stride,
      uci_slots: WZ_CFG_DEFAULT.uci_slots,
      pol_list: WZ_CFG_DEFAULT.pol_list,
      pol_pe: WZ_CFG_DEFAULT.pol_pe
  };

  wz_out #(
      .CFG      (OutCfg),
      .axi_req_t(axi_sys_req_t),
      .axi_rsp_t(axi_sys_rsp_t)
  ) u_out (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slots_i           (slots_i),
      .ctx_slot_o        (ctx_slot_o),
      .ctx_i             (ctx_i),
      .cmpl_ctx_slot_o   (cmpl_ctx_slot_o),
      .cmpl_ctx_i        (cmpl_ctx_i),
      .regs_i            (regs_i),
      .rob_alloc_i       (rob_alloc_i),
      .rob_alloc_valid_i (rob_alloc_valid_i),
      .rob_release_o     (rob_release_o),
      .hd_i              (hd_i),
      .hd_valid_i        (hd_valid_i),
      .hd_ready_o        (hd_ready_o),
      .res_i             (res_i),
      .res_valid_i       (res_valid_i),
      .res_ready_o       (res_ready_o),
      .harq_done_i       (harq_done_i),
      .harq_done_valid_i (harq_done_valid_i),
      .harq_done_ready_o (harq_done_ready_o),
      .axi_req_o         (axi_req_o),
      .axi_rsp_i         (axi_rsp_i),
      .cmpl_start_slot_o (cmpl_start_slot_o),
      .cmpl_start_valid_o(cmpl_start_valid_o),
      .cmpl_done_o       (cmpl_done_o),
      .cmpl_done_valid_o (cmpl_done_valid_o),
      .out_err_o         (out_err_o),
      .blk_fail_o        (blk_fail_o)
  );

endmodule
