// Types shared by the submodules of the downlink source and encoder.
package wz_enc_pkg;
  import wz_pkg::*;

  localparam int unsigned BEAT_IDX_W = 15;  // payload beats plus one, see the window bias
  localparam int unsigned WORD_POS_W = TBS_W + 1;  // payload bit position plus 128

  typedef struct packed {
    logic                  err;   // SLVERR or DECERR
    logic [SYS_DATA_W-1:0] data;  // payload bit order, bit 0 first
  } wz_enc_beat_t;

  // Block word from the former to the column extractor
  typedef struct packed {
    logic                  marker;    // end marker, no data
    dl_end_e               cause;
    logic                  first;     // first word of a block, carries the geometry
    logic                  last;      // last word of a block
    logic                  err;       // a payload beat with bits in this word failed
    wz_dl_blk_tag_t        tag;
    logic [6:0]            pad;       // zero bits ahead of block bit 0
    logic [ZC_W-1:0]       zc;
    logic [4:0]            sys_cols;
    logic [SYS_DATA_W-1:0] data;      // bit 0 first
  } wz_enc_word_t;

endpackage
