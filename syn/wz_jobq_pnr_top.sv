// Uplink job queue at a reduced slot count, laid out whole.
module wz_jobq_pnr_top
  import wz_pkg::*;
#(
    parameter int unsigned JOB_SLOTS = 4
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  apb_req_t                    apb_req_i,
    output apb_rsp_t                    apb_rsp_o,
    output axi_sys_req_t                axi_req_o,
    input  axi_sys_rsp_t                axi_rsp_i,
    output wz_seg_req_t                 seg_req_o,
    output logic                        seg_req_valid_o,
    input  logic                        seg_req_ready_i,
    input  wz_seg_rsp_t                 seg_rsp_i,
    input  logic                        seg_rsp_valid_i,
    output logic                        seg_rsp_ready_o,
    output wz_slot_state_t              slots_o,
    output wz_slot_tags_t               tags_o,
    input  logic           [SLOT_W-1:0] ing_ctx_slot_i,
    output wz_ing_ctx_t                 ing_ctx_o,
    input  logic           [SLOT_W-1:0] pack_ctx_slot_i,
    output wz_ing_ctx_t                 pack_ctx_o,
    input  logic           [SLOT_W-1:0] rr_ctx_slot_i,
    output wz_rr_ctx_t                  rr_ctx_o,
    input  logic           [SLOT_W-1:0] disp_ctx_slot_i,
    output wz_disp_ctx_t                disp_ctx_o,
    input  logic           [SLOT_W-1:0] harq_ctx_slot_i,
    output wz_harq_ctx_t                harq_ctx_o,
    input  logic           [SLOT_W-1:0] eng_ctx_slot_i    [WZ_CFG_DEFAULT.engines],
    output wz_eng_ctx_t                 eng_ctx_o         [WZ_CFG_DEFAULT.engines],
    input  logic           [SLOT_W-1:0] out_ctx_slot_i,
    output wz_out_ctx_t                 out_ctx_o,
    input  logic           [SLOT_W-1:0] cmpl_ctx_slot_i,
    output wz_cmpl_ctx_t                cmpl_ctx_o,
    output wz_regs_t                    regs_o,
    input  wz_ing_flags_t               ing_flags_i,
    input  logic                        ing_flags_valid_i,
    input  wz_events_t                  events_i,
    input  logic           [SLOT_W-1:0] cmpl_start_slot_i,
    input  logic                        cmpl_start_valid_i,
    input  wz_cmpl_done_t               cmpl_done_i,
    input  logic                        cmpl_done_valid_i,
    output logic                        irq_o
);

  localparam wz_cfg_t JobqCfg = '{
      lanes: WZ_CFG_DEFAULT.lanes,
      engines: WZ_CFG_DEFAULT.engines,
      job_slots: JOB_SLOTS,
      max_cb: WZ_CFG_DEFAULT.max_cb,
      tag_w: WZ_CFG_DEFAULT.tag_w,
      sys_id_w: WZ_CFG_DEFAULT.sys_id_w,
      harq_id_w: WZ_CFG_DEFAULT.harq_id_w,
      harq_stride: WZ_CFG_DEFAULT.harq_stride,
      uci_slots: WZ_CFG_DEFAULT.uci_slots,
      pol_list: WZ_CFG_DEFAULT.pol_list,
      cells: WZ_CFG_DEFAULT.cells
  };

  wz_jobq #(.CFG(JobqCfg)) u_jobq (.*);

endmodule
