// Job table of the job queue with its compares and context read ports.
module wz_jobq_table
  import wz_pkg::*;
  import wz_ring_pkg::*;
  import wz_jobq_pkg::*;
#(
    parameter wz_cfg_t CFG = WZ_CFG_DEFAULT,
    parameter int unsigned SLOTS = NUM_SLOTS,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                  deadline_i,
    input logic                  fetch_i,
    input logic [SLOT_IDX_W-1:0] fetch_slot_i,
    input logic [RING_IDX_W-1:0] fetch_idx_i,   // job sequence of a fetch or a load

    // a staged job, offered every cycle, and its load into fetch_slot_i
    input logic                                  load_i,
    input wz_stage_t                             load_job_i,
    input logic                                  load_abort_i,
    input logic      [ NUM_SLOTS-1:0]            late_abort_i,   // abort raised by the deadline
    input logic      [ NUM_SLOTS-1:0][CELL_W-1:0] slot_cell_i,
    input logic      [ NUM_SLOTS-1:0][RING_IDX_W-1:0] slot_ring_idx_i,

    input logic                  beat_valid_i,
    input logic [SLOT_IDX_W-1:0] beat_slot_i,
    input logic [           1:0] beat_idx_i,
    input logic [SYS_DATA_W-1:0] beat_data_i,
    input logic                  beat_last_i,
    input logic                  beat_err_i,
    input logic [     SLOTS-1:0] stored_i,      // descriptor fully received
    input logic [     SLOTS-1:0] desc_err_i,    // a beat of the descriptor returned an error

    input  logic        [SLOT_IDX_W-1:0] val_slot_i,
    output wz_desc_t                     val_desc_o,
    output logic                         dup_tag_o,
    input  logic                         seg_valid_i,
    input  wz_seg_rsp_t                  seg_i,
    input  logic                         val_write_i,
    input  status_e                      val_status_i,
    input  crc_sel_e                     val_crc_sel_i,

    input  wz_ing_flags_t                  ing_flags_i,
    input  logic                           ing_flags_valid_i,
    input  logic                           abort_valid_i,
    input  logic          [     TAG_W-1:0] abort_tag_i,
    output logic                           abort_found_o,
    output logic          [ NUM_SLOTS-1:0] sw_abort_o,     // slots found by the software abort
    output logic          [ NUM_SLOTS-1:0] tag_valid_o,    // validated tags, for the staging
    input  logic          [SLOT_IDX_W-1:0] cmpl_start_slot_i,
    input  logic                           cmpl_start_valid_i,
    input  logic          [SLOT_IDX_W-1:0] cmpl_done_slot_i,
    input  logic                           cmpl_ok_i,
    output logic          [RING_IDX_W-1:0] cmpl_idx_o,
    output logic          [      SLOT_W:0] busy_count_o,

    output logic          [NUM_SLOTS-1:0] busy_o,
    output logic          [NUM_SLOTS-1:0] ready_o,
    output logic          [NUM_SLOTS-1:0] accepted_o,
    output logic          [NUM_SLOTS-1:0] abort_o,
    output logic          [NUM_SLOTS-1:0] closing_o,
    output logic          [NUM_SLOTS-1:0] lap_o,
    output logic          [NUM_SLOTS-1:0] takes_beats_o,
    output logic          [    SLOTS-1:0] same_page_o,
    output wz_slot_tags_t                 tags_o,

    input  logic         [SLOT_W-1:0] ing_ctx_slot_i,
    output wz_ing_ctx_t               ing_ctx_o,
    input  logic         [SLOT_W-1:0] pack_ctx_slot_i,
    output wz_ing_ctx_t               pack_ctx_o,
    input  logic         [SLOT_W-1:0] rr_ctx_slot_i,
    output wz_rr_ctx_t                rr_ctx_o,
    input  logic         [SLOT_W-1:0] disp_ctx_slot_i,
    output wz_disp_ctx_t              disp_ctx_o,
    input  logic         [SLOT_W-1:0] harq_ctx_slot_i,
    output wz_harq_ctx_t              harq_ctx_o,
    input  logic         [SLOT_W-1:0] eng_ctx_slot_i [CFG.engines],
    output wz_eng_ctx_t               eng_ctx_o      [CFG.engines],
    input  logic         [SLOT_W-1:0] out_ctx_slot_i,
    output wz_out_ctx_t               out_ctx_o,
    input  logic         [SLOT_W-1:0] cmpl_ctx_slot_i,
    output wz_cmpl_ctx_t              cmpl_ctx_o
);

  // Entries at or past SLOTS are held at zero, so every vector and context
  // read of those slots is zero.
  wz_job_t [NUM_SLOTS-1:0] entries;
  logic [SLOTS-1:0] abort_match;
  logic [NUM_SLOTS-1:0] flag_hit;
  wz_desc_t desc;

  assign desc = entries[SLOT_W'(val_slot_i)].desc;
  assign val_desc_o = desc;
  assign cmpl_idx_o = slot_ring_idx_i[SLOT_W'(cmpl_done_slot_i)];

  // TAG COMPARES
  wz_ring_state_t [SLOTS-1:0] state;
  logic [SLOTS-1:0] busy;
  logic [SLOT_IDX_W:0] busy_count;
  logic [SLOTS-1:0] closing_slot;
  logic [SLOTS-1:0] done_slot;

  wz_ring_jobs #(
      .SLOTS(SLOTS),
      .ISSUE(1'b0)
  ) u_jobs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .state_i      (state),
      .tags_i       (tags_o[SLOTS-1:0]),
      .stored_i     (stored_i),
      .desc_err_i   (desc_err_i),
      .busy_o       (busy),
      .busy_count_o (busy_count),
      .val_slot_i   (val_slot_i),
      .dup_tag_o    (dup_tag_o),
      .abort_valid_i(abort_valid_i),
      .abort_tag_i  (abort_tag_i),
      .abort_o      (abort_match),
      .abort_found_o(abort_found_o),
      .close_valid_i(cmpl_start_valid_i),
      .close_slot_i (cmpl_start_slot_i),
      .close_o      (closing_slot),
      .free_valid_i (cmpl_ok_i),
      .free_slot_i  (cmpl_done_slot_i),
      .free_o       (done_slot),
      // The uplink units follow the slot vectors, so nothing is issued here.
      .issue_ready_i(1'b0),
      .done_valid_i (1'b0),
      .done_slot_i  ('0),
      .cmpl_idx_i   ('0),
      .halted_i     (1'b0),
      /* verilator lint_off PINCONNECTEMPTY */
      .issue_valid_o(),
      .issue_slot_o (),
      .issue_idx_o  (),
      .issue_o      (),
      .done_ready_o (),
      .done_o       (),
      .cmpl_ready_o ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign busy_o = NUM_SLOTS'(busy);
  assign busy_count_o = (SLOT_W + 1)'(busy_count);

  // STREAM FLAGS
  // A flag names its job by ring index, so a late one of a job that has left its slot is dropped.

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      flag_hit[s] = ing_flags_valid_i && ing_flags_i.slot == SLOT_W'(s) && entries[s].busy &&
          entries[s].idx == ing_flags_i.idx;
    end
  end

  // ENTRIES
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_entry
    if (s < SLOTS) begin : g_slot
      wz_jobq_entry u_entry (
          .clk_i           (clk_i),
          .rst_ni          (rst_ni),
          .fetch_i         (fetch_i && fetch_slot_i == SLOT_IDX_W'(s)),
          .fetch_idx_i     (fetch_idx_i),
          .load_i          (load_i && fetch_slot_i == SLOT_IDX_W'(s)),
          .load_job_i      (load_job_i),
          .load_abort_i    (load_abort_i),
          .beat_i          (beat_valid_i && beat_slot_i == SLOT_IDX_W'(s)),
          .beat_idx_i      (beat_idx_i),
          .beat_data_i     (beat_data_i),
          .beat_last_i     (beat_last_i),
          .beat_err_i      (beat_err_i),
          .seg_i           (seg_valid_i && val_slot_i == SLOT_IDX_W'(s)),
          .seg_data_i      (seg_i),
          .val_write_i     (val_write_i && val_slot_i == SLOT_IDX_W'(s)),
          .val_status_i    (val_status_i),
          .val_crc_sel_i   (val_crc_sel_i),
          .flag_i          (flag_hit[s]),
          .flag_truncated_i(ing_flags_i.truncated),
          .flag_overrun_i  (ing_flags_i.overrun),
          .flag_timeout_i  (ing_flags_i.timeout),
          .abort_i         (abort_match[s] || late_abort_i[s]),
          .closing_i       (closing_slot[s]),
          .done_i          (done_slot[s]),
          .state_o         (state[s]),
          .job_o           (entries[s]),
          .takes_beats_o   (takes_beats_o[s])
      );
    end else begin : g_unused
      assign entries[s] = '0;
      assign takes_beats_o[s] = 1'b0;
    end
  end

  // SAME-PAGE COMPARE
  // The page compare is registered every cycle. At the validation write it
  // holds the previous cycle, which is the same job and the same pages for
  // every slot that is still validated. In deadline mode the compare is with
  // the offered staged job, which is chosen a cycle before its load.
  logic [SLOTS-1:0] same_page_q;
  logic [ADDR_W-1:12] new_page;

  assign new_page = deadline_i ? load_job_i.desc.harq_base[ADDR_W-1:12] : desc.harq_base[ADDR_W-1:12];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_page_q <= '0;
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        same_page_q[s] <= entries[s].desc.harq_base[ADDR_W-1:12] == new_page;
      end
    end
  end

  assign same_page_o = same_page_q;

  // SLOT VECTORS
  always_comb begin
    sw_abort_o = '0;
    sw_abort_o[SLOTS-1:0] = abort_match;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      tag_valid_o[s] = entries[s].busy && entries[s].ready && entries[s].status != ST_DESC_ERR;
      ready_o[s]    = entries[s].ready;
      accepted_o[s] = entries[s].accepted;
      abort_o[s]    = entries[s].abort;
      closing_o[s]  = entries[s].closing;
      lap_o[s]      = entries[s].idx[SLOT_IDX_W];
      tags_o[s]     = entries[s].desc.tag;
    end
  end

  // CONTEXT READ PORTS
  // verilator lint_off UNUSEDSIGNAL
  // Each consumer gets only its own fields of the table entry.
  function automatic wz_ing_ctx_t ing_fields(wz_job_t job);
    wz_ing_ctx_t ctx;
    ctx.idx       = job.idx;
    ctx.g         = job.desc.g_raw[G_W-1:0];
    ctx.c_init    = job.desc.c_init;
    ctx.descr_off = job.desc.descr_off;
    ctx.c         = job.seg.c;
    ctx.n_e0      = job.seg.n_e0;
    ctx.e0        = job.seg.e0;
    ctx.e1        = job.seg.e1;
    return ctx;
  endfunction

  function automatic wz_rr_ctx_t rr_fields(wz_job_t job);
    wz_rr_ctx_t ctx;
    ctx.bg2       = job.desc.bg2;
    ctx.qm        = job.desc.qm;
    ctx.zc        = job.seg.zc;
    ctx.kp        = job.seg.kp;
    ctx.k         = job.seg.k;
    ctx.f         = job.seg.f;
    ctx.ncb       = job.seg.ncb;
    ctx.e0        = job.seg.e0;
    ctx.e1        = job.seg.e1;
    ctx.n_e0      = job.seg.n_e0;
    ctx.row_start = job.seg.row_start;
    return ctx;
  endfunction

  function automatic wz_harq_ctx_t harq_fields(wz_job_t job);
    wz_harq_ctx_t ctx;
    ctx.page    = job.desc.harq_base[ADDR_W-1:12];
    ctx.harq_id = job.desc.harq_id;
    ctx.combine = job.desc.combine;
    ctx.bg2     = job.desc.bg2;
    ctx.zc      = job.seg.zc;
    ctx.ncb     = job.seg.ncb;
    ctx.kp      = job.seg.kp;
    return ctx;
  endfunction

  function automatic wz_eng_ctx_t eng_fields(wz_job_t job);
    wz_eng_ctx_t ctx;
    ctx.bg2        = job.desc.bg2;
    ctx.zc         = job.seg.zc;
    ctx.ils        = job.seg.ils;
    ctx.kp         = job.seg.kp;
    ctx.k          = job.seg.k;
    ctx.ncb        = job.seg.ncb;
    ctx.max_iter   = job.desc.max_iter;
    ctx.et_mode    = job.et_mode;
    ctx.offset     = job.offset;
    ctx.crc_en     = (job.desc.crc_type != CRC_TYPE_NONE);
    ctx.cb_crc_sel = job.cb_crc_sel;
    return ctx;
  endfunction

  function automatic wz_out_ctx_t out_fields(wz_job_t job);
    wz_out_ctx_t ctx;
    ctx.c        = job.seg.c;
    ctx.crc_none = (job.desc.crc_type == CRC_TYPE_NONE);
    ctx.kp       = job.seg.kp;
    ctx.l_cb     = job.seg.l_cb;
    ctx.zc       = job.seg.zc;
    ctx.b_bits   = job.seg.b_bits;
    ctx.out_addr = addr_t'(job.desc.out_addr);
    ctx.rpt_addr = addr_t'(job.desc.rpt_addr);
    return ctx;
  endfunction

  function automatic wz_cmpl_ctx_t cmpl_fields(wz_job_t job);
    wz_cmpl_ctx_t ctx;
    ctx.idx            = job.idx;
    ctx.status         = job.status;
    ctx.ing_truncated  = job.ing_truncated;
    ctx.ing_overrun    = job.ing_overrun;
    ctx.ing_timeout    = job.ing_timeout;
    ctx.c              = job.seg.c;
    ctx.tag            = job.desc.tag;
    ctx.cookie         = job.desc.cookie;
    ctx.cell_id        = '0;
    ctx.ring_idx       = job.idx;
    ctx.deadline_valid = job.desc.deadline_valid;
    ctx.deadline       = job.desc.deadline;
    return ctx;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The completion read also takes a stream flag written in the same cycle, so a record
  // formed in the next cycle holds a flag that arrived one cycle before it.
  wz_cmpl_ctx_t cmpl_ctx;

  always_comb begin
    cmpl_ctx = cmpl_fields(entries[cmpl_ctx_slot_i]);
    cmpl_ctx.ring_idx = slot_ring_idx_i[cmpl_ctx_slot_i];
    if (deadline_i) begin
      cmpl_ctx.cell_id = slot_cell_i[cmpl_ctx_slot_i];
    end
    if (flag_hit[cmpl_ctx_slot_i]) begin
      cmpl_ctx.ing_truncated = cmpl_ctx.ing_truncated || ing_flags_i.truncated;
      cmpl_ctx.ing_overrun   = cmpl_ctx.ing_overrun || ing_flags_i.overrun;
      cmpl_ctx.ing_timeout   = cmpl_ctx.ing_timeout || ing_flags_i.timeout;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ing_ctx_o  <= '0;
      pack_ctx_o <= '0;
      rr_ctx_o   <= '0;
      disp_ctx_o <= '0;
      harq_ctx_o <= '0;
      out_ctx_o  <= '0;
      cmpl_ctx_o <= '0;
    end else begin
      ing_ctx_o  <= ing_fields(entries[ing_ctx_slot_i]);
      pack_ctx_o <= ing_fields(entries[pack_ctx_slot_i]);
      rr_ctx_o   <= rr_fields(entries[rr_ctx_slot_i]);
      disp_ctx_o <= '{c: entries[disp_ctx_slot_i].seg.c};
      harq_ctx_o <= harq_fields(entries[harq_ctx_slot_i]);
      out_ctx_o  <= out_fields(entries[out_ctx_slot_i]);
      cmpl_ctx_o <= cmpl_ctx;
    end
  end

  for (genvar e = 0; e < CFG.engines; e++) begin : g_eng_ctx
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        eng_ctx_o[e] <= '0;
      end else begin
        eng_ctx_o[e] <= eng_fields(entries[eng_ctx_slot_i[e]]);
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator coverage_off
  // Coverage: pair compare that only feeds the assertion below
  logic tag_twice;

  always_comb begin
    tag_twice = 1'b0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      for (int unsigned t = s + 1; t < NUM_SLOTS; t++) begin
        if (entries[s].accepted && entries[t].accepted && entries[s].desc.tag == entries[t].desc.tag) begin
          tag_twice = 1'b1;
        end
      end
    end
  end
  // verilator coverage_on

  assert property (@(posedge clk_i) disable iff (!rst_ni) !tag_twice)
  else $error("wz_jobq_table: two accepted jobs with one tag");

  // SLOT MAPPING
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) entries[s].busy |->
                     entries[s].idx[SLOT_IDX_W-1:0] == SLOT_IDX_W'(s))
    else $error("wz_jobq_table: slot %0d holds job %0d of another slot", s, entries[s].idx);
  end
`endif

endmodule
