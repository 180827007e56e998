// Lint top joining the downlink source to the encoder.
module wz_enc_lint_top
  import wz_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  wz_dl_job_tag_t                    job_i,
    input  logic                              job_valid_i,
    output logic                              job_ready_o,
    output logic              [DL_SLOT_W-1:0] src_ctx_slot_o,
    input  wz_dl_src_ctx_t                    src_ctx_i,
    output logic              [DL_SLOT_W-1:0] enc_ctx_slot_o,
    input  wz_dl_enc_ctx_t                    enc_ctx_i,
    input  wz_dl_slot_state_t                 slots_i,
    output axi_sys_req_t                      axi_req_o,
    input  axi_sys_rsp_t                      axi_rsp_i,
    output wz_dl_cw_t                         cw_o,
    output logic                              cw_valid_o,
    input  logic                              cw_ready_i,
    input  logic                              cw_rd_valid_i,
    input  logic                              cw_rd_buf_i,
    input  logic              [    COL_W-1:0] cw_rd_col_i,
    output logic              [MAX_LANES-1:0] cw_rd_data_o,
    input  logic                              cw_free_valid_i,
    input  logic                              cw_free_buf_i
);

  wz_dl_sys_t sys;
  logic       sys_valid;
  logic       sys_ready;

  wz_enc_src #(
      .CFG(CFG)
  ) u_src (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_i      (job_i),
      .slots_i    (slots_i),
      .job_valid_i(job_valid_i),
      .job_ready_o(job_ready_o),
      .ctx_slot_o (src_ctx_slot_o),
      .ctx_i      (src_ctx_i),
      .axi_req_o  (axi_req_o),
      .axi_rsp_i  (axi_rsp_i),
      .sys_o      (sys),
      .sys_valid_o(sys_valid),
      .sys_ready_i(sys_ready)
  );

  wz_enc #(
      .CFG(CFG)
  ) u_enc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sys_i          (sys),
      .sys_valid_i    (sys_valid),
      .sys_ready_o    (sys_ready),
      .ctx_slot_o     (enc_ctx_slot_o),
      .ctx_i          (enc_ctx_i),
      .cw_o           (cw_o),
      .cw_valid_o     (cw_valid_o),
      .cw_ready_i     (cw_ready_i),
      .cw_rd_valid_i  (cw_rd_valid_i),
      .cw_rd_buf_i    (cw_rd_buf_i),
      .cw_rd_col_i    (cw_rd_col_i),
      .cw_rd_data_o   (cw_rd_data_o),
      .cw_free_valid_i(cw_free_valid_i),
      .cw_free_buf_i  (cw_free_buf_i)
  );

endmodule
