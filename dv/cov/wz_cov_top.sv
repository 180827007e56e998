// Cover points of the test plan, bound into wz_top in the coverage build only.
module wz_cov_top
  import wz_pkg::*;
  import wz_uci_pkg::*;
#(
    parameter int unsigned ENGINES = 2
) (
    input logic clk,
    input logic rst_sync_n,
    input wz_job_t [NUM_SLOTS-1:0] job_table,
    input wz_regs_t regs,
    input llr_req_t s_llr_req_i,
    input llr_rsp_t s_llr_rsp_o,
    input llr_cmd_req_t m_llr_req_o,
    input llr_cmd_rsp_t m_llr_rsp_i,
    input apb_req_t s_apb_req_i,
    input apb_rsp_t s_apb_rsp_o,
    input axi_sys_req_t m_axi_sys_req_o,
    input axi_sys_rsp_t m_axi_sys_rsp_i,
    input axi_harq_req_t m_axi_harq_req_o,
    input axi_harq_rsp_t m_axi_harq_rsp_i,
    input logic irq_o,
    input logic [SLOT_W-1:0] cmpl_start_slot,
    input logic cmpl_start_valid,
    input logic [ENGINES-1:0] eng_start_valid,
    input logic [ENGINES-1:0] eng_start_ready,
    input wz_eng_result_t [ENGINES-1:0] res,
    input logic [ENGINES-1:0] res_valid,
    input logic [ENGINES-1:0] res_ready,
    input wz_blk_ready_t wb_req,
    input logic wb_req_valid,
    input logic wb_req_ready,
    input wz_harq_done_t harq_done,
    input logic harq_done_valid,
    input logic harq_done_ready,
    input wz_ing_flags_t ing_flags,
    input logic ing_flags_valid,
    input logic ev_stray,
    input status_e cmpl_status,  // status of the completion at the head
    input logic [ROB_ENTRIES-1:0] rob_allocated,
    input wz_blk_tag_t [ROB_ENTRIES-1:0] rob_tags,
    input wz_dl_slot_state_t dl_slots,
    input logic dl_cmpl_start,  // downlink completion record taken
    input logic dl_cmpl_accepted,
    input logic [QM_W-1:0] dl_cmpl_qm,
    input logic dl_cmpl_bg2,
    input logic [1:0] dl_cmpl_rv,
    input logic dl_cmpl_lbrm,
    input logic [1:0] dl_cmpl_crc_type,
    input wz_seg_rsp_t dl_cmpl_seg,
    input logic dl_cmpl_abort,
    input dl_end_e dl_cmpl_cause,
    input logic [CB_W-1:0] dl_cmpl_blocks,
    input logic dl_halted,
    input logic dl_word_fire,  // payload word formed in wz_enc_src
    input logic [6:0] dl_word,  // word of the block being formed
    input logic [6:0] dl_words,  // message words per block
    input logic [CB_W-1:0] dl_block,
    input logic [CB_W-1:0] dl_last_block,
    input logic [3:0] dl_word_shift,  // byte offset of the words within the beats
    input logic dl_word_high_err,  // the later of the word's two beats failed
    input logic uci_in_path,  // a UCI job between wz_pol_src and its done record
    input wz_uci_job_t uci_job,
    input logic uci_job_fire,
    input wz_pol_blk_t uci_blk,  // block handed from wz_pol_src to wz_pol_dec
    input logic uci_blk_fire,
    input wz_pol_dout_t uci_dout,
    input logic uci_dout_fire,
    input wz_uci_done_t uci_done,
    input logic uci_done_fire,
    input wz_uci_slot_state_t uci_slots,
    input logic uci_halted,
    input logic uci_acc_read,  // channel words read from the accumulators this cycle
    input logic [POL_WORD_LLRS-1:0][POL_ACC_W-1:0] uci_acc,
    input logic [POL_WORD_LLRS-1:0] uci_written
);

  // JOB AT COMPLETION
  wz_job_t cmpl_job;
  logic    cmpl_accepted;
  logic    cmpl_start;

  assign cmpl_job = job_table[cmpl_start_slot];
  assign cmpl_start = cmpl_start_valid;
  assign cmpl_accepted = cmpl_start_valid && cmpl_job.accepted;

  // BLOCK RESULTS AND HARQ OUTCOMES
  logic [ENGINES-1:0] result_fire;
  logic [ENGINES-1:0] early_stop;
  logic               harq_fire;
  logic               harq_combine;
  logic               wb_fire;
  logic               wb_combine;
  logic               wb_dtx;
  logic               wb_skip;
  logic               jobs_full;

  for (genvar e = 0; e < ENGINES; e++) begin : g_result
    wz_job_t job;
    assign job = job_table[res[e].info.tag.slot];
    assign result_fire[e] = res_valid[e] && res_ready[e];
    assign early_stop[e] = result_fire[e] && res[e].decoded && res[e].iterations < job.desc.max_iter;
  end

  assign harq_fire = harq_done_valid && harq_done_ready;
  assign harq_combine = job_table[rob_tags[harq_done.rob].slot].desc.combine;
  assign wb_fire = wb_req_valid && wb_req_ready;
  assign wb_combine = job_table[wb_req.alloc.tag.slot].desc.combine;
  assign wb_dtx = wb_req.info.flags[BF_DTX] || wb_req.info.flags[BF_ABORTED];
  assign wb_skip = wb_dtx || wb_req.touched == '0;

  always_comb begin
    jobs_full = 1'b1;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) jobs_full &= job_table[s].busy;
  end

  `define WZ_COVER(name, expr) \
  name: cover property (@(posedge clk) disable iff (!rst_sync_n) (expr));

  // MODULATION, LAYERS AND REDUNDANCY VERSION
  `WZ_COVER(cover_qm_1, cmpl_accepted && cmpl_job.desc.qm == 1)
  `WZ_COVER(cover_qm_2, cmpl_accepted && cmpl_job.desc.qm == 2)
  `WZ_COVER(cover_qm_4, cmpl_accepted && cmpl_job.desc.qm == 4)
  `WZ_COVER(cover_qm_6, cmpl_accepted && cmpl_job.desc.qm == 6)
  `WZ_COVER(cover_qm_8, cmpl_accepted && cmpl_job.desc.qm == 8)
  `WZ_COVER(cover_layers_1, cmpl_accepted && cmpl_job.desc.layers == 1)
  `WZ_COVER(cover_layers_2, cmpl_accepted && cmpl_job.desc.layers == 2)
  `WZ_COVER(cover_layers_3, cmpl_accepted && cmpl_job.desc.layers == 3)
  `WZ_COVER(cover_layers_4, cmpl_accepted && cmpl_job.desc.layers == 4)
  `WZ_COVER(cover_rv_0, cmpl_accepted && cmpl_job.desc.rv == 0)
  `WZ_COVER(cover_rv_1, cmpl_accepted && cmpl_job.desc.rv == 1)
  `WZ_COVER(cover_rv_2, cmpl_accepted && cmpl_job.desc.rv == 2)
  `WZ_COVER(cover_rv_3, cmpl_accepted && cmpl_job.desc.rv == 3)

  // CODE AND SEGMENTATION
  `WZ_COVER(cover_bg1, cmpl_accepted && !cmpl_job.desc.bg2)
  `WZ_COVER(cover_bg2, cmpl_accepted && cmpl_job.desc.bg2)
  `WZ_COVER(cover_crc_none, cmpl_accepted && cmpl_job.desc.crc_type == CRC_TYPE_NONE)
  `WZ_COVER(cover_crc16, cmpl_accepted && cmpl_job.desc.crc_type == CRC_TYPE_16)
  `WZ_COVER(cover_crc24a, cmpl_accepted && cmpl_job.desc.crc_type == CRC_TYPE_24A)
  `WZ_COVER(cover_multi_block, cmpl_accepted && cmpl_job.seg.c > 1)
  `WZ_COVER(cover_filler, cmpl_accepted && cmpl_job.seg.f != 0)
  `WZ_COVER(cover_lbrm, cmpl_accepted && cmpl_job.desc.lbrm && cmpl_job.seg.ncb < cmpl_job.seg.n)
  `WZ_COVER(cover_e_split, cmpl_accepted && cmpl_job.seg.e0 != cmpl_job.seg.e1)

  // DESCRAMBLING
  `WZ_COVER(cover_descr_in_block, cmpl_accepted && !cmpl_job.desc.descr_off)
  `WZ_COVER(cover_descr_off, cmpl_accepted && cmpl_job.desc.descr_off)

  // EARLY TERMINATION
  `WZ_COVER(cover_et_off, cmpl_accepted && cmpl_job.et_mode == ET_OFF)
  `WZ_COVER(cover_et_syndrome, cmpl_accepted && cmpl_job.et_mode == ET_SYNDROME)
  `WZ_COVER(cover_et_crc, cmpl_accepted && cmpl_job.et_mode == ET_CRC)
  `WZ_COVER(cover_early_stop, |early_stop)

  // JOB STATUS
  `WZ_COVER(cover_st_ok, cmpl_start && cmpl_status == ST_OK)
  `WZ_COVER(cover_st_desc_err, cmpl_start && cmpl_status == ST_DESC_ERR)
  `WZ_COVER(cover_st_bad_crc_type, cmpl_start && cmpl_status == ST_BAD_CRC_TYPE)
  `WZ_COVER(cover_st_bad_tbs, cmpl_start && cmpl_status == ST_BAD_TBS)
  `WZ_COVER(cover_st_bad_zc, cmpl_start && cmpl_status == ST_BAD_ZC)
  `WZ_COVER(cover_st_bad_seg_align, cmpl_start && cmpl_status == ST_BAD_SEG_ALIGN)
  `WZ_COVER(cover_st_too_many_cb, cmpl_start && cmpl_status == ST_TOO_MANY_CB)
  `WZ_COVER(cover_st_bad_qm, cmpl_start && cmpl_status == ST_BAD_QM)
  `WZ_COVER(cover_st_bad_layers, cmpl_start && cmpl_status == ST_BAD_LAYERS)
  `WZ_COVER(cover_st_bad_g, cmpl_start && cmpl_status == ST_BAD_G)
  `WZ_COVER(cover_st_bad_ncb, cmpl_start && cmpl_status == ST_BAD_NCB)
  `WZ_COVER(cover_st_bad_iter, cmpl_start && cmpl_status == ST_BAD_ITER)
  `WZ_COVER(cover_st_bad_et, cmpl_start && cmpl_status == ST_BAD_ET)
  `WZ_COVER(cover_st_bad_offset, cmpl_start && cmpl_status == ST_BAD_OFFSET)
  `WZ_COVER(cover_st_bad_align, cmpl_start && cmpl_status == ST_BAD_ALIGN)
  `WZ_COVER(cover_st_dup_tag, cmpl_start && cmpl_status == ST_DUP_TAG)
  `WZ_COVER(cover_st_aborted, cmpl_start && cmpl_status == ST_ABORTED)
  `WZ_COVER(cover_st_output_err, cmpl_start && cmpl_status == ST_OUTPUT_ERR)
  `WZ_COVER(cover_st_decode_fail, cmpl_start && cmpl_status == ST_DECODE_FAIL)

  // HARQ CASES
  `WZ_COVER(cover_harq_flush, wb_fire && !wb_combine && !wb_skip)
  `WZ_COVER(cover_harq_flush_untouched, wb_fire && !wb_combine && wb_skip)
  `WZ_COVER(cover_harq_combine_prior, harq_fire && harq_combine && harq_done.flags == '0)
  `WZ_COVER(cover_harq_prior_absent, harq_fire && harq_combine && harq_done.flags.prior_absent)
  `WZ_COVER(cover_harq_integrity, harq_fire && harq_combine && harq_done.flags.integrity)
  `WZ_COVER(cover_harq_wr_err, harq_fire && harq_done.flags.wr_err)
  `WZ_COVER(cover_harq_combine_dtx, wb_fire && wb_combine && wb_dtx)

  // STREAM POLICING
  `WZ_COVER(cover_stream_stall, s_llr_req_i.tvalid && !s_llr_rsp_o.tready)
  `WZ_COVER(cover_truncated, ing_flags_valid && ing_flags.truncated)
  `WZ_COVER(cover_overrun, ing_flags_valid && ing_flags.overrun)
  `WZ_COVER(cover_timeout, ing_flags_valid && ing_flags.timeout)
  `WZ_COVER(cover_stray_beat, ev_stray)

  // AXI BACK-PRESSURE
  `WZ_COVER(cover_sys_ar_stall, m_axi_sys_req_o.ar_valid && !m_axi_sys_rsp_i.ar_ready)
  `WZ_COVER(cover_sys_aw_stall, m_axi_sys_req_o.aw_valid && !m_axi_sys_rsp_i.aw_ready)
  `WZ_COVER(cover_sys_w_stall, m_axi_sys_req_o.w_valid && !m_axi_sys_rsp_i.w_ready)
  `WZ_COVER(cover_harq_ar_stall, m_axi_harq_req_o.ar_valid && !m_axi_harq_rsp_i.ar_ready)
  `WZ_COVER(cover_harq_aw_stall, m_axi_harq_req_o.aw_valid && !m_axi_harq_rsp_i.aw_ready)
  `WZ_COVER(cover_harq_w_stall, m_axi_harq_req_o.w_valid && !m_axi_harq_rsp_i.w_ready)

  // ENGINES, QUEUES AND RING
  `WZ_COVER(cover_engine_0, eng_start_valid[0] && eng_start_ready[0])
  if (ENGINES > 1) begin : g_second_engine
    `WZ_COVER(cover_engine_1, eng_start_valid[1] && eng_start_ready[1])
    `WZ_COVER(cover_engines_together, !eng_start_ready[0] && !eng_start_ready[1])
  end
  `WZ_COVER(cover_rob_full, &rob_allocated)
  `WZ_COVER(cover_job_table_full, jobs_full)
  `WZ_COVER(cover_ring_halted, $fell(regs.rings_running))
  `WZ_COVER(cover_irq, $rose(irq_o))

  // DOWNLINK EVENTS
  logic dl_accepted;
  logic dl_beat_shared;
  logic ul_beat;
  logic dl_in_flight;

  assign dl_accepted = dl_cmpl_start && dl_cmpl_accepted;
  assign dl_beat_shared = dl_word_fire && dl_word == dl_words - 1'b1 && dl_block != dl_last_block &&
      dl_word_shift != '0;
  assign ul_beat = s_llr_req_i.tvalid && s_llr_rsp_o.tready;
  assign dl_in_flight = |(dl_slots.busy & dl_slots.accepted & ~dl_slots.closing);

  // DOWNLINK MODULATION, CODE AND RATE MATCHING
  `WZ_COVER(cover_dl_qm_1, dl_accepted && dl_cmpl_qm == 1)
  `WZ_COVER(cover_dl_qm_2, dl_accepted && dl_cmpl_qm == 2)
  `WZ_COVER(cover_dl_qm_4, dl_accepted && dl_cmpl_qm == 4)
  `WZ_COVER(cover_dl_qm_6, dl_accepted && dl_cmpl_qm == 6)
  `WZ_COVER(cover_dl_qm_8, dl_accepted && dl_cmpl_qm == 8)
  `WZ_COVER(cover_dl_bg1, dl_accepted && !dl_cmpl_bg2)
  `WZ_COVER(cover_dl_bg2, dl_accepted && dl_cmpl_bg2)
  `WZ_COVER(cover_dl_rv_0, dl_accepted && dl_cmpl_rv == 0)
  `WZ_COVER(cover_dl_rv_1, dl_accepted && dl_cmpl_rv == 1)
  `WZ_COVER(cover_dl_rv_2, dl_accepted && dl_cmpl_rv == 2)
  `WZ_COVER(cover_dl_rv_3, dl_accepted && dl_cmpl_rv == 3)
  `WZ_COVER(cover_dl_lbrm, dl_accepted && dl_cmpl_lbrm && dl_cmpl_seg.ncb < dl_cmpl_seg.n)
  `WZ_COVER(cover_dl_repetition, dl_accepted && dl_cmpl_seg.e1 > E_W'(dl_cmpl_seg.ncb))
  `WZ_COVER(cover_dl_crc16_single,
            dl_accepted && dl_cmpl_seg.c == 1 && dl_cmpl_crc_type == CRC_TYPE_16)
  `WZ_COVER(cover_dl_zc_2, dl_accepted && dl_cmpl_seg.zc == 2)

  // DOWNLINK ERRORS, ABORTS AND TRAFFIC
  // A block's last word takes its high beat from the beat that the next block starts in.
  `WZ_COVER(cover_dl_payload_err_straddle, dl_beat_shared && dl_word_high_err)
  `WZ_COVER(cover_dl_abort_mid_job,
            dl_accepted && dl_cmpl_abort && dl_cmpl_cause == DL_END_ABORT && dl_cmpl_blocks != 0)
  `WZ_COVER(cover_dl_ring_halted, $rose(dl_halted))
  `WZ_COVER(cover_dl_beside_ul, ul_beat && dl_in_flight)

  // UCI EVENTS
  // Per slot, the phase its job is in when an abort request finds it: taken
  // by wz_pol_src until its last block is handed on, in the decoder, or with
  // output words taken by wz_pol_out until its done record.
  logic                  uci_blk_decoded;
  logic [ UCI_SLOTS-1:0] uci_taken_q;
  logic [ UCI_SLOTS-1:0] uci_reading_q;
  logic [ UCI_SLOTS-1:0] uci_writing_q;
  logic                  uci_decoding_q;
  logic [UCI_SLOT_W-1:0] uci_dec_slot_q;
  logic [ UCI_SLOTS-1:0] uci_abort_q;
  logic [ UCI_SLOTS-1:0] uci_abort_new;
  logic                  uci_acc_over;

  assign uci_blk_decoded = uci_blk_fire && !uci_blk.dtx && !uci_blk.llr_err && !uci_blk.aborted;
  assign uci_abort_new   = uci_slots.abort & ~uci_abort_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      uci_taken_q <= '0;
      uci_reading_q <= '0;
      uci_writing_q <= '0;
      uci_decoding_q <= 1'b0;
      uci_dec_slot_q <= '0;
      uci_abort_q <= '0;
    end else begin
      uci_abort_q <= uci_slots.abort;
      if (uci_job_fire) begin
        uci_taken_q[uci_job.slot]   <= 1'b1;
        uci_reading_q[uci_job.slot] <= 1'b1;
      end
      if (uci_blk_fire && uci_blk.tag.last) uci_reading_q[uci_blk.tag.slot] <= 1'b0;
      if (uci_blk_decoded) begin
        uci_decoding_q <= 1'b1;
        uci_dec_slot_q <= uci_blk.tag.slot;
      end else if (uci_dout_fire && uci_dout.last) begin
        uci_decoding_q <= 1'b0;
      end
      if (uci_dout_fire) uci_writing_q[uci_dout.blk.tag.slot] <= 1'b1;
      if (uci_done_fire) begin
        uci_taken_q[uci_done.slot]   <= 1'b0;
        uci_writing_q[uci_done.slot] <= 1'b0;
      end
    end
  end

  always_comb begin
    uci_acc_over = 1'b0;
    for (int unsigned p = 0; p < POL_WORD_LLRS; p++) begin
      uci_acc_over |= uci_acc_read && uci_written[p] &&
          $signed(uci_acc[p]) > $signed(POL_ACC_W'(POL_LLR_MAX));
    end
  end

  // UCI CODE
  `WZ_COVER(cover_uci_n_32, uci_blk_decoded && uci_blk.code.log_n == POL_LOG_N_W'(5))
  `WZ_COVER(cover_uci_n_1024, uci_blk_decoded && uci_blk.code.log_n == POL_LOG_N_W'(10))
  `WZ_COVER(cover_uci_repeat, uci_blk_decoded && uci_blk.code.rm == RM_REPEAT)
  `WZ_COVER(cover_uci_puncture, uci_blk_decoded && uci_blk.code.rm == RM_PUNCTURE)
  `WZ_COVER(cover_uci_shorten, uci_blk_decoded && uci_blk.code.rm == RM_SHORTEN)
  `WZ_COVER(cover_uci_two_seg, uci_blk_decoded && uci_blk.two_seg && uci_blk.tag.seg)
  `WZ_COVER(cover_uci_filler, uci_blk_decoded && uci_blk.filler && !uci_blk.tag.seg)
  `WZ_COVER(cover_uci_pc, uci_blk_decoded && uci_blk.code.pc && !uci_blk.code.pc_wm)
  `WZ_COVER(cover_uci_pc_wm, uci_blk_decoded && uci_blk.code.pc && uci_blk.code.pc_wm)
  `WZ_COVER(cover_uci_crc6, uci_blk_decoded && !uci_blk.code.crc11)
  `WZ_COVER(cover_uci_crc11, uci_blk_decoded && uci_blk.code.crc11)
  `WZ_COVER(cover_uci_e_8192, uci_blk_decoded && uci_blk.code.e == UCI_E_W'(UCI_E_MAX))
  `WZ_COVER(cover_uci_acc_over_127, uci_acc_over)

  // UCI OUTCOMES AND ERRORS
  `WZ_COVER(cover_uci_dtx_threshold, uci_blk_fire && uci_blk.dtx && uci_blk.mag_sum != '0)
  `WZ_COVER(cover_uci_dtx_zero, uci_blk_fire && uci_blk.dtx && uci_blk.mag_sum == '0)
  `WZ_COVER(cover_uci_crc_fail,
            uci_dout_fire && uci_dout.last && uci_dout.res.decoded && !uci_dout.res.crc_ok)
  `WZ_COVER(cover_uci_llr_err, uci_blk_fire && uci_blk.llr_err)
  `WZ_COVER(cover_uci_out_err, uci_done_fire && uci_done.out_err)
  `WZ_COVER(cover_uci_ring_halted, $rose(uci_halted))

  // UCI ABORTS BY PHASE
  `WZ_COVER(cover_uci_abort_queued, |(uci_abort_new & uci_slots.busy & ~uci_taken_q))
  `WZ_COVER(cover_uci_abort_reading, |(uci_abort_new & uci_reading_q))
  `WZ_COVER(cover_uci_abort_decoding, uci_decoding_q && uci_abort_new[uci_dec_slot_q])
  `WZ_COVER(cover_uci_abort_writing, |(uci_abort_new & uci_writing_q))

  // UCI BESIDE THE OTHER PATHS
  `WZ_COVER(cover_uci_beside_ul_dl, uci_in_path && ul_beat && dl_in_flight)

  // DEADLINE SCHEDULING EVENTS
  // The stream of the last request is followed at the ports, so that a cancel can be
  // placed before the stream, at its first beat or later in it.
  localparam logic [APB_ADDR_W-1:0] MODE_ADDR = APB_ADDR_W'('h0A0);
  localparam logic [APB_ADDR_W-1:0] TIME_ADDR = APB_ADDR_W'('h0A4);
  localparam logic [APB_ADDR_W-1:0] ABORT_ADDR = APB_ADDR_W'('h050);

  logic              request_fire;
  logic              cancel_fire;
  logic              apb_write;
  logic              waiting_q;  // requested, no beat taken yet
  logic [ TAG_W-1:0] waiting_tag_q;
  logic              streaming_q;
  logic [ TAG_W-1:0] streaming_tag_q;
  logic [      31:0] streamed_q;  // beats of the current stream
  logic              mode_write_q;
  logic              mode_asked_q;
  logic              mode_before_q;
  logic              cmpl_late;
  logic              cmpl_deadline_mode;
  logic              cut_result;
  logic              cut_et_crc;
  logic              shared_base;
  logic [MAX_CELLS-1:0] cells_busy;

  assign request_fire = m_llr_req_o.tvalid && m_llr_rsp_i.tready && !m_llr_req_o.tuser;
  assign cancel_fire = m_llr_req_o.tvalid && m_llr_rsp_i.tready && m_llr_req_o.tuser;
  assign apb_write = s_apb_req_i.psel && s_apb_req_i.penable && s_apb_req_i.pwrite &&
      s_apb_rsp_o.pready;
  assign cmpl_deadline_mode = cmpl_start && regs.deadline_mode;
  assign cmpl_late = cmpl_deadline_mode && cmpl_job.desc.deadline_valid &&
      $signed(regs.time_now - cmpl_job.desc.deadline) >= 0;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      waiting_q <= 1'b0;
      waiting_tag_q <= '0;
      streaming_q <= 1'b0;
      streaming_tag_q <= '0;
      streamed_q <= '0;
      mode_write_q <= 1'b0;
      mode_asked_q <= 1'b0;
      mode_before_q <= 1'b0;
    end else begin
      if (request_fire) begin
        waiting_q <= 1'b1;
        waiting_tag_q <= m_llr_req_o.tdata;
      end
      if (ul_beat) begin
        if (waiting_q && s_llr_req_i.tuser == waiting_tag_q) waiting_q <= 1'b0;
        if (!streaming_q || s_llr_req_i.tlast) streamed_q <= s_llr_req_i.tlast ? '0 : 32'd1;
        else streamed_q <= streamed_q + 1'b1;
        streaming_q <= !s_llr_req_i.tlast;
        streaming_tag_q <= s_llr_req_i.tuser;
      end
      mode_write_q <= apb_write && s_apb_req_i.paddr == MODE_ADDR;
      mode_asked_q <= s_apb_req_i.pwdata[0];
      mode_before_q <= regs.deadline_mode;
    end
  end

  logic [ENGINES-1:0] cut_fire;
  logic [ENGINES-1:0] cut_crc;

  for (genvar e = 0; e < ENGINES; e++) begin : g_cut
    wz_job_t job;
    assign job = job_table[res[e].info.tag.slot];
    assign cut_fire[e] = result_fire[e] && !res[e].decoded && regs.deadline_mode &&
        job.desc.deadline_valid && $signed(regs.time_now - job.desc.deadline) >= 0;
    assign cut_crc[e] = cut_fire[e] && job.et_mode == ET_CRC;
  end

  assign cut_result = |cut_fire;
  assign cut_et_crc = |cut_crc;

  // Tag bits [15:14] carry the cell in deadline mode.
  always_comb begin
    shared_base = 1'b0;
    cells_busy  = '0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (job_table[s].busy) cells_busy[job_table[s].desc.tag[TAG_W-1-:CELL_W]] = 1'b1;
      for (int unsigned t = s + 1; t < NUM_SLOTS; t++) begin
        shared_base |= job_table[s].busy && job_table[s].accepted && job_table[t].busy &&
            job_table[t].accepted && job_table[s].desc.harq_base == job_table[t].desc.harq_base &&
            job_table[s].desc.tag[TAG_W-1-:CELL_W] != job_table[t].desc.tag[TAG_W-1-:CELL_W];
      end
    end
  end

  // REQUESTS AND CANCELS
  `WZ_COVER(cover_sched_request, request_fire)
  `WZ_COVER(cover_sched_request_stall, m_llr_req_o.tvalid && !m_llr_rsp_i.tready)
  `WZ_COVER(cover_sched_cancel_before_stream,
            cancel_fire && waiting_q && m_llr_req_o.tdata == waiting_tag_q)
  `WZ_COVER(cover_sched_cancel_first_beat, cancel_fire && streaming_q &&
                                           m_llr_req_o.tdata == streaming_tag_q && streamed_q == 1)
  `WZ_COVER(cover_sched_cancel_mid_stream, cancel_fire && streaming_q &&
                                           m_llr_req_o.tdata == streaming_tag_q && streamed_q > 1)

  // DEADLINE OUTCOMES
  `WZ_COVER(cover_st_bad_cell, cmpl_start && cmpl_status == ST_BAD_CELL)
  `WZ_COVER(cover_st_bad_deadline, cmpl_start && cmpl_status == ST_BAD_DEADLINE)
  `WZ_COVER(cover_st_deadline, cmpl_start && cmpl_status == ST_DEADLINE)
  `WZ_COVER(cover_late_flag, cmpl_late && cmpl_status != ST_DEADLINE)
  `WZ_COVER(cover_no_stream_head, cmpl_deadline_mode && (cmpl_status == ST_DESC_ERR ||
                                  cmpl_status >= ST_BAD_BG && cmpl_status <= ST_DUP_TAG))
  `WZ_COVER(cover_deadline_aborted, cmpl_deadline_mode && cmpl_status == ST_ABORTED)
  `WZ_COVER(cover_preempt_engine, cut_result)
  `WZ_COVER(cover_preempt_et_crc, cut_et_crc)

  // REGISTERS, TIME AND MODE
  `WZ_COVER(cover_mode_deadline, $rose(regs.deadline_mode))
  `WZ_COVER(cover_mode_in_order, $fell(regs.deadline_mode))
  `WZ_COVER(cover_mode_write_ignored,
            mode_write_q && mode_asked_q != mode_before_q && regs.deadline_mode == mode_before_q)
  `WZ_COVER(cover_time_written_back, apb_write && s_apb_req_i.paddr == TIME_ADDR &&
                                     $signed(s_apb_req_i.pwdata - regs.time_now) < 0)
  `WZ_COVER(cover_time_wrap, $past(regs.time_now) == '1 && regs.time_now == '0)
  `WZ_COVER(cover_abort_deadline_mode, apb_write && s_apb_req_i.paddr == ABORT_ADDR &&
                                       regs.deadline_mode)
  `WZ_COVER(cover_sched_ring_halted, $fell(regs.rings_running) && regs.deadline_mode)

  // CELLS
  `WZ_COVER(cover_four_cells_in_table, regs.deadline_mode && &cells_busy)
  `WZ_COVER(cover_shared_base_two_cells, regs.deadline_mode && shared_base)

  `undef WZ_COVER

endmodule

bind wz_top wz_cov_top #(
    .ENGINES(CFG.engines)
) u_cov_top (
    .*,
    .job_table(u_jobq.u_table.entries),
    .cmpl_status(u_out.u_cmpl.status),
    .rob_allocated(u_out.u_rob.allocated_q),
    .rob_tags(u_out.u_rob.tag_q),
    .dl_cmpl_start(u_dlq.cmpl_start),
    .dl_cmpl_accepted(u_dlq.table_q[u_dlq.cmpl_slot].accepted),
    .dl_cmpl_qm(u_dlq.table_q[u_dlq.cmpl_slot].desc.qm),
    .dl_cmpl_bg2(u_dlq.table_q[u_dlq.cmpl_slot].desc.bg2),
    .dl_cmpl_rv(u_dlq.table_q[u_dlq.cmpl_slot].desc.rv),
    .dl_cmpl_lbrm(u_dlq.table_q[u_dlq.cmpl_slot].desc.lbrm),
    .dl_cmpl_crc_type(u_dlq.table_q[u_dlq.cmpl_slot].desc.crc_type_raw),
    .dl_cmpl_seg(u_dlq.table_q[u_dlq.cmpl_slot].seg),
    .dl_cmpl_abort(u_dlq.table_q[u_dlq.cmpl_slot].abort_req),
    .dl_cmpl_cause(u_dlq.table_q[u_dlq.cmpl_slot].cause),
    .dl_cmpl_blocks(u_dlq.table_q[u_dlq.cmpl_slot].blocks),
    .dl_halted(u_dlq.halted),
    .dl_word_fire(u_enc_src.word_fire),
    .dl_word(u_enc_src.word_q),
    .dl_words(u_enc_src.words_q),
    .dl_block(u_enc_src.blk_q),
    .dl_last_block(u_enc_src.last_blk_q),
    .dl_word_shift(u_enc_src.word_shift),
    .dl_word_high_err(u_enc_src.hi_beat.err),
    .uci_in_path(u_uci.order_count != '0),
    .uci_job(u_uci.job),
    .uci_job_fire(u_uci.job_valid && u_uci.job_ready),
    .uci_blk(u_uci.blk),
    .uci_blk_fire(u_uci.blk_valid && u_uci.blk_ready),
    .uci_dout(u_uci.dout),
    .uci_dout_fire(u_uci.dout_valid && u_uci.dout_ready),
    .uci_done(u_uci.done),
    .uci_done_fire(u_uci.done_valid && u_uci.done_ready),
    .uci_slots(u_uci.slots),
    .uci_halted(u_uci.u_ucq.halted),
    .uci_acc_read(u_uci.u_chbuf.rd_pending_q),
    .uci_acc(u_uci.u_chbuf.bank_acc),
    .uci_written(u_uci.u_chbuf.bank_written)
);
