// One slot of the job table and the writes to it.
module wz_jobq_entry
  import wz_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample the reset synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                  fetch_i,     // the slot takes the job at fetch_idx_i
    input logic [RING_IDX_W-1:0] fetch_idx_i,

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

    output wz_job_t job_o,
    output logic    takes_beats_o
);

  wz_job_t entry_q;
  logic takes_beats_q;
  wz_desc_t beat_desc;

  // ENTRY WRITES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      takes_beats_q <= 1'b0;
    end else begin
      // fetch
      if (fetch_i) begin
        entry_q <= '0;
        entry_q.busy <= 1'b1;
        entry_q.idx <= fetch_idx_i;
        entry_q.status <= ST_OK;
        takes_beats_q <= 1'b0;
      end

      // descriptor beats
      if (beat_i) begin
        entry_q.desc <= beat_desc;
        if (beat_last_i && beat_err_i) begin
          entry_q.desc.tag <= '0;
        end
      end

      // segmentation result and validation
      if (seg_i) begin
        entry_q.seg <= seg_data_i;
      end
      if (val_write_i) begin
        entry_q.ready <= 1'b1;
        entry_q.accepted <= (val_status_i == ST_OK);
        entry_q.status <= val_status_i;
        entry_q.cb_crc_sel <= val_crc_sel_i;
        entry_q.offset <= entry_q.desc.offset_raw[OFFSET_W-1:0];
        entry_q.et_mode <= et_mode_e'(entry_q.desc.et_mode_raw);
        takes_beats_q <= (val_status_i != ST_DESC_ERR) && (val_status_i != ST_DUP_TAG);
      end

      // stream flags
      if (flag_i) begin
        entry_q.ing_truncated <= entry_q.ing_truncated || flag_truncated_i;
        entry_q.ing_overrun   <= entry_q.ing_overrun || flag_overrun_i;
        entry_q.ing_timeout   <= entry_q.ing_timeout || flag_timeout_i;
      end

      // abort and completion
      if (abort_i) begin
        entry_q.abort <= 1'b1;
      end
      if (closing_i) begin
        entry_q.closing <= 1'b1;
      end
      if (done_i) begin
        entry_q.busy <= 1'b0;
        entry_q.ready <= 1'b0;
        entry_q.accepted <= 1'b0;
        takes_beats_q <= 1'b0;
      end
    end
  end

  // Each beat rewrites the whole descriptor with its own fields replaced.
  always_comb begin
    logic [SYS_DATA_W-1:0] data;
    data = beat_data_i;
    beat_desc = entry_q.desc;
    unique case (beat_idx_i)
      2'd0: begin
        beat_desc.tag = data[15:0];
        beat_desc.crc_type = crc_type_e'(data[17:16]);
        beat_desc.crc_type_raw = data[17:16];
        beat_desc.bg2 = data[18];
        beat_desc.lbrm = data[19];
        beat_desc.combine = data[20];
        beat_desc.rv = data[22:21];
        beat_desc.qm = data[27:24];
        beat_desc.layers = data[30:28];
        beat_desc.descr_off = data[31];
        beat_desc.zc = data[32+:ZC_W];
        beat_desc.max_iter = data[48+:ITER_W];
        beat_desc.et_mode_raw = data[55:54];
        beat_desc.offset_raw = data[60:56];
        beat_desc.tbs_raw = data[95:64];
        beat_desc.g_raw = data[127:96];
      end
      2'd1: begin
        beat_desc.n_ref   = data[31:0];
        beat_desc.c_init  = data[62:32];
        beat_desc.harq_id = data[79:64];
      end
      2'd2: begin
        beat_desc.harq_base = data[63:0];
        beat_desc.out_addr  = data[127:64];
      end
      2'd3: begin
        beat_desc.rpt_addr = data[63:0];
        beat_desc.cookie   = data[127:64];
      end
    endcase
  end

  assign job_o = entry_q;
  assign takes_beats_o = takes_beats_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_q.ready |-> entry_q.busy)
  else $error("wz_jobq_entry: slot validated without a job");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   entry_q.accepted |-> entry_q.ready && entry_q.status == ST_OK)
  else $error("wz_jobq_entry: slot accepted without an OK validation");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_i |-> !entry_q.busy)
  else $error("wz_jobq_entry: job fetched into a busy slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (beat_i || seg_i || val_write_i) |-> entry_q.busy)
  else $error("wz_jobq_entry: descriptor, segmentation or validation write to a free slot");
`endif

endmodule
