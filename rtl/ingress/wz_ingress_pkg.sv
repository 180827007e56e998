// Types shared by the stream front end modules.
package wz_ingress_pkg;
  import wz_pkg::*;

  typedef enum logic [1:0] {
    CHUNK_DATA  = 2'd0,
    CHUNK_FILL  = 2'd1,
    CHUNK_ABORT = 2'd2
  } chunk_kind_e;

  // Sixteen job-aligned LLRs, descrambled, lane 0 first
  typedef struct packed {
    chunk_kind_e       kind;
    logic [SLOT_W-1:0] slot;
    logic [BEAT_W-1:0] data;
  } wz_chunk_t;

  // Beats of the largest G, the limit of the tail guard
  localparam int unsigned TAIL_GUARD_BEATS = (2 ** G_W) / BEAT_LLRS;

endpackage
