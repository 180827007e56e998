// Types shared by the rate-matching modules.
package wz_rm_pkg;
  import wz_pkg::*;

  localparam int unsigned OUT_BITS = 16;  // coded bits merged per cycle
  localparam int unsigned OUT_CNT_W = $clog2(OUT_BITS + 1);
  localparam int unsigned CHUNK_BITS = 32;  // bits taken from one column read
  localparam int unsigned CHUNK_W = $clog2(CHUNK_BITS + 1);
  localparam int unsigned QUEUE_BITS = 128;  // bit queue of one row stream
  localparam int unsigned QCNT_W = $clog2(QUEUE_BITS + 1);
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned BEAT_BYTES = SYS_DATA_W / 8;
  localparam int unsigned BURSTS_W = 16;  // bursts of one job

  // Coded bits in output order, with the job boundaries
  typedef struct packed {
    logic [OUT_BITS-1:0]  data;    // bit 0 first
    logic [OUT_CNT_W-1:0] count;   // 0 only on a last item
    logic                 first;   // first item of the job, addr is valid
    logic                 last;    // last item of the job
    addr_t                addr;
    logic [DL_SLOT_W-1:0] slot;
    logic [CB_W-1:0]      blocks;  // blocks written, on the last item
    dl_end_e              cause;
  } rm_item_t;

endpackage
