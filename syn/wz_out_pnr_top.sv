// Reduced-size output unit, laid out whole.
module wz_out_pnr_top
  import wz_pkg::*;
#(
    parameter int unsigned LANES   = 32,
    parameter int unsigned ENGINES = 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  wz_slot_state_t               slots_i,
    input  wz_regs_t                     regs_i,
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
      engines: ENGINES,
      job_slots: WZ_CFG_DEFAULT.job_slots,
      max_cb: WZ_CFG_DEFAULT.max_cb,
      tag_w: WZ_CFG_DEFAULT.tag_w,
      sys_id_w: WZ_CFG_DEFAULT.sys_id_w,
      harq_id_w: WZ_CFG_DEFAULT.harq_id_w,
      harq_stride: WZ_CFG_DEFAULT.harq_stride,
      uci_slots: WZ_CFG_DEFAULT.uci_slots,
      pol_list: WZ_CFG_DEFAULT.pol_list,
      cells: WZ_CFG_DEFAULT.cells
  };

  wz_out #(
      .CFG(OutCfg)
  ) u_out (
      .*
  );

endmodule
