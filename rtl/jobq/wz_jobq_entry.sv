// One slot of the job table with its descriptor decode.
module wz_jobq_entry
  import wz_pkg::*;
  import wz_ring_pkg::*;
  import wz_jobq_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                  fetch_i,     // the slot takes the job at fetch_idx_i
    input logic [RING_IDX_W-1:0] fetch_idx_i,
    input logic                  load_i,      // the slot takes a staged job at fetch_idx_i
    // verilator lint_off UNUSEDSIGNAL
    // The staging state and the key stay behind in the staging.
    input wz_stage_t             load_job_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                  load_abort_i,

    input logic                  beat_i,       // descriptor beat for the slot
    input logic [           1:0] beat_idx_i,
    input logic [SYS_DATA_W-1:0] beat_data_i,
    input logic                  beat_last_i,
    input logic                  beat_err_i,

    input logic        seg_i,         // segmentation result for the slot
    input wz_seg_rsp_t seg_data_i,
    input logic        val_write_i,   // validation result for the slot
    input status_e     val_status_i,
    input crc_sel_e    val_crc_sel_i,

    input logic flag_i,            // stream flags for the job in the slot
    input logic flag_truncated_i,
    input logic flag_overrun_i,
    input logic flag_timeout_i,
    input logic abort_i,
    input logic closing_i,         // completion write started
    input logic done_i,            // completion with OKAY

    output wz_ring_state_t state_o,
    output wz_job_t        job_o,
    output logic           takes_beats_o
);

  typedef struct packed {
    wz_seg_rsp_t         seg;
    crc_sel_e            cb_crc_sel;   // CRC used on each code block
    logic [OFFSET_W-1:0] offset;
    et_mode_e            et_mode;
    logic                takes_beats;
  } info_t;

  typedef struct packed {
    logic truncated;
    logic overrun;
    logic timeout;
  } flags_t;

  wz_ring_state_t state;
  wz_desc_t desc;
  wz_desc_t beat_desc;
  info_t info;
  info_t info_data;
  flags_t flags;
  flags_t flags_next;

  // SLOT
  // The segmentation result arrives before the validation write, never in
  // the same cycle, so each write replaces only its own fields.
  always_comb begin
    info_data = info;
    if (load_i) begin
      info_data.seg = load_job_i.seg;
      info_data.cb_crc_sel = load_job_i.cb_crc_sel;
      info_data.offset = load_job_i.desc.offset_raw[OFFSET_W-1:0];
      info_data.et_mode = et_mode_e'(load_job_i.desc.et_mode_raw);
      info_data.takes_beats = (load_job_i.status != ST_DESC_ERR) &&
          (load_job_i.status != ST_DUP_TAG);
    end else if (seg_i) begin
      info_data.seg = seg_data_i;
    end else begin
      info_data.cb_crc_sel = val_crc_sel_i;
      info_data.offset = desc.offset_raw[OFFSET_W-1:0];
      info_data.et_mode = et_mode_e'(desc.et_mode_raw);
      info_data.takes_beats = (val_status_i != ST_DESC_ERR) && (val_status_i != ST_DUP_TAG);
    end
  end

  // Stream flags are ORed into the entry.
  always_comb begin
    flags_next.truncated = flags.truncated || flag_truncated_i;
    flags_next.overrun   = flags.overrun || flag_overrun_i;
    flags_next.timeout   = flags.timeout || flag_timeout_i;
  end

  wz_ring_slot #(
      .desc_t    (wz_desc_t),
      .info_t    (info_t),
      .res_t     (flags_t),
      .ISSUE     (1'b0),
      .KEEP_FLAGS(1'b1)
  ) u_slot (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fetch_i     (fetch_i || load_i),
      .fetch_idx_i (fetch_idx_i),
      .beat_i      (beat_i || load_i),
      .beat_desc_i (load_i ? load_job_i.desc : beat_desc),
      .info_i      (seg_i || val_write_i || load_i),
      .info_data_i (info_data),
      .val_write_i (val_write_i || load_i),
      .val_status_i(load_i ? load_job_i.status : val_status_i),
      .issue_i     (1'b0),
      .res_i       (flag_i),
      .res_data_i  (flags_next),
      .abort_i     (abort_i || (load_i && load_abort_i)),
      .close_i     (closing_i),
      .free_i      (done_i),
      .state_o     (state),
      .desc_o      (desc),
      .info_o      (info),
      .res_o       (flags)
  );

  // Each beat rewrites the whole descriptor with its own fields replaced.
  assign beat_desc = wz_desc_beat(desc, beat_idx_i, beat_data_i, beat_last_i, beat_err_i, 1'b0);

  // ENTRY
  always_comb begin
    job_o = '0;
    job_o.busy = state.busy;
    job_o.ready = state.ready;
    job_o.accepted = state.accepted;
    job_o.idx = state.idx;
    job_o.status = status_e'(state.status);
    job_o.abort = state.aborted;
    job_o.closing = state.closing;
    job_o.ing_truncated = flags.truncated;
    job_o.ing_overrun = flags.overrun;
    job_o.ing_timeout = flags.timeout;
    job_o.desc = desc;
    job_o.seg = info.seg;
    job_o.cb_crc_sel = info.cb_crc_sel;
    job_o.offset = info.offset;
    job_o.et_mode = info.et_mode;
  end

  assign state_o = state;
  assign takes_beats_o = state.ready && info.takes_beats;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(seg_i && val_write_i))
  else $error("wz_jobq_entry: segmentation result in the cycle of the validation write");
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |->
                   !fetch_i && !beat_i && !seg_i && !val_write_i && !state.busy)
  else $error("wz_jobq_entry: staged job loaded beside a fetch or into a busy slot");
`endif

endmodule
