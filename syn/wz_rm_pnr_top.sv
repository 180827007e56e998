// Reduced-lane rate matcher; its codeword read port has the used lanes only.
module wz_rm_pnr_top
  import wz_pkg::*;
#(
    parameter int unsigned LANES = 32
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  wz_dl_cw_t               cw_i,
    input  logic                    cw_valid_i,
    output logic                    cw_ready_o,
    output logic                    cw_rd_valid_o,
    output logic                    cw_rd_buf_o,
    output logic        [COL_W-1:0] cw_rd_col_o,
    input  logic        [LANES-1:0] cw_rd_data_i,
    output logic                    cw_free_valid_o,
    output logic                    cw_free_buf_o,
    output logic    [DL_SLOT_W-1:0] ctx_slot_o,
    input  wz_dl_rm_ctx_t           ctx_i,
    output axi_sys_req_t            axi_req_o,
    input  axi_sys_rsp_t            axi_rsp_i,
    output wz_dl_done_t             done_o,
    output logic                    done_valid_o,
    input  logic                    done_ready_i
);

  localparam wz_cfg_t RmCfg = '{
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

  wz_rm #(
      .CFG(RmCfg)
  ) u_rm (
      .cw_rd_data_i(MAX_LANES'(cw_rd_data_i)),
      .*
  );

endmodule
