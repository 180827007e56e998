// Reset harness around wz_dlq for the G sum reset check.
module wz_formal_dlq_m42
  import wz_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input apb_req_t                     apb_req_i,
    input axi_sys_rsp_t                 axi_rsp_i,
    input logic                         seg_req_ready_i,
    input wz_seg_rsp_t                  seg_rsp_i,
    input logic                         seg_rsp_valid_i,
    input logic                         job_ready_i,
    input logic         [DL_SLOT_W-1:0] src_ctx_slot_i,
    input logic         [DL_SLOT_W-1:0] enc_ctx_slot_i,
    input logic         [DL_SLOT_W-1:0] rm_ctx_slot_i,
    input wz_dl_done_t                  done_i,
    input logic                         done_valid_i
);

  // RESET
  logic init_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b1;

  assign rst_n = rst_ni && init_q;

  // DUT
  apb_rsp_t          apb_rsp;
  axi_sys_req_t      axi_req;
  wz_seg_req_t       seg_req;
  logic              seg_req_valid;
  logic              seg_rsp_ready;
  wz_dl_slot_state_t slots;
  wz_dl_job_tag_t    job;
  logic              job_valid;
  wz_dl_src_ctx_t    src_ctx;
  wz_dl_enc_ctx_t    enc_ctx;
  wz_dl_rm_ctx_t     rm_ctx;
  logic              done_ready;
  logic              irq;

  wz_dlq u_dlq (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp),
      .axi_req_o      (axi_req),
      .axi_rsp_i      (axi_rsp_i),
      .seg_req_o      (seg_req),
      .seg_req_valid_o(seg_req_valid),
      .seg_req_ready_i(seg_req_ready_i),
      .seg_rsp_i      (seg_rsp_i),
      .seg_rsp_valid_i(seg_rsp_valid_i),
      .seg_rsp_ready_o(seg_rsp_ready),
      .slots_o        (slots),
      .job_o          (job),
      .job_valid_o    (job_valid),
      .job_ready_i    (job_ready_i),
      .src_ctx_slot_i (src_ctx_slot_i),
      .src_ctx_o      (src_ctx),
      .enc_ctx_slot_i (enc_ctx_slot_i),
      .enc_ctx_o      (enc_ctx),
      .rm_ctx_slot_i  (rm_ctx_slot_i),
      .rm_ctx_o       (rm_ctx),
      .done_i         (done_i),
      .done_valid_i   (done_valid_i),
      .done_ready_o   (done_ready),
      .irq_o          (irq)
  );

endmodule
