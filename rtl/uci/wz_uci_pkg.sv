// Constants and inter-unit types of the polar UCI decode path.
package wz_uci_pkg;

  import wz_pkg::*;

  // JOB BOOKKEEPING
  localparam int unsigned UCI_SLOTS = 4;
  localparam int unsigned UCI_SLOT_W = 2;
  localparam int unsigned UCI_MAX_SEG = 2;

  // System port IDs of the UCI requesters, after the five of wz_pkg
  localparam logic [SYS_ID_W-1:0] SYS_ID_UCQ = 4'd5;
  localparam logic [SYS_ID_W-1:0] SYS_ID_POL_SRC = 4'd6;
  localparam logic [SYS_ID_W-1:0] SYS_ID_POL_OUT = 4'd7;

  // CODE LIMITS
  localparam int unsigned UCI_A_MIN = 12;  // smaller payloads use the small block codes
  localparam int unsigned UCI_A_MAX = 1706;
  localparam int unsigned UCI_A_W = 11;
  localparam int unsigned UCI_E_MAX = 8192;  // E_r
  localparam int unsigned UCI_E_W = 14;
  localparam int unsigned UCI_EUCI_W = 32;  // descriptor field
  localparam int unsigned POL_N_MAX = 1024;
  localparam int unsigned POL_N_MIN = 32;
  localparam int unsigned POL_LOG_N_MAX = 10;
  localparam int unsigned POL_LOG_N_MIN = 5;
  localparam int unsigned POL_LOG_N_W = 4;
  localparam int unsigned POL_IDX_W = 10;  // bit index 0 to N - 1
  localparam int unsigned POL_K_W = 10;  // K with its CRC, at most 1,023
  localparam int unsigned POL_T_W = 8;  // triangle size, at most 128
  localparam int unsigned POL_NPC = 3;  // parity-check bits when A is 12 to 19
  localparam int unsigned POL_WM_LIMIT = 192;  // n_PC^wm is 1 when E_r - K + 3 exceeds it
  localparam int unsigned CRC6_LEN = 6;
  localparam int unsigned CRC11_LEN = 11;
  localparam int unsigned UCI_CRC11_A_MIN = 20;
  localparam int unsigned UCI_SEG_A_MIN = 1013;  // two segments from here
  localparam int unsigned UCI_SEG_A_MIN_E = 360;  // or from here when E_UCI >= 1088
  localparam int unsigned UCI_SEG_E_MIN = 1088;

  // FIXED-POINT FORMATS
  localparam int unsigned POL_CH_W = 8;  // channel LLR in memory, -128 clamped to -127
  localparam int unsigned POL_ACC_W = 16;  // accumulated repetitions, 256 at most
  localparam int unsigned POL_LLR_W = 8;  // decoder LLR, saturated to +-127
  localparam int unsigned POL_LLR_MAX = 127;
  localparam int unsigned POL_PM_W = 12;  // path metric, saturates at 4095
  localparam int unsigned UCI_MAG_W = 24;  // magnitude sum of one block, 8192 * 127 fits

  // CHANNEL BUFFERS AND MASKS
  localparam int unsigned POL_BUFS = 2;  // ping-pong between rate recovery and the decoder
  localparam int unsigned POL_WORD_LLRS = 16;  // channel buffer read word
  localparam int unsigned POL_WORDS = POL_N_MAX / POL_WORD_LLRS;
  localparam int unsigned POL_WORD_IDX_W = 6;
  localparam int unsigned POL_CHBUF_RD_LAT = 2;  // read request to data
  localparam int unsigned POL_MASK_WORD = 32;  // bit types per mask read word
  localparam int unsigned POL_MASK_WORDS = POL_N_MAX / POL_MASK_WORD;
  localparam int unsigned POL_MASK_IDX_W = 5;
  localparam int unsigned POL_MASK_RD_LAT = 2;
  localparam int unsigned POL_OUT_W = 32;  // decided bits per output word

  // Rate matching of TS 38.212 section 5.4.1.2
  typedef enum logic [1:0] {
    RM_REPEAT   = 2'd0,
    RM_PUNCTURE = 2'd1,
    RM_SHORTEN  = 2'd2
  } pol_rm_e;

  // Kind of one bit index u_i of the decoder
  typedef enum logic [1:0] {
    BIT_FROZEN = 2'd0,
    BIT_INFO   = 2'd1,
    BIT_PC     = 2'd2
  } pol_bit_e;

  // UCI STATUS CODES, beside those of status_e in wz_pkg
  localparam logic [7:0] ST_UCI_SMALL_A = 8'h30;  // A below 12
  localparam logic [7:0] ST_UCI_BAD_A = 8'h31;  // A above 1706
  localparam logic [7:0] ST_UCI_BAD_E = 8'h32;  // E_UCI zero or E_r above 8192
  localparam logic [7:0] ST_UCI_K_GT_E = 8'h33;  // K plus n_PC above E_r
  localparam logic [7:0] ST_UCI_LLR_ERR = 8'h34;
  localparam logic [7:0] ST_UCI_DTX = 8'h35;
  localparam logic [7:0] ST_UCI_CRC_FAIL = 8'h36;

  // CODE OF ONE SEGMENT, the same for both segments of a job
  typedef struct packed {
    logic [POL_LOG_N_W-1:0] log_n;  // 5 to 10
    logic [POL_K_W-1:0]     k;  // payload of the segment with its filler bit, plus the CRC
    logic                   crc11;  // 0 CRC6, 1 CRC11
    logic                   pc;  // three parity-check bits
    logic                   pc_wm;  // one of them at the minimum row weight
    pol_rm_e                rm;
    logic [UCI_E_W-1:0]     e;  // E_r
    logic [POL_T_W-1:0]     t;  // triangle size
  } wz_pol_code_t;

  // Job handed from wz_ucq to wz_pol_src in ring order
  typedef struct packed {
    logic [UCI_SLOT_W-1:0] slot;
    logic [RING_IDX_W-1:0] idx;
    logic                  two_seg;
    logic                  filler;  // A odd with two segments, one leading zero bit
    logic [UCI_A_W-1:0]    a;
    wz_pol_code_t          code;
    addr_t                 llr_addr;
    addr_t                 payload_addr;
  } wz_uci_job_t;

  typedef struct packed {
    logic [UCI_SLOT_W-1:0] slot;
    logic [RING_IDX_W-1:0] idx;
    logic                  seg;  // segment 0 or 1
    logic                  last;  // last segment of its job
  } wz_uci_blk_tag_t;

  // Construction of the masks of one channel buffer
  typedef struct packed {
    logic         buf_idx;
    wz_pol_code_t code;
  } wz_pol_cons_req_t;

  // Block handed from wz_pol_src to wz_pol_dec. A block that is not decoded
  // (DTX, read error, abort) still passes as a marker, so that every segment
  // of a job reaches wz_pol_out in order.
  typedef struct packed {
    wz_uci_blk_tag_t      tag;
    logic                 buf_idx;
    wz_pol_code_t         code;
    logic                 two_seg;
    logic                 filler;
    logic [UCI_A_W-1:0]   a;
    addr_t                payload_addr;
    logic                 dtx;  // below the threshold, or every LLR zero
    logic                 llr_err;  // a beat of this block returned an error, the job ends here
    logic                 aborted;  // the job ends here
    logic [UCI_MAG_W-1:0] mag_sum;
  } wz_pol_blk_t;

  // Channel buffer read, 16 LLRs in natural order, saturated, with the
  // defaults of unwritten positions applied
  typedef struct packed {
    logic                      buf_idx;
    logic [POL_WORD_IDX_W-1:0] word;
  } wz_pol_chrd_t;

  typedef logic [POL_WORD_LLRS-1:0][POL_LLR_W-1:0] wz_pol_chword_t;

  // Mask read, 32 bit kinds of u_i in natural order
  typedef struct packed {
    logic                      buf_idx;
    logic [POL_MASK_IDX_W-1:0] word;
  } wz_pol_mask_rd_t;

  typedef pol_bit_e [POL_MASK_WORD-1:0] wz_pol_mask_word_t;

  // Outcome of one block
  typedef struct packed {
    logic                 decoded;
    logic                 crc_ok;  // of the chosen path
    logic [POL_PM_W-1:0]  metric;  // best-ranked path's final metric
    logic                 dtx;
    logic                 llr_err;
    logic                 aborted;
    logic [UCI_MAG_W-1:0] mag_sum;
  } wz_pol_res_t;

  // Decided bits from wz_pol_dec to wz_pol_out. Word w of a decoded block
  // holds c_(32w) to c_(32w+31) of the chosen path (payload with its filler
  // bit, then the CRC, no parity-check bits), c_(32w) in bit 0. A block that
  // was not decoded sends one word with count 0 and last set.
  typedef struct packed {
    wz_pol_blk_t            blk;
    logic [POL_OUT_W-1:0]   bits;
    logic [5:0]             count;  // valid bits, 0 to 32
    logic                   last;  // last word of the block, res is valid
    wz_pol_res_t            res;
  } wz_pol_dout_t;

  // Job finished in wz_pol_out after its last payload write response
  typedef struct packed {
    logic [UCI_SLOT_W-1:0]                slot;
    logic [UCI_MAX_SEG-1:0]               crc_fail;
    logic [UCI_MAX_SEG-1:0]               dtx;
    logic                                 llr_err;
    logic                                 aborted;
    logic                                 out_err;  // a payload write returned an error
    logic [UCI_A_W-1:0]                   bits_written;
    logic [UCI_MAX_SEG-1:0][POL_PM_W-1:0] metric;
    logic [UCI_MAX_SEG-1:0][UCI_MAG_W-1:0] mag_sum;
  } wz_uci_done_t;

  // Per-slot state of the UCI job table
  typedef struct packed {
    logic [UCI_SLOTS-1:0] busy;
    logic [UCI_SLOTS-1:0] abort;
    logic [UCI_SLOTS-1:0] closing;  // completion write started
  } wz_uci_slot_state_t;

endpackage
