// Types and helpers shared by the HARQ prefill and write-back halves.
package wz_harq_pkg;

  import wz_pkg::*;

  // IMAGE LAYOUT
  localparam logic [31:0] HDR_MAGIC = 32'h5148_5A57;
  localparam int unsigned PAGE_W = ADDR_W - 12;  // 4 KiB page number
  localparam int unsigned BLK_PAGES = HARQ_STRIDE / 4096;
  localparam int unsigned BEAT_CNT_W = 4;  // data beats of a line, 1 to 12
  localparam int unsigned LANE_CNT_W = 6;  // lanes in the last data beat, 1 to 32
  localparam int unsigned HDR_BYTES_CRC = 28;

  // CONTEXTS
  localparam int unsigned CTX_NUM = 4;
  localparam int unsigned CTX_W = 2;

  // WRITE-BACK QUEUES
  localparam int unsigned HDR_DEPTH = 2;
  localparam int unsigned HDR_CNT_W = $clog2(HDR_DEPTH + 1);

  typedef enum logic [1:0] {
    WK_HDR0,
    WK_LINE,
    WK_HDR1
  } write_kind_e;

  // Outstanding write, in AW order
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    write_kind_e      kind;
  } write_t;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    write_kind_e       kind;
    logic [PAGE_W-1:0] page;
  } hdr_addr_t;

  // W beats owed to one AW burst
  typedef struct packed {
    logic                  header;
    logic [BEAT_CNT_W-1:0] beats;   // data beats of a line
  } wcmd_t;

  typedef struct packed {
    logic [BUF_IDX_W-1:0]  buf_idx;
    logic [COL_W-1:0]      col;
    logic [BEAT_CNT_W-1:0] beats;
    logic [LANE_CNT_W-1:0] lanes;
    logic [31:0]           meta;
    logic                  last_line;
  } line_t;

  // Code parameters that a usable header must repeat
  typedef struct packed {
    logic [15:0]      harq_id;
    logic             bg2;
    logic [ZC_W-1:0]  zc;
    logic [NCB_W-1:0] ncb;
    logic [KP_W-1:0]  kp;
    logic [CB_W-1:0]  blk;
  } hdr_params_t;

  // Block record, latched at prefill start and read by write-back
  typedef struct packed {
    logic [PAGE_W-1:0]  blk_page;      // image of this block
    logic [SLOT_W-1:0]  slot;
    hdr_params_t        params;
    logic               combine;
    logic               skip;          // block of a rejected job
    logic               prior_absent;
    logic               integrity;
    logic [SB_COLS-1:0] prior_map;     // columns loaded from a usable prior
  } blk_rec_t;

  function automatic logic [BEAT_CNT_W-1:0] data_beats(logic [ZC_W-1:0] zc);
    return BEAT_CNT_W'((zc + ZC_W'(BANK_LANES - 1)) >> 5);
  endfunction

  function automatic logic [LANE_CNT_W-1:0] last_lanes(logic [4:0] zc_low);
    return (zc_low == '0) ? LANE_CNT_W'(BANK_LANES) : LANE_CNT_W'(zc_low);
  endfunction

  // Header words 0 to 6, the bytes covered by the header CRC
  function automatic logic [HDR_BYTES_CRC*8-1:0] header_words(hdr_params_t params, logic valid,
                                                              logic [SB_COLS-1:0] map);
    logic [HDR_BYTES_CRC*8-1:0] words;
    words               = '0;
    words[31:0]         = HDR_MAGIC;
    words[47:32]        = params.harq_id;
    words[48]           = params.bg2;
    words[49]           = valid;
    words[72:64]        = params.zc;
    words[94:80]        = params.ncb;
    words[109:96]       = params.kp;
    words[119:112]      = params.blk;
    words[128+:SB_COLS] = map;
    return words;
  endfunction

  // Meta word 1 and the four bytes appended to the line CRC
  function automatic logic [31:0] meta_word(logic [15:0] harq_id, logic [CB_W-1:0] blk,
                                            logic [COL_W-1:0] col);
    return {1'b0, col, blk, harq_id};
  endfunction

  // Index of the lowest set bit. Neighbours are merged in pairs, level by
  // level, so the depth grows with the log of the width and not with the width.
  function automatic logic [COL_W-1:0] first_col(logic [SB_COLS-1:0] map);
    logic [(1<<COL_W)-1:0]            found;
    logic [(1<<COL_W)-1:0][COL_W-1:0] index;
    found              = '0;
    found[SB_COLS-1:0] = map;
    index              = '0;
    for (int unsigned level = 0; level < COL_W; level++) begin
      for (int unsigned n = 0; n < ((1 << COL_W) >> (level + 1)); n++) begin
        index[n] = found[2*n] ? index[2*n] : (index[2*n+1] | COL_W'(1 << level));
        found[n] = found[2*n] || found[2*n+1];
      end
    end
    return index[0];
  endfunction

  function automatic logic [SB_COLS-1:0] clear_first(logic [SB_COLS-1:0] map);
    return map & (map - 1'b1);
  endfunction

endpackage
