// Shared constants, configuration, bus structs and job types of the decode subsystem.
package wz_pkg;

  // BUS WIDTHS
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned SYS_DATA_W = 128;
  localparam int unsigned SYS_STRB_W = SYS_DATA_W / 8;
  localparam int unsigned HARQ_DATA_W = 256;
  localparam int unsigned HARQ_STRB_W = HARQ_DATA_W / 8;
  localparam int unsigned SYS_ID_W = 4;
  localparam int unsigned HARQ_ID_W = 4;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned TAG_W = 16;

  // LLR AND SOFT BUFFER GEOMETRY
  localparam int unsigned LLR_W = 8;
  localparam int unsigned BEAT_LLRS = 16;
  localparam int unsigned BEAT_W = BEAT_LLRS * LLR_W;
  localparam int unsigned MAX_LANES = 384;
  localparam int unsigned ZC_W = 9;
  localparam int unsigned BANK_LANES = 32;
  localparam int unsigned BANK_W = BANK_LANES * LLR_W;  // one HARQ beat
  localparam int unsigned MAX_BANKS = MAX_LANES / BANK_LANES;
  localparam int unsigned BANK_IDX_W = 4;
  localparam int unsigned CW_COLS = 68;  // codeword columns of BG1
  localparam int unsigned SB_COLS = 66;  // circular-buffer columns, codeword 2 to 67
  localparam int unsigned COL_W = 7;
  localparam int unsigned SB_RD_LAT = 2;  // soft-buffer read request to data
  localparam int unsigned BUF_IDX_W = 2;  // global soft-buffer index, engine * 2 + half
  localparam int unsigned CRC_LAT = 2;  // wz_crc word to remainder

  // CODE LIMITS
  localparam int unsigned BG1_SYS_COLS = 22;
  localparam int unsigned BG2_SYS_COLS = 10;
  localparam int unsigned BG1_ROWS = 46;
  localparam int unsigned BG2_ROWS = 42;
  localparam int unsigned MAX_ROWS = 46;
  localparam int unsigned ROW_W = 6;
  localparam int unsigned MAX_DEGREE = 19;  // largest row degree of BG1
  localparam int unsigned EDGE_W = 5;
  localparam int unsigned POST_W = 10;
  localparam int unsigned MSG_MAG_W = 6;
  localparam int unsigned Q_W = 11;
  localparam int unsigned MAX_ITER = 32;
  localparam int unsigned ITER_W = 6;
  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned MAX_CB = 152;
  localparam int unsigned CB_W = 8;
  localparam int unsigned KCB_BG1 = 8448;
  localparam int unsigned KCB_BG2 = 3840;
  localparam int unsigned KP_W = 14;  // K' up to 8448
  localparam int unsigned K_W = 14;  // K up to 8448
  localparam int unsigned NCB_W = 15;  // N up to 25344
  localparam int unsigned TBS_W = 21;  // TBS up to 1,277,992
  localparam int unsigned TBS_MAX = 1277992;
  localparam int unsigned G_W = 24;
  localparam int unsigned E_W = 24;
  localparam int unsigned QM_W = 4;
  localparam int unsigned LAYERS_W = 3;
  localparam int unsigned ROW_STREAMS = 8;  // one per interleaver row, Qm up to 8

  // JOB BOOKKEEPING
  localparam int unsigned NUM_SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned ROB_ENTRIES = 8;  // fixed, the reorder entries are not a configuration
  localparam int unsigned ROB_W = 3;
  localparam int unsigned RING_IDX_W = 16;
  localparam int unsigned RING_LOG2_MAX = 12;
  localparam int unsigned HARQ_STRIDE = 36864;
  localparam int unsigned HARQ_LINE_BYTES = 512;
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned CMPL_BYTES = 32;
  localparam int unsigned REPORT_BYTES = 16;
  localparam int unsigned SAT_CNT_W = 24;
  localparam int unsigned MAG_SUM_W = 32;
  localparam int unsigned TIMEOUT_W = 24;
  localparam int unsigned DTX_THR_W = 7;

  // DEADLINE SCHEDULING ACROSS CELLS
  localparam int unsigned MAX_CELLS = 4;
  localparam int unsigned CELL_W = 2;
  localparam int unsigned TIME_W = 32;  // TIME and descriptor deadlines, compared by signed differences
  localparam int unsigned TIME_DIV_W = 16;
  localparam int unsigned SLACK_W = 30;  // default slack of a cell, in ticks
  localparam int unsigned SLACK_RESET = 192000;  // one 0.5 ms slot at 384 MHz with TIME_DIV 0
  localparam int unsigned DEADLINE_WINDOW_LOG2 = 30;  // a deadline at most 2^30 ticks after TIME

  // CONFIGURATION
  typedef struct packed {
    int unsigned lanes;
    int unsigned engines;
    int unsigned job_slots;
    int unsigned max_cb;
    int unsigned tag_w;
    int unsigned sys_id_w;
    int unsigned harq_id_w;
    int unsigned harq_stride;
    int unsigned uci_slots;
    int unsigned pol_list;  // paths of the UCI list decoder
    int unsigned cells;  // uplink cells served in deadline mode, 1 to MAX_CELLS
  } wz_cfg_t;

  localparam wz_cfg_t WZ_CFG_DEFAULT = '{
      lanes: MAX_LANES,
      engines: 2,
      job_slots: NUM_SLOTS,
      max_cb: MAX_CB,
      tag_w: TAG_W,
      sys_id_w: SYS_ID_W,
      harq_id_w: HARQ_ID_W,
      harq_stride: HARQ_STRIDE,
      uci_slots: 4,
      pol_list: 8,
      cells: MAX_CELLS
  };

  // AXI4 CHANNELS
  typedef logic [ADDR_W-1:0] addr_t;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct packed {
    logic [SYS_ID_W-1:0] id;
    addr_t               addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic                lock;
    logic [3:0]          cache;
    logic [2:0]          prot;
    logic [3:0]          qos;
  } sys_ax_t;

  typedef struct packed {
    logic [SYS_DATA_W-1:0] data;
    logic [SYS_STRB_W-1:0] strb;
    logic                  last;
  } sys_w_t;

  typedef struct packed {
    logic [SYS_ID_W-1:0] id;
    logic [1:0]          resp;
  } sys_b_t;

  typedef struct packed {
    logic [SYS_ID_W-1:0]   id;
    logic [SYS_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } sys_r_t;

  typedef struct packed {
    sys_ax_t aw;
    logic    aw_valid;
    sys_w_t  w;
    logic    w_valid;
    logic    b_ready;
    sys_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_sys_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    sys_b_t b;
    logic   b_valid;
    logic   ar_ready;
    sys_r_t r;
    logic   r_valid;
  } axi_sys_rsp_t;

  typedef struct packed {
    logic [HARQ_ID_W-1:0] id;
    addr_t                addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
  } harq_ax_t;

  typedef struct packed {
    logic [HARQ_DATA_W-1:0] data;
    logic [HARQ_STRB_W-1:0] strb;
    logic                   last;
  } harq_w_t;

  typedef struct packed {
    logic [HARQ_ID_W-1:0] id;
    logic [1:0]           resp;
  } harq_b_t;

  typedef struct packed {
    logic [HARQ_ID_W-1:0]   id;
    logic [HARQ_DATA_W-1:0] data;
    logic [1:0]             resp;
    logic                   last;
  } harq_r_t;

  typedef struct packed {
    harq_ax_t aw;
    logic     aw_valid;
    harq_w_t  w;
    logic     w_valid;
    logic     b_ready;
    harq_ax_t ar;
    logic     ar_valid;
    logic     r_ready;
  } axi_harq_req_t;

  typedef struct packed {
    logic    aw_ready;
    logic    w_ready;
    harq_b_t b;
    logic    b_valid;
    logic    ar_ready;
    harq_r_t r;
    logic    r_valid;
  } axi_harq_rsp_t;

  // AXI4-STREAM AND APB4
  typedef struct packed {
    logic [BEAT_W-1:0] tdata;
    logic [TAG_W-1:0]  tuser;
    logic              tlast;
    logic              tvalid;
  } llr_req_t;

  typedef struct packed {logic tready;} llr_rsp_t;

  typedef struct packed {
    logic [APB_ADDR_W-1:0] paddr;
    logic [2:0]            pprot;
    logic                  psel;
    logic                  penable;
    logic                  pwrite;
    logic [APB_DATA_W-1:0] pwdata;
    logic [3:0]            pstrb;
  } apb_req_t;

  typedef struct packed {
    logic                  pready;
    logic [APB_DATA_W-1:0] prdata;
    logic                  pslverr;
  } apb_rsp_t;

  // DESCRIPTOR CODES
  typedef enum logic [1:0] {
    CRC_TYPE_24A  = 2'd0,
    CRC_TYPE_16   = 2'd1,
    CRC_TYPE_NONE = 2'd2
  } crc_type_e;

  typedef enum logic [1:0] {
    ET_OFF      = 2'd0,
    ET_SYNDROME = 2'd1,
    ET_CRC      = 2'd2
  } et_mode_e;

  typedef enum logic [1:0] {
    CRC_SEL_24A = 2'd0,
    CRC_SEL_24B = 2'd1,
    CRC_SEL_16  = 2'd2
  } crc_sel_e;

  // JOB STATUS, in precedence order within each group
  typedef enum logic [7:0] {
    ST_OK            = 8'h00,
    ST_DESC_ERR      = 8'h01,
    ST_BAD_BG        = 8'h10,
    ST_BAD_CRC_TYPE  = 8'h11,
    ST_BAD_TBS       = 8'h12,
    ST_BAD_ZC        = 8'h13,
    ST_BAD_SEG_ALIGN = 8'h14,
    ST_TOO_MANY_CB   = 8'h15,
    ST_BAD_QM        = 8'h16,
    ST_BAD_LAYERS    = 8'h17,
    ST_BAD_RV        = 8'h18,
    ST_BAD_G         = 8'h19,
    ST_BAD_NCB       = 8'h1A,
    ST_BAD_ITER      = 8'h1B,
    ST_BAD_ET        = 8'h1C,
    ST_BAD_OFFSET    = 8'h1D,
    ST_BAD_ALIGN     = 8'h1E,
    ST_DUP_TAG       = 8'h1F,
    ST_ABORTED       = 8'h20,
    ST_OUTPUT_ERR    = 8'h21,
    ST_DECODE_FAIL   = 8'h22,
    ST_PAYLOAD_ERR   = 8'h23,
    ST_BAD_CELL      = 8'h40,  // deadline mode: tag bits [15:14] differ from the cell
    ST_BAD_DEADLINE  = 8'h41,  // deadline more than 2^30 ticks after TIME
    ST_DEADLINE      = 8'h42   // a block was not decoded because the deadline passed
  } status_e;

  // Job flags, completion record word 1
  localparam int unsigned JF_TRUNCATED = 0;
  localparam int unsigned JF_OVERRUN = 1;
  localparam int unsigned JF_TIMEOUT = 2;
  localparam int unsigned JF_DTX = 3;
  localparam int unsigned JF_PRIOR_ABSENT = 4;
  localparam int unsigned JF_HARQ_INTEGRITY = 5;
  localparam int unsigned JF_HARQ_WR_ERR = 6;
  localparam int unsigned JF_NO_DATA = 7;
  localparam int unsigned JF_TB_CRC_OK = 8;
  localparam int unsigned JF_ABORT_SEEN = 9;
  localparam int unsigned JF_LATE = 10;  // TIME had reached the deadline when the completion write was issued
  localparam int unsigned JOB_FLAGS_W = 16;

  // Block flags, report word 0
  localparam int unsigned BF_DTX = 0;
  localparam int unsigned BF_ABORTED = 1;
  localparam int unsigned BF_PRIOR_ABSENT = 2;
  localparam int unsigned BF_HARQ_INTEGRITY = 3;
  localparam int unsigned BF_HARQ_WR_ERR = 4;
  localparam int unsigned BF_NO_DATA = 5;
  localparam int unsigned BF_TRUNCATED = 6;
  localparam int unsigned BF_NOT_DECODED = 7;
  localparam int unsigned BLK_FLAGS_W = 8;

  // DESCRIPTOR, as decoded from the 64-byte ring entry
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    crc_type_e          crc_type;
    logic [1:0]         crc_type_raw;
    logic               bg2;  // 0 BG1, 1 BG2
    logic               lbrm;
    logic               combine;
    logic [1:0]         rv;
    logic [QM_W-1:0]    qm;
    logic [LAYERS_W-1:0] layers;
    logic               descr_off;  // LLRs arrive descrambled
    logic [ZC_W-1:0]    zc;
    logic [ITER_W-1:0]  max_iter;
    logic [1:0]         et_mode_raw;
    logic [4:0]         offset_raw;
    logic [31:0]        tbs_raw;
    logic [31:0]        g_raw;
    logic [31:0]        n_ref;
    logic [30:0]        c_init;
    logic [15:0]        harq_id;
    logic [63:0]        harq_base;
    logic [63:0]        out_addr;
    logic [63:0]        rpt_addr;
    logic [63:0]        cookie;
    logic               deadline_valid;  // 0x18 bit 31
    logic [TIME_W-1:0]  deadline;  // 0x1C, in ticks of TIME
  } wz_desc_t;

  // SEGMENTATION REQUEST AND RESPONSE
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic                bg2;
    crc_type_e           crc_type;
    logic [TBS_W-1:0]    tbs;
    logic [G_W-1:0]      g;
    logic [QM_W-1:0]     qm;
    logic [LAYERS_W-1:0] layers;
    logic [1:0]          rv;
    logic                lbrm;
    logic [31:0]         n_ref;
  } wz_seg_req_t;

  typedef struct packed {
    logic [COL_W-1:0] col;  // codeword column, 2 to 67
    logic [ZC_W-1:0]  lane;
  } wz_cb_pos_t;

  typedef struct packed {
    logic [SLOT_W-1:0]    slot;
    logic                 seg_ok;  // C, K' and Zc were derivable
    logic [CB_W+2-1:0]    c;  // wide enough to report C above 152
    logic [TBS_W+5-1:0]   b_bits;  // B, TB plus its CRC
    logic [KP_W-1:0]      kp;
    logic [K_W-1:0]       k;
    logic [4:0]           kb;
    logic [ZC_W-1:0]      zc;
    logic [2:0]           ils;
    logic [KP_W-1:0]      f;
    logic [4:0]           l_cb;  // 24 when C > 1, else 0
    logic [NCB_W-1:0]     n;
    logic [NCB_W-1:0]     ncb;
    logic [NCB_W-1:0]     k0;
    logic [E_W-1:0]       e0;  // floor value
    logic [E_W-1:0]       e1;  // ceiling value
    logic [CB_W-1:0]      n_e0;  // blocks 0 to n_e0 - 1 use e0
    logic                 seg_align_ok;  // (TBS + 24) divisible by 8C
    wz_cb_pos_t           fill_pos;  // first filler position
    wz_cb_pos_t [1:0][ROW_STREAMS-1:0] row_start;  // per E value and row
  } wz_seg_rsp_t;

  // VALIDATION RULES SHARED BY THE UPLINK AND DOWNLINK QUEUES
  localparam logic [31:0] TBS_16_MAX = 32'd3824;
  localparam logic [31:0] G_MAX = 32'd16_777_215;

  // One flag per segmentation rule, highest precedence first
  typedef struct packed {
    logic crc_type;
    logic tbs;
    logic zc;
    logic seg_align;
    logic too_many_cb;
    logic qm;
    logic layers;
    logic g_range;
    logic ncb;
  } wz_seg_bad_t;

  // verilator lint_off UNUSEDSIGNAL
  // The rules read only some fields of the descriptor and the response.
  function automatic wz_seg_bad_t wz_seg_checks(input wz_desc_t desc, input wz_seg_rsp_t seg,
                                                input int unsigned lanes,
                                                input int unsigned max_cb);
    wz_seg_bad_t bad;
    logic [31:0] kcb;
    kcb = desc.bg2 ? KCB_BG2 : KCB_BG1;
    bad.crc_type = (desc.crc_type_raw == 2'd3) ||
        (desc.crc_type_raw == CRC_TYPE_24A && desc.tbs_raw <= TBS_16_MAX) ||
        (desc.crc_type_raw == CRC_TYPE_16 && desc.tbs_raw > TBS_16_MAX);
    bad.tbs = (desc.tbs_raw == '0) || (desc.tbs_raw[2:0] != '0) || (desc.tbs_raw > TBS_MAX) ||
        (desc.crc_type_raw == CRC_TYPE_NONE && desc.tbs_raw > kcb);
    bad.zc = !seg.seg_ok || (desc.zc != seg.zc) || (32'(seg.zc) > lanes);
    bad.seg_align = !seg.seg_align_ok;
    bad.too_many_cb = (32'(seg.c) > max_cb);
    bad.qm = !(desc.qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8});
    bad.layers = (desc.layers == '0) || (desc.layers > 3'd4);
    bad.g_range = (desc.g_raw == '0) || (desc.g_raw > G_MAX) || (seg.e0 == '0);
    bad.ncb = desc.lbrm && (seg.ncb < NCB_W'(seg.k));
    return bad;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // JOB TABLE ENTRY
  typedef struct packed {
    logic                  busy;  // slot holds a job
    logic                  ready;  // fetched, segmented and validated
    logic                  accepted;  // ready and status is OK
    logic [RING_IDX_W-1:0] idx;  // descriptor ring index, also the job sequence number
    status_e               status;
    logic                  abort;
    logic                  closing;  // completion write started, aborts are ignored
    logic                  ing_truncated;  // job flags reported by ingress
    logic                  ing_overrun;
    logic                  ing_timeout;
    wz_desc_t              desc;
    wz_seg_rsp_t           seg;
    crc_sel_e              cb_crc_sel;  // CRC used on each code block
    logic [OFFSET_W-1:0]   offset;
    et_mode_e              et_mode;
  } wz_job_t;

  // JOB CONTEXT PORTS
  // Per-slot state that changes while a job is in the table. A slot holds
  // job idx with idx mod NUM_SLOTS equal to the slot, and lap is bit SLOT_W
  // of idx, which tells a job from the one NUM_SLOTS before it.
  typedef struct packed {
    logic [NUM_SLOTS-1:0] busy;
    logic [NUM_SLOTS-1:0] ready;  // validated
    logic [NUM_SLOTS-1:0] accepted;  // validated with status OK
    logic [NUM_SLOTS-1:0] abort;
    logic [NUM_SLOTS-1:0] closing;  // completion write started
    logic [NUM_SLOTS-1:0] lap;
    logic [NUM_SLOTS-1:0] takes_beats;  // validated, status neither DESC_ERR nor DUP_TAG
    logic [NUM_SLOTS-1:0] harq_wait;  // an older job on the same HARQ base is in flight
    logic [RING_IDX_W-1:0] head;  // sequence of the next job to take a slot, every job before it has one
    // Deadline scheduling. In in-order mode requested, late and dl_abort are zero and cell is 0.
    logic                  deadline_mode;  // MODE.DEADLINE
    logic [NUM_SLOTS-1:0]  requested;  // a request was issued on m_llr_req, the job takes a stream
    logic [NUM_SLOTS-1:0]  cancelled;  // a cancel was issued, beats are discarded up to TLAST
    logic [NUM_SLOTS-1:0]  dl_abort;  // abort raised by the deadline, not by software
    logic [NUM_SLOTS-1:0][CELL_W-1:0] cell_id;
  } wz_slot_state_t;

  typedef logic [NUM_SLOTS-1:0][TAG_W-1:0] wz_slot_tags_t;

  // Each consumer drives a slot and gets its own fields one cycle later.
  typedef struct packed {
    logic [RING_IDX_W-1:0] idx;
    logic [G_W-1:0]        g;
    logic [30:0]           c_init;
    logic                  descr_off;
    logic [CB_W+2-1:0]     c;
    logic [CB_W-1:0]       n_e0;
    logic [E_W-1:0]        e0;
    logic [E_W-1:0]        e1;
  } wz_ing_ctx_t;

  typedef struct packed {
    logic                              bg2;
    logic [QM_W-1:0]                   qm;
    logic [ZC_W-1:0]                   zc;
    logic [KP_W-1:0]                   kp;
    logic [K_W-1:0]                    k;
    logic [KP_W-1:0]                   f;
    logic [NCB_W-1:0]                  ncb;
    logic [E_W-1:0]                    e0;
    logic [E_W-1:0]                    e1;
    logic [CB_W-1:0]                   n_e0;
    wz_cb_pos_t [1:0][ROW_STREAMS-1:0] row_start;
  } wz_rr_ctx_t;

  typedef struct packed {logic [CB_W+2-1:0] c;} wz_disp_ctx_t;

  typedef struct packed {
    logic [ADDR_W-13:0] page;  // HARQ base, 4 KB aligned
    logic [15:0]        harq_id;
    logic               combine;
    logic               bg2;
    logic [ZC_W-1:0]    zc;
    logic [NCB_W-1:0]   ncb;
    logic [KP_W-1:0]    kp;
  } wz_harq_ctx_t;

  typedef struct packed {
    logic              bg2;
    logic [ZC_W-1:0]   zc;
    logic [2:0]        ils;
    logic [KP_W-1:0]   kp;
    logic [K_W-1:0]    k;
    logic [NCB_W-1:0]  ncb;
    logic [ITER_W-1:0] max_iter;
    et_mode_e          et_mode;
    logic [OFFSET_W-1:0] offset;
    logic              crc_en;  // CRC type is not none
    crc_sel_e          cb_crc_sel;
  } wz_eng_ctx_t;

  typedef struct packed {
    logic [CB_W+2-1:0]  c;
    logic               crc_none;
    logic [KP_W-1:0]    kp;
    logic [4:0]         l_cb;
    logic [ZC_W-1:0]    zc;
    logic [TBS_W+5-1:0] b_bits;
    addr_t              out_addr;
    addr_t              rpt_addr;
  } wz_out_ctx_t;

  typedef struct packed {
    logic [RING_IDX_W-1:0] idx;  // job sequence
    status_e               status;
    logic                  ing_truncated;
    logic                  ing_overrun;
    logic                  ing_timeout;
    logic [CB_W+2-1:0]     c;
    logic [TAG_W-1:0]      tag;
    logic [63:0]           cookie;
    logic [CELL_W-1:0]     cell_id;
    logic [RING_IDX_W-1:0] ring_idx;  // index in the cell's rings, the completion's position
    logic                  deadline_valid;
    logic [TIME_W-1:0]     deadline;
  } wz_cmpl_ctx_t;

  // BLOCK TAG AND BLOCK STATE
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [RING_IDX_W-1:0] idx;
    logic [CB_W-1:0]       blk;
    logic                  last;  // last block of its job
  } wz_blk_tag_t;

  typedef struct packed {
    wz_blk_tag_t           tag;
    logic [E_W-1:0]        e;
    logic [BLK_FLAGS_W-1:0] flags;  // BF_DTX, BF_ABORTED, BF_TRUNCATED set by ingress
    logic [SAT_CNT_W-1:0]  sat_cnt;
    logic [MAG_SUM_W-1:0]  mag_sum;
  } wz_blk_info_t;

  // INGRESS TO RATE RECOVERY
  typedef struct packed {
    wz_blk_tag_t             tag;
    logic [BEAT_W-1:0]       data;  // lane 0 first in time
    logic [4:0]              count;  // valid lanes, 0 for an empty block marker
    logic                    first;  // first beat of the block
    logic                    last;  // last beat of the block, info is valid
    wz_blk_info_t            info;
  } wz_beat_t;

  // SOFT BUFFER ACCESS
  typedef struct packed {
    logic [BANK_IDX_W-1:0] bank;
    logic [COL_W-1:0]      col;  // circular-buffer column, codeword column minus 2
  } wz_sb_addr_t;

  typedef struct packed {
    logic [BUF_IDX_W-1:0] buf_idx;
    wz_sb_addr_t          addr;
  } wz_sb_gaddr_t;

  // Block handed from dispatch to rate recovery, HARQ and an engine
  typedef struct packed {
    wz_blk_tag_t          tag;
    logic [ROB_W-1:0]     rob;
    logic [BUF_IDX_W-1:0] buf_idx;
  } wz_blk_alloc_t;

  typedef struct packed {
    wz_blk_alloc_t       alloc;
    wz_blk_info_t        info;
    logic [SB_COLS-1:0]  touched;  // columns written by rate recovery
    logic [SB_COLS-1:0]  has_data;  // columns with any valid bank word
  } wz_blk_ready_t;

  // HARQ outcome per block
  typedef struct packed {
    logic                   prior_absent;
    logic                   integrity;
    logic                   wr_err;
  } wz_harq_flags_t;

  typedef struct packed {
    logic [ROB_W-1:0]       rob;
    wz_harq_flags_t         flags;
  } wz_harq_done_t;

  // Prefill finished, clear asks dispatch to invalidate the whole buffer
  typedef struct packed {
    logic [BUF_IDX_W-1:0] buf_idx;
    logic                 clear;
  } wz_pf_done_t;

  // ENGINE RESULTS
  typedef struct packed {
    logic [ROB_W-1:0] rob;
    logic [4:0]       col;  // systematic column 0 to 21
    logic [MAX_LANES-1:0] bits;  // natural lane order, lane 0 in bit 0
  } wz_hd_word_t;

  typedef struct packed {
    logic [ROB_W-1:0]  rob;
    wz_blk_info_t      info;
    logic [ITER_W-1:0] iterations;
    logic              syn_ok;
    logic              crc_ok;
    logic              decoded;  // hard bits were written to the reorder entry
    logic              no_data;
  } wz_eng_result_t;

  // REGISTER OUTPUTS SEEN BY UNITS
  typedef struct packed {
    logic [DTX_THR_W-1:0]  dtx_thresh;
    logic [TIMEOUT_W-1:0]  timeout;
    addr_t [MAX_CELLS-1:0] cmpl_base;  // per cell, cell 0 is the in-order ring
    logic [MAX_CELLS-1:0][RING_IDX_W-1:0] ring_mask;
    logic                  rings_running;  // not halted, completions may be written
    logic                  deadline_mode;
    logic [TIME_W-1:0]     time_now;  // TIME, for the late flag
  } wz_regs_t;

  // EVENTS COUNTED BY THE REGISTER BLOCK
  typedef struct packed {
    logic stray_beat;
    logic harq_err;
    logic out_err;
    logic blk_fail;
  } wz_events_t;

  // Job flags set by ingress while the job streams
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [RING_IDX_W-1:0] idx;  // a flag for a job that has left its slot is dropped
    logic                  truncated;
    logic                  overrun;
    logic                  timeout;
  } wz_ing_flags_t;

  // Stream progress of a requested job, from wz_ingress to wz_jobq in deadline mode
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              first;  // first beat of the job's stream accepted
    logic              last;  // the job's stream ended (its TLAST accepted)
  } wz_ing_stream_t;

  // Completion written, reported to the register block
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              ok;  // write response was OKAY
    logic              miss;  // status DEADLINE or flag LATE, counted in the cell's CNT_MISS
  } wz_cmpl_done_t;

  // LLR REQUEST PORT, m_llr_req: AXI4-Stream master, deadline mode only
  typedef struct packed {
    logic [TAG_W-1:0]  tdata;  // tag of the job
    logic [CELL_W-1:0] tdest;  // its cell
    logic              tuser;  // 1 cancel, 0 request
    logic              tvalid;
  } llr_cmd_req_t;

  typedef struct packed {logic tready;} llr_cmd_rsp_t;

  // DOWNLINK ENCODE PATH
  localparam int unsigned DL_SLOTS = 4;
  localparam int unsigned DL_SLOT_W = 2;
  localparam int unsigned CW_BUFS = 2;  // codeword buffers between the encoder and wz_rm
  localparam int unsigned CW_RD_LAT = 2;  // codeword buffer read request to data

  // System port IDs, one per requester, so R and B return by ID
  localparam logic [SYS_ID_W-1:0] SYS_ID_JOBQ = 4'd0;
  localparam logic [SYS_ID_W-1:0] SYS_ID_OUT = 4'd1;
  localparam logic [SYS_ID_W-1:0] SYS_ID_DLQ = 4'd2;
  localparam logic [SYS_ID_W-1:0] SYS_ID_ENC_SRC = 4'd3;
  localparam logic [SYS_ID_W-1:0] SYS_ID_RM = 4'd4;
  localparam int unsigned SYS_REQUESTERS = 8;  // three more for the UCI path, IDs in wz_uci_pkg

  // Per-slot state of the downlink job table
  typedef struct packed {
    logic [DL_SLOTS-1:0] busy;
    logic [DL_SLOTS-1:0] ready;  // validated
    logic [DL_SLOTS-1:0] accepted;
    logic [DL_SLOTS-1:0] abort;
    logic [DL_SLOTS-1:0] closing;  // completion write started
  } wz_dl_slot_state_t;

  // Accepted job handed from wz_dlq to wz_enc_src, in ring order
  typedef struct packed {
    logic [DL_SLOT_W-1:0]  slot;
    logic [RING_IDX_W-1:0] idx;
  } wz_dl_job_tag_t;

  typedef struct packed {
    logic [DL_SLOT_W-1:0] slot;
    logic [CB_W-1:0]      blk;
    logic                 last;  // last block of its job
  } wz_dl_blk_tag_t;

  // Why a job ended before its last block
  typedef enum logic [1:0] {
    DL_END_NONE    = 2'd0,
    DL_END_PAYLOAD = 2'd1,
    DL_END_ABORT   = 2'd2
  } dl_end_e;

  // Context read ports of wz_dlq, one cycle from slot to context
  typedef struct packed {
    addr_t             payload_addr;
    logic [TBS_W-1:0]  tbs;
    crc_type_e         crc_type;
    logic              bg2;
    logic [ZC_W-1:0]   zc;
    logic [CB_W+2-1:0] c;
    logic [KP_W-1:0]   kp;
    logic [K_W-1:0]    k;
    logic [4:0]        l_cb;  // 24 when C > 1, else 0
  } wz_dl_src_ctx_t;

  typedef struct packed {
    logic             bg2;
    logic [ZC_W-1:0]  zc;
    logic [2:0]       ils;
    logic [KP_W-1:0]  kp;
    logic [K_W-1:0]   k;
    logic [NCB_W-1:0] ncb;
    logic [NCB_W-1:0] k0;
    logic [E_W-1:0]   e0;
    logic [E_W-1:0]   e1;
    logic [CB_W-1:0]  n_e0;
  } wz_dl_enc_ctx_t;

  typedef struct packed {
    logic                              bg2;
    logic [QM_W-1:0]                   qm;
    logic [ZC_W-1:0]                   zc;
    logic [KP_W-1:0]                   kp;
    logic [K_W-1:0]                    k;
    logic [NCB_W-1:0]                  ncb;
    logic [E_W-1:0]                    e0;
    logic [E_W-1:0]                    e1;
    logic [CB_W-1:0]                   n_e0;
    logic [G_W-1:0]                    g;
    addr_t                             out_addr;
    wz_cb_pos_t [1:0][ROW_STREAMS-1:0] row_start;
  } wz_dl_rm_ctx_t;

  // Systematic column from wz_enc_src to wz_enc. A column word carries the
  // bits of one codeword column (filler lanes zero). The last column of a
  // block carries ok, and a block with ok low is discarded by wz_enc. An end
  // marker carries no column and ends the job before block tag.blk.
  typedef struct packed {
    wz_dl_blk_tag_t       tag;
    logic                 end_marker;
    dl_end_e              cause;  // end markers only
    logic [4:0]           col;  // systematic column, 0 to kb - 1
    logic                 last_col;
    logic                 ok;  // every payload beat of the block returned OKAY
    logic [MAX_LANES-1:0] bits;  // lane 0 in bit 0
  } wz_dl_sys_t;

  // Encoded block (or end marker) from wz_enc to wz_rm
  typedef struct packed {
    wz_dl_blk_tag_t tag;
    logic           end_marker;
    dl_end_e        cause;
    logic           buf_idx;
  } wz_dl_cw_t;

  // Job finished in wz_rm after its last coded-bit write response
  typedef struct packed {
    logic [DL_SLOT_W-1:0] slot;
    logic [CB_W-1:0]      blocks;  // blocks whose coded bits were written
    dl_end_e              cause;
    logic                 out_err;  // a coded-bit write returned an error
  } wz_dl_done_t;

endpackage
