// Reduced-lane engine, the remaining top of its layout by sub-unit.
module wz_engine_pnr_top
  import wz_pkg::*;
#(
    parameter int unsigned LANES = 32
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  wz_slot_state_t                   slots_i,
    output logic           [     SLOT_W-1:0] ctx_slot_o,
    input  wz_eng_ctx_t                      ctx_i,
    input  wz_blk_ready_t                    start_i,
    input  logic                             start_valid_i,
    output logic                             start_ready_o,
    output logic                             rd_valid_o,
    output logic           [      COL_W-1:0] rd_col_o,
    input  logic           [LANES*LLR_W-1:0] rd_data_i,
    output logic                             load_done_o,
    output wz_hd_word_t                      hd_o,
    output logic                             hd_valid_o,
    input  logic                             hd_ready_i,
    output wz_eng_result_t                   res_o,
    output logic                             res_valid_o,
    input  logic                             res_ready_i,
    output logic                             blk_done_o
);

  localparam wz_cfg_t EngineCfg = '{
      lanes: LANES,
      engines: WZ_CFG_DEFAULT.engines,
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

  wz_engine #(
      .CFG(EngineCfg)
  ) u_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slots_i      (slots_i),
      .ctx_slot_o   (ctx_slot_o),
      .ctx_i        (ctx_i),
      .start_i      (start_i),
      .start_valid_i(start_valid_i),
      .start_ready_o(start_ready_o),
      .rd_valid_o   (rd_valid_o),
      .rd_col_o     (rd_col_o),
      .rd_data_i    (rd_data_i),
      .load_done_o  (load_done_o),
      .hd_o         (hd_o),
      .hd_valid_o   (hd_valid_o),
      .hd_ready_i   (hd_ready_i),
      .res_o        (res_o),
      .res_valid_o  (res_valid_o),
      .res_ready_i  (res_ready_i),
      .blk_done_o   (blk_done_o)
  );

endmodule
