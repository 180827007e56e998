// Descriptor decode and staging types of the uplink job queue.
package wz_jobq_pkg;

  import wz_pkg::*;

  localparam int unsigned STAGE_PER_CELL = 2;  // staged jobs of one cell

  // A staged job, fetched and validated, waiting for a table slot
  typedef struct packed {
    logic                  busy;
    logic                  stored;      // descriptor fully received
    logic                  desc_err;    // a beat of the descriptor failed
    logic                  ready;       // validated, the job may move
    logic                  late;        // its deadline passed while staged
    logic                  aborted;     // found by a software abort while staged
    logic [CELL_W-1:0]     cell_id;
    logic [RING_IDX_W-1:0] ring_idx;
    status_e               status;
    crc_sel_e              cb_crc_sel;
    logic [TIME_W-1:0]     key;         // deadline, or staging time plus the cell's slack
    wz_desc_t              desc;
    wz_seg_rsp_t           seg;
  } wz_stage_t;

  // UPLINK CHECKS
  // The uplink rules after the shared ones, in their order of precedence.
  // verilator lint_off UNUSEDSIGNAL
  // The rules read only some fields of the descriptor.
  function automatic status_e wz_uplink_status(wz_desc_t desc, logic dup_tag);
    status_e status;
    status = ST_OK;
    if ((desc.max_iter == '0) || (desc.max_iter > ITER_W'(MAX_ITER))) status = ST_BAD_ITER;
    else if ((desc.et_mode_raw == 2'd3) ||
             (desc.et_mode_raw == ET_CRC && desc.crc_type_raw == CRC_TYPE_NONE))
      status = ST_BAD_ET;
    else if (desc.offset_raw > 5'd15) status = ST_BAD_OFFSET;
    else if ((desc.harq_base[11:0] != '0) || (desc.out_addr[3:0] != '0) ||
             (desc.rpt_addr[3:0] != '0))
      status = ST_BAD_ALIGN;
    else if (dup_tag) status = ST_DUP_TAG;
    return status;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Code-block CRC of a job from its block count and its CRC type
  function automatic crc_sel_e wz_cb_crc(logic [CB_W+1:0] c, logic [1:0] crc_type_raw);
    if (c > (CB_W + 2)'('d1)) return CRC_SEL_24B;
    else if (crc_type_raw == CRC_TYPE_16) return CRC_SEL_16;
    else return CRC_SEL_24A;
  endfunction

  // One descriptor beat written over the fields it carries. The deadline word is
  // read only in deadline mode, so an in-order job has no deadline.
  function automatic wz_desc_t wz_desc_beat(wz_desc_t desc, logic [1:0] beat_idx,
                                            logic [SYS_DATA_W-1:0] data, logic last, logic err,
                                            logic with_deadline);
    wz_desc_t next;
    next = desc;
    unique case (beat_idx)
      2'd0: begin
        next.tag = data[15:0];
        next.crc_type = crc_type_e'(data[17:16]);
        next.crc_type_raw = data[17:16];
        next.bg2 = data[18];
        next.lbrm = data[19];
        next.combine = data[20];
        next.rv = data[22:21];
        next.qm = data[27:24];
        next.layers = data[30:28];
        next.descr_off = data[31];
        next.zc = data[32+:ZC_W];
        next.max_iter = data[48+:ITER_W];
        next.et_mode_raw = data[55:54];
        next.offset_raw = data[60:56];
        next.tbs_raw = data[95:64];
        next.g_raw = data[127:96];
      end
      2'd1: begin
        next.n_ref   = data[31:0];
        next.c_init  = data[62:32];
        next.harq_id = data[79:64];
        if (with_deadline) begin
          next.deadline_valid = data[95];
          next.deadline = data[127:96];
        end
      end
      2'd2: begin
        next.harq_base = data[63:0];
        next.out_addr  = data[127:64];
      end
      2'd3: begin
        next.rpt_addr = data[63:0];
        next.cookie   = data[127:64];
      end
    endcase
    if (last && err) begin
      next.tag = '0;
    end
    return next;
  endfunction

endpackage
