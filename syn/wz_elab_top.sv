// Reduced-lane wrapper of the top used by the elaboration check.
module wz_elab_top
  import wz_pkg::*;
#(
    parameter int unsigned LANES = 64
) (
    input  logic          clk,
    input  logic          rst_n,
    input  llr_req_t      s_llr_req_i,
    output llr_rsp_t      s_llr_rsp_o,
    output llr_cmd_req_t  m_llr_req_o,
    input  llr_cmd_rsp_t  m_llr_rsp_i,
    output axi_sys_req_t  m_axi_sys_req_o,
    input  axi_sys_rsp_t  m_axi_sys_rsp_i,
    output axi_harq_req_t m_axi_harq_req_o,
    input  axi_harq_rsp_t m_axi_harq_rsp_i,
    input  apb_req_t      s_apb_req_i,
    output apb_rsp_t      s_apb_rsp_o,
    output logic          irq_o
);

  localparam wz_cfg_t ElabCfg = '{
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

  wz_top #(
      .CFG(ElabCfg)
  ) u_top (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_llr_req_i     (s_llr_req_i),
      .s_llr_rsp_o     (s_llr_rsp_o),
      .m_llr_req_o     (m_llr_req_o),
      .m_llr_rsp_i     (m_llr_rsp_i),
      .m_axi_sys_req_o (m_axi_sys_req_o),
      .m_axi_sys_rsp_i (m_axi_sys_rsp_i),
      .m_axi_harq_req_o(m_axi_harq_req_o),
      .m_axi_harq_rsp_i(m_axi_harq_rsp_i),
      .s_apb_req_i     (s_apb_req_i),
      .s_apb_rsp_o     (s_apb_rsp_o),
      .irq_o           (irq_o)
  );

endmodule
