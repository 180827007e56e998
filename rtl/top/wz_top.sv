// Top level of the PUSCH decode, PUSCH UCI decode and PDSCH encode subsystem.
module wz_top
  import wz_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    parameter type llr_req_t = wz_pkg::llr_req_t,
    parameter type llr_rsp_t = wz_pkg::llr_rsp_t,
    parameter type llr_cmd_req_t = wz_pkg::llr_cmd_req_t,
    parameter type llr_cmd_rsp_t = wz_pkg::llr_cmd_rsp_t,
    parameter type sys_req_t = wz_pkg::axi_sys_req_t,
    parameter type sys_rsp_t = wz_pkg::axi_sys_rsp_t,
    parameter type harq_req_t = wz_pkg::axi_harq_req_t,
    parameter type harq_rsp_t = wz_pkg::axi_harq_rsp_t,
    parameter type apb_req_t = wz_pkg::apb_req_t,
    parameter type apb_rsp_t = wz_pkg::apb_rsp_t
) (
    input  logic      clk,
    input  logic      rst_n,
    input  llr_req_t  s_llr_req_i,
    output llr_rsp_t  s_llr_rsp_o,
    output llr_cmd_req_t m_llr_req_o,
    input  llr_cmd_rsp_t m_llr_rsp_i,
    output sys_req_t  m_axi_sys_req_o,
    input  sys_rsp_t  m_axi_sys_rsp_i,
    output harq_req_t m_axi_harq_req_o,
    input  harq_rsp_t m_axi_harq_rsp_i,
    input  apb_req_t  s_apb_req_i,
    output apb_rsp_t  s_apb_rsp_o,
    output logic      irq_o
);

  localparam int unsigned ENGINES = CFG.engines;
  localparam int unsigned LANES = CFG.lanes;

  // RESET
  logic rst_sync_n;

  wz_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // APB PAGES
  apb_req_t up_apb_req;
  apb_rsp_t up_apb_rsp;
  apb_req_t dl_apb_req;
  apb_rsp_t dl_apb_rsp;
  apb_req_t uci_apb_req;
  apb_rsp_t uci_apb_rsp;

  wz_apb_page #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_apb_page (
      .clk_i    (clk),
      .rst_ni   (rst_sync_n),
      .apb_req_i(s_apb_req_i),
      .apb_rsp_o(s_apb_rsp_o),
      .up_req_o (up_apb_req),
      .up_rsp_i (up_apb_rsp),
      .dl_req_o (dl_apb_req),
      .dl_rsp_i (dl_apb_rsp),
      .uci_req_o(uci_apb_req),
      .uci_rsp_i(uci_apb_rsp)
  );

  // SYSTEM PORT
  // Requester index equals the AXI ID of its transfers.
  sys_req_t [SYS_REQUESTERS-1:0] sys_req;
  sys_rsp_t [SYS_REQUESTERS-1:0] sys_rsp;

  wz_sys_arb #(
      .req_t(sys_req_t),
      .rsp_t(sys_rsp_t)
  ) u_sys_arb (
      .clk_i  (clk),
      .rst_ni (rst_sync_n),
      .req_i  (sys_req),
      .rsp_o  (sys_rsp),
      .m_req_o(m_axi_sys_req_o),
      .m_rsp_i(m_axi_sys_rsp_i)
  );

  // SEGMENTATION REQUESTS
  // Requester 0 is the uplink queue, 1 the downlink queue.
  wz_seg_req_t [1:0] seg_reqs;
  logic        [1:0] seg_reqs_valid;
  logic        [1:0] seg_reqs_ready;
  wz_seg_rsp_t [1:0] seg_rsps;
  logic        [1:0] seg_rsps_valid;
  logic        [1:0] seg_rsps_ready;

  // SHARED STATE
  wz_slot_state_t           slots;
  wz_slot_tags_t            tags;
  wz_regs_t                 regs;
  wz_events_t               events;

  // JOB CONTEXT READS
  logic [SLOT_W-1:0]        ing_ctx_slot;
  wz_ing_ctx_t              ing_ctx;
  logic [SLOT_W-1:0]        pack_ctx_slot;
  wz_ing_ctx_t              pack_ctx;
  logic [SLOT_W-1:0]        rr_ctx_slot;
  wz_rr_ctx_t               rr_ctx;
  logic [SLOT_W-1:0]        disp_ctx_slot;
  wz_disp_ctx_t             disp_ctx;
  logic [SLOT_W-1:0]        harq_ctx_slot;
  wz_harq_ctx_t             harq_ctx;
  logic [SLOT_W-1:0]        eng_ctx_slot   [ENGINES];
  wz_eng_ctx_t              eng_ctx        [ENGINES];
  logic [SLOT_W-1:0]        out_ctx_slot;
  wz_out_ctx_t              out_ctx;
  logic [SLOT_W-1:0]        cmpl_ctx_slot;
  wz_cmpl_ctx_t             cmpl_ctx;

  // JOB QUEUE AND SEGMENTATION
  wz_seg_req_t              seg_req;
  logic                     seg_req_valid;
  logic                     seg_req_ready;
  wz_seg_rsp_t              seg_rsp;
  logic                     seg_rsp_valid;
  logic                     seg_rsp_ready;
  logic                     up_irq;
  wz_ing_flags_t            ing_flags;
  wz_ing_stream_t           ing_stream;
  logic                     ing_stream_valid;
  logic                     ing_flags_valid;
  wz_cmpl_done_t            cmpl_done;
  logic                     cmpl_done_valid;
  logic [SLOT_W-1:0]        cmpl_start_slot;
  logic                     cmpl_start_valid;
  logic                     ev_stray;
  logic                     ev_harq_err;
  logic                     ev_out_err;
  logic                     ev_blk_fail;

  assign events = '{
          stray_beat: ev_stray,
          harq_err: ev_harq_err,
          out_err: ev_out_err,
          blk_fail: ev_blk_fail
      };

  wz_jobq #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .axi_req_t(sys_req_t),
      .axi_rsp_t(sys_rsp_t),
      .seg_req_t(wz_seg_req_t),
      .seg_rsp_t(wz_seg_rsp_t),
      .llr_cmd_req_t(llr_cmd_req_t),
      .llr_cmd_rsp_t(llr_cmd_rsp_t)
  ) u_jobq (
      .clk_i             (clk),
      .rst_ni            (rst_sync_n),
      .apb_req_i         (up_apb_req),
      .apb_rsp_o         (up_apb_rsp),
      .axi_req_o         (sys_req[SYS_ID_JOBQ]),
      .axi_rsp_i         (sys_rsp[SYS_ID_JOBQ]),
      .seg_req_o         (seg_reqs[0]),
      .seg_req_valid_o   (seg_reqs_valid[0]),
      .seg_req_ready_i   (seg_reqs_ready[0]),
      .seg_rsp_i         (seg_rsps[0]),
      .seg_rsp_valid_i   (seg_rsps_valid[0]),
      .seg_rsp_ready_o   (seg_rsps_ready[0]),
      .slots_o           (slots),
      .tags_o            (tags),
      .ing_ctx_slot_i    (ing_ctx_slot),
      .ing_ctx_o         (ing_ctx),
      .pack_ctx_slot_i   (pack_ctx_slot),
      .pack_ctx_o        (pack_ctx),
      .rr_ctx_slot_i     (rr_ctx_slot),
      .rr_ctx_o          (rr_ctx),
      .disp_ctx_slot_i   (disp_ctx_slot),
      .disp_ctx_o        (disp_ctx),
      .harq_ctx_slot_i   (harq_ctx_slot),
      .harq_ctx_o        (harq_ctx),
      .eng_ctx_slot_i    (eng_ctx_slot),
      .eng_ctx_o         (eng_ctx),
      .out_ctx_slot_i    (out_ctx_slot),
      .out_ctx_o         (out_ctx),
      .cmpl_ctx_slot_i   (cmpl_ctx_slot),
      .cmpl_ctx_o        (cmpl_ctx),
      .regs_o            (regs),
      .ing_flags_i       (ing_flags),
      .ing_flags_valid_i (ing_flags_valid),
      .events_i          (events),
      .cmpl_start_slot_i (cmpl_start_slot),
      .cmpl_start_valid_i(cmpl_start_valid),
      .cmpl_done_i       (cmpl_done),
      .cmpl_done_valid_i (cmpl_done_valid),
      .m_llr_req_o       (m_llr_req_o),
      .m_llr_rsp_i       (m_llr_rsp_i),
      .ing_stream_i      (ing_stream),
      .ing_stream_valid_i(ing_stream_valid),
      .irq_o             (up_irq)
  );

  wz_seg_arb #(
      .req_t(wz_seg_req_t),
      .rsp_t(wz_seg_rsp_t)
  ) u_seg_arb (
      .clk_i          (clk),
      .rst_ni         (rst_sync_n),
      .req_i          (seg_reqs),
      .req_valid_i    (seg_reqs_valid),
      .req_ready_o    (seg_reqs_ready),
      .rsp_o          (seg_rsps),
      .rsp_valid_o    (seg_rsps_valid),
      .rsp_ready_i    (seg_rsps_ready),
      .seg_req_o      (seg_req),
      .seg_req_valid_o(seg_req_valid),
      .seg_req_ready_i(seg_req_ready),
      .seg_rsp_i      (seg_rsp),
      .seg_rsp_valid_i(seg_rsp_valid),
      .seg_rsp_ready_o(seg_rsp_ready)
  );

  wz_seg #(
      .CFG  (CFG),
      .req_t(wz_seg_req_t),
      .rsp_t(wz_seg_rsp_t)
  ) u_seg (
      .clk_i      (clk),
      .rst_ni     (rst_sync_n),
      .req_i      (seg_req),
      .req_valid_i(seg_req_valid),
      .req_ready_o(seg_req_ready),
      .rsp_o      (seg_rsp),
      .rsp_valid_o(seg_rsp_valid),
      .rsp_ready_i(seg_rsp_ready)
  );

  // STREAM FRONT END
  wz_beat_t beat;
  logic     beat_valid;
  logic     beat_ready;

  wz_ingress #(
      .CFG      (CFG),
      .llr_req_t(llr_req_t),
      .llr_rsp_t(llr_rsp_t)
  ) u_ingress (
      .clk_i           (clk),
      .rst_ni          (rst_sync_n),
      .llr_req_i       (s_llr_req_i),
      .llr_rsp_o       (s_llr_rsp_o),
      .slots_i         (slots),
      .tags_i          (tags),
      .ctx_slot_o      (ing_ctx_slot),
      .ctx_i           (ing_ctx),
      .pack_ctx_slot_o (pack_ctx_slot),
      .pack_ctx_i      (pack_ctx),
      .regs_i          (regs),
      .beat_o          (beat),
      .beat_valid_o    (beat_valid),
      .beat_ready_i    (beat_ready),
      .ing_flags_o     (ing_flags),
      .ing_flags_valid_o(ing_flags_valid),
      .ing_stream_o      (ing_stream),
      .ing_stream_valid_o(ing_stream_valid),
      .stray_o         (ev_stray)
  );

  // RATE RECOVERY
  wz_blk_alloc_t rr_blk;
  logic          rr_blk_valid;
  logic          rr_blk_ready;
  logic          rr_sb_rd_valid;
  wz_sb_addr_t   rr_sb_rd_addr;
  logic [BANK_W-1:0] rr_sb_rd_data;
  logic          rr_sb_wr_valid;
  wz_sb_addr_t   rr_sb_wr_addr;
  logic [BANK_W-1:0] rr_sb_wr_data;
  wz_blk_info_t  rr_done;
  logic          rr_done_valid;
  logic          rr_done_ready;

  wz_rr #(
      .CFG(CFG)
  ) u_rr (
      .clk_i         (clk),
      .rst_ni        (rst_sync_n),
      .slots_i       (slots),
      .ctx_slot_o    (rr_ctx_slot),
      .ctx_i         (rr_ctx),
      .beat_i        (beat),
      .beat_valid_i  (beat_valid),
      .beat_ready_o  (beat_ready),
      .blk_i         (rr_blk),
      .blk_valid_i   (rr_blk_valid),
      .blk_ready_o   (rr_blk_ready),
      .sb_rd_valid_o (rr_sb_rd_valid),
      .sb_rd_addr_o  (rr_sb_rd_addr),
      .sb_rd_data_i  (rr_sb_rd_data),
      .sb_wr_valid_o (rr_sb_wr_valid),
      .sb_wr_addr_o  (rr_sb_wr_addr),
      .sb_wr_data_o  (rr_sb_wr_data),
      .done_o        (rr_done),
      .done_valid_o  (rr_done_valid),
      .done_ready_i  (rr_done_ready)
  );

  // DISPATCH AND SOFT BUFFERS
  wz_blk_alloc_t  rob_alloc;
  logic           rob_alloc_valid;
  logic           rob_release;
  wz_blk_alloc_t  pf_req;
  logic           pf_req_valid;
  logic           pf_req_ready;
  logic           pf_wr_valid;
  wz_sb_gaddr_t   pf_wr_addr;
  logic [BANK_W-1:0] pf_wr_data;
  wz_pf_done_t    pf_done;
  logic           pf_done_valid;
  logic           pf_done_ready;
  wz_blk_ready_t  wb_req;
  logic           wb_req_valid;
  logic           wb_req_ready;
  logic           wb_rd_valid;
  wz_sb_gaddr_t   wb_rd_addr;
  logic           wb_rd_ready;
  logic [BANK_W-1:0] wb_rd_data;
  logic           wb_rd_data_valid;
  logic [BUF_IDX_W-1:0] wb_rd_done;
  logic           wb_rd_done_valid;

  wz_blk_ready_t  [ENGINES-1:0]               eng_start;
  logic           [ENGINES-1:0]               eng_start_valid;
  logic           [ENGINES-1:0]               eng_start_ready;
  logic           [ENGINES-1:0]               eng_rd_valid;
  logic           [ENGINES-1:0][COL_W-1:0]    eng_rd_col;
  logic           [ENGINES-1:0][LANES*LLR_W-1:0] eng_rd_data;
  logic           [ENGINES-1:0]               eng_load_done;
  logic           [ENGINES-1:0]               eng_blk_done;

  wz_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk_i             (clk),
      .rst_ni            (rst_sync_n),
      .slots_i           (slots),
      .ctx_slot_o        (disp_ctx_slot),
      .ctx_i             (disp_ctx),
      .rob_alloc_o       (rob_alloc),
      .rob_alloc_valid_o (rob_alloc_valid),
      .rob_release_i     (rob_release),
      .rr_blk_o          (rr_blk),
      .rr_blk_valid_o    (rr_blk_valid),
      .rr_blk_ready_i    (rr_blk_ready),
      .rr_sb_rd_valid_i  (rr_sb_rd_valid),
      .rr_sb_rd_addr_i   (rr_sb_rd_addr),
      .rr_sb_rd_data_o   (rr_sb_rd_data),
      .rr_sb_wr_valid_i  (rr_sb_wr_valid),
      .rr_sb_wr_addr_i   (rr_sb_wr_addr),
      .rr_sb_wr_data_i   (rr_sb_wr_data),
      .rr_done_i         (rr_done),
      .rr_done_valid_i   (rr_done_valid),
      .rr_done_ready_o   (rr_done_ready),
      .pf_req_o          (pf_req),
      .pf_req_valid_o    (pf_req_valid),
      .pf_req_ready_i    (pf_req_ready),
      .pf_wr_valid_i     (pf_wr_valid),
      .pf_wr_addr_i      (pf_wr_addr),
      .pf_wr_data_i      (pf_wr_data),
      .pf_done_i         (pf_done),
      .pf_done_valid_i   (pf_done_valid),
      .pf_done_ready_o   (pf_done_ready),
      .wb_req_o          (wb_req),
      .wb_req_valid_o    (wb_req_valid),
      .wb_req_ready_i    (wb_req_ready),
      .wb_rd_valid_i     (wb_rd_valid),
      .wb_rd_addr_i      (wb_rd_addr),
      .wb_rd_ready_o     (wb_rd_ready),
      .wb_rd_data_o      (wb_rd_data),
      .wb_rd_data_valid_o(wb_rd_data_valid),
      .wb_rd_done_i      (wb_rd_done),
      .wb_rd_done_valid_i(wb_rd_done_valid),
      .eng_start_o       (eng_start),
      .eng_start_valid_o (eng_start_valid),
      .eng_start_ready_i (eng_start_ready),
      .eng_rd_valid_i    (eng_rd_valid),
      .eng_rd_col_i      (eng_rd_col),
      .eng_rd_data_o     (eng_rd_data),
      .eng_load_done_i   (eng_load_done),
      .eng_blk_done_i    (eng_blk_done)
  );

  // HARQ
  wz_harq_done_t harq_done;
  logic          harq_done_valid;
  logic          harq_done_ready;

  wz_harq #(
      .CFG      (CFG),
      .axi_req_t(harq_req_t),
      .axi_rsp_t(harq_rsp_t)
  ) u_harq (
      .clk_i             (clk),
      .rst_ni            (rst_sync_n),
      .slots_i           (slots),
      .ctx_slot_o        (harq_ctx_slot),
      .ctx_i             (harq_ctx),
      .axi_req_o         (m_axi_harq_req_o),
      .axi_rsp_i         (m_axi_harq_rsp_i),
      .pf_req_i          (pf_req),
      .pf_req_valid_i    (pf_req_valid),
      .pf_req_ready_o    (pf_req_ready),
      .pf_wr_valid_o     (pf_wr_valid),
      .pf_wr_addr_o      (pf_wr_addr),
      .pf_wr_data_o      (pf_wr_data),
      .pf_done_o         (pf_done),
      .pf_done_valid_o   (pf_done_valid),
      .pf_done_ready_i   (pf_done_ready),
      .wb_req_i          (wb_req),
      .wb_req_valid_i    (wb_req_valid),
      .wb_req_ready_o    (wb_req_ready),
      .wb_rd_valid_o     (wb_rd_valid),
      .wb_rd_addr_o      (wb_rd_addr),
      .wb_rd_ready_i     (wb_rd_ready),
      .wb_rd_data_i      (wb_rd_data),
      .wb_rd_data_valid_i(wb_rd_data_valid),
      .wb_rd_done_o      (wb_rd_done),
      .wb_rd_done_valid_o(wb_rd_done_valid),
      .done_o            (harq_done),
      .done_valid_o      (harq_done_valid),
      .done_ready_i      (harq_done_ready),
      .harq_err_o        (ev_harq_err)
  );

  // ENGINES
  wz_hd_word_t    [ENGINES-1:0] hd;
  logic           [ENGINES-1:0] hd_valid;
  logic           [ENGINES-1:0] hd_ready;
  wz_eng_result_t [ENGINES-1:0] res;
  logic           [ENGINES-1:0] res_valid;
  logic           [ENGINES-1:0] res_ready;

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    wz_engine #(
        .CFG(CFG)
    ) u_engine (
        .clk_i        (clk),
        .rst_ni       (rst_sync_n),
        .slots_i      (slots),
        .ctx_slot_o   (eng_ctx_slot[e]),
        .ctx_i        (eng_ctx[e]),
        .start_i      (eng_start[e]),
        .start_valid_i(eng_start_valid[e]),
        .start_ready_o(eng_start_ready[e]),
        .rd_valid_o   (eng_rd_valid[e]),
        .rd_col_o     (eng_rd_col[e]),
        .rd_data_i    (eng_rd_data[e]),
        .load_done_o  (eng_load_done[e]),
        .hd_o         (hd[e]),
        .hd_valid_o   (hd_valid[e]),
        .hd_ready_i   (hd_ready[e]),
        .res_o        (res[e]),
        .res_valid_o  (res_valid[e]),
        .res_ready_i  (res_ready[e]),
        .blk_done_o   (eng_blk_done[e])
    );
  end

  // OUTPUT
  wz_out #(
      .CFG      (CFG),
      .axi_req_t(sys_req_t),
      .axi_rsp_t(sys_rsp_t)
  ) u_out (
      .clk_i             (clk),
      .rst_ni            (rst_sync_n),
      .slots_i           (slots),
      .ctx_slot_o        (out_ctx_slot),
      .ctx_i             (out_ctx),
      .cmpl_ctx_slot_o   (cmpl_ctx_slot),
      .cmpl_ctx_i        (cmpl_ctx),
      .regs_i            (regs),
      .rob_alloc_i       (rob_alloc),
      .rob_alloc_valid_i (rob_alloc_valid),
      .rob_release_o     (rob_release),
      .hd_i              (hd),
      .hd_valid_i        (hd_valid),
      .hd_ready_o        (hd_ready),
      .res_i             (res),
      .res_valid_i       (res_valid),
      .res_ready_o       (res_ready),
      .harq_done_i       (harq_done),
      .harq_done_valid_i (harq_done_valid),
      .harq_done_ready_o (harq_done_ready),
      .axi_req_o         (sys_req[SYS_ID_OUT]),
      .axi_rsp_i         (sys_rsp[SYS_ID_OUT]),
      .cmpl_start_slot_o (cmpl_start_slot),
      .cmpl_start_valid_o(cmpl_start_valid),
      .cmpl_done_o       (cmpl_done),
      .cmpl_done_valid_o (cmpl_done_valid),
      .out_err_o         (ev_out_err),
      .blk_fail_o        (ev_blk_fail)
  );


  // DOWNLINK ENCODE PATH
  wz_dl_slot_state_t     dl_slots;
  wz_dl_job_tag_t        dl_job;
  logic                  dl_job_valid;
  logic                  dl_job_ready;
  logic [DL_SLOT_W-1:0]  src_ctx_slot;
  wz_dl_src_ctx_t        src_ctx;
  logic [DL_SLOT_W-1:0]  enc_ctx_slot;
  wz_dl_enc_ctx_t        enc_ctx;
  logic [DL_SLOT_W-1:0]  rm_ctx_slot;
  wz_dl_rm_ctx_t         rm_ctx;
  wz_dl_sys_t            enc_sys;
  logic                  enc_sys_valid;
  logic                  enc_sys_ready;
  wz_dl_cw_t             cw;
  logic                  cw_valid;
  logic                  cw_ready;
  logic                  cw_rd_valid;
  logic                  cw_rd_buf;
  logic [COL_W-1:0]      cw_rd_col;
  logic [MAX_LANES-1:0]  cw_rd_data;
  logic                  cw_free_valid;
  logic                  cw_free_buf;
  wz_dl_done_t           dl_done;
  logic                  dl_done_valid;
  logic                  dl_done_ready;
  logic                  dl_irq;

  wz_dlq #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .axi_req_t(sys_req_t),
      .axi_rsp_t(sys_rsp_t),
      .seg_req_t(wz_seg_req_t),
      .seg_rsp_t(wz_seg_rsp_t)
  ) u_dlq (
      .clk_i          (clk),
      .rst_ni         (rst_sync_n),
      .apb_req_i      (dl_apb_req),
      .apb_rsp_o      (dl_apb_rsp),
      .axi_req_o      (sys_req[SYS_ID_DLQ]),
      .axi_rsp_i      (sys_rsp[SYS_ID_DLQ]),
      .seg_req_o      (seg_reqs[1]),
      .seg_req_valid_o(seg_reqs_valid[1]),
      .seg_req_ready_i(seg_reqs_ready[1]),
      .seg_rsp_i      (seg_rsps[1]),
      .seg_rsp_valid_i(seg_rsps_valid[1]),
      .seg_rsp_ready_o(seg_rsps_ready[1]),
      .slots_o        (dl_slots),
      .job_o          (dl_job),
      .job_valid_o    (dl_job_valid),
      .job_ready_i    (dl_job_ready),
      .src_ctx_slot_i (src_ctx_slot),
      .src_ctx_o      (src_ctx),
      .enc_ctx_slot_i (enc_ctx_slot),
      .enc_ctx_o      (enc_ctx),
      .rm_ctx_slot_i  (rm_ctx_slot),
      .rm_ctx_o       (rm_ctx),
      .done_i         (dl_done),
      .done_valid_i   (dl_done_valid),
      .done_ready_o   (dl_done_ready),
      .irq_o          (dl_irq)
  );

  wz_enc_src #(
      .CFG      (CFG),
      .axi_req_t(sys_req_t),
      .axi_rsp_t(sys_rsp_t)
  ) u_enc_src (
      .clk_i      (clk),
      .rst_ni     (rst_sync_n),
      .job_i      (dl_job),
      .slots_i    (dl_slots),
      .ctx_i      (src_ctx),
      .job_valid_i(dl_job_valid),
      .job_ready_o(dl_job_ready),
      .ctx_slot_o (src_ctx_slot),
      .axi_req_o  (sys_req[SYS_ID_ENC_SRC]),
      .axi_rsp_i  (sys_rsp[SYS_ID_ENC_SRC]),
      .sys_o      (enc_sys),
      .sys_valid_o(enc_sys_valid),
      .sys_ready_i(enc_sys_ready)
  );

  wz_enc #(
      .CFG(CFG)
  ) u_enc (
      .clk_i          (clk),
      .rst_ni         (rst_sync_n),
      .sys_i          (enc_sys),
      .sys_valid_i    (enc_sys_valid),
      .sys_ready_o    (enc_sys_ready),
      .ctx_slot_o     (enc_ctx_slot),
      .ctx_i          (enc_ctx),
      .cw_o           (cw),
      .cw_valid_o     (cw_valid),
      .cw_ready_i     (cw_ready),
      .cw_rd_valid_i  (cw_rd_valid),
      .cw_rd_buf_i    (cw_rd_buf),
      .cw_rd_col_i    (cw_rd_col),
      .cw_rd_data_o   (cw_rd_data),
      .cw_free_valid_i(cw_free_valid),
      .cw_free_buf_i  (cw_free_buf)
  );

  wz_rm #(
      .CFG      (CFG),
      .axi_req_t(sys_req_t),
      .axi_rsp_t(sys_rsp_t)
  ) u_rm (
      .clk_i          (clk),
      .rst_ni         (rst_sync_n),
      .cw_i           (cw),
      .cw_valid_i     (cw_valid),
      .cw_ready_o     (cw_ready),
      .cw_rd_valid_o  (cw_rd_valid),
      .cw_rd_buf_o    (cw_rd_buf),
      .cw_rd_col_o    (cw_rd_col),
      .cw_rd_data_i   (cw_rd_data),
      .cw_free_valid_o(cw_free_valid),
      .cw_free_buf_o  (cw_free_buf),
      .ctx_slot_o     (rm_ctx_slot),
      .ctx_i          (rm_ctx),
      .axi_req_o      (sys_req[SYS_ID_RM]),
      .axi_rsp_i      (sys_rsp[SYS_ID_RM]),
      .done_o         (dl_done),
      .done_valid_o   (dl_done_valid),
      .done_ready_i   (dl_done_ready)
  );

  // UCI PATH
  logic uci_irq;
  // verilator lint_off UNUSEDSIGNAL
  // The busy flag is for the coverage probes.
  logic uci_busy;
  // verilator lint_on UNUSEDSIGNAL

  wz_uci #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .axi_req_t(sys_req_t),
      .axi_rsp_t(sys_rsp_t)
  ) u_uci (
      .clk_i        (clk),
      .rst_ni       (rst_sync_n),
      .apb_req_i    (uci_apb_req),
      .apb_rsp_o    (uci_apb_rsp),
      .ucq_axi_req_o(sys_req[wz_uci_pkg::SYS_ID_UCQ]),
      .ucq_axi_rsp_i(sys_rsp[wz_uci_pkg::SYS_ID_UCQ]),
      .src_axi_req_o(sys_req[wz_uci_pkg::SYS_ID_POL_SRC]),
      .src_axi_rsp_i(sys_rsp[wz_uci_pkg::SYS_ID_POL_SRC]),
      .out_axi_req_o(sys_req[wz_uci_pkg::SYS_ID_POL_OUT]),
      .out_axi_rsp_i(sys_rsp[wz_uci_pkg::SYS_ID_POL_OUT]),
      .busy_o       (uci_busy),
      .irq_o        (uci_irq)
  );

  assign irq_o = up_irq || dl_irq || uci_irq;


`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (CFG.job_slots == NUM_SLOTS)
    else $fatal(1, "wz_top: the job slots are fixed by wz_pkg");
    assert (CFG.cells >= 1 && CFG.cells <= MAX_CELLS)
    else $fatal(1, "wz_top: one to four cells");
    assert (CFG.lanes % BANK_LANES == 0 && CFG.lanes <= MAX_LANES && CFG.lanes >= BANK_LANES)
    else $fatal(1, "wz_top: lane count must be a multiple of 32 up to 384");
    assert (CFG.engines >= 1 && CFG.engines <= 2)
    else $fatal(1, "wz_top: one or two engines");
    assert (SYS_REQUESTERS == 32'(wz_uci_pkg::SYS_ID_POL_OUT) + 1 &&
            wz_uci_pkg::SYS_ID_UCQ == SYS_ID_RM + 1'b1)
    else $fatal(1, "wz_top: the UCI requesters must follow the others on the system port");
  end

  assert property (@(posedge clk) !rst_sync_n |-> !s_llr_rsp_o.tready && !irq_o)
  else $error("wz_top: stream ready or irq during reset");
  assert property (@(posedge clk) !rst_sync_n |-> !m_axi_sys_req_o.ar_valid &&
                   !m_axi_sys_req_o.aw_valid && !m_axi_sys_req_o.w_valid &&
                   !m_axi_harq_req_o.ar_valid && !m_axi_harq_req_o.aw_valid &&
                   !m_axi_harq_req_o.w_valid)
  else $error("wz_top: AXI valid during reset");
`endif

endmodule
