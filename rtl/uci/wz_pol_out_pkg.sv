// Types shared by the UCI payload writer and its packer and write engine.
package wz_pol_out_pkg;
  import wz_pkg::*;
  import wz_uci_pkg::*;

  localparam int unsigned BEAT_BYTES = SYS_DATA_W / 8;
  localparam int unsigned BEAT_POS_W = $clog2(SYS_DATA_W);
  localparam int unsigned BURST_BEATS = 4;  // a burst never passes a 64-byte boundary
  localparam int unsigned BURST_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned CHUNK_CNT_W = $clog2(POL_OUT_W + 1);

  // Payload bits of one decoder word or one run of DTX zeros, a_t first in bit 0
  typedef struct packed {
    logic [POL_OUT_W-1:0]   data;   // zero at and above count
    logic [CHUNK_CNT_W-1:0] count;
    logic                   first;  // first chunk of its job, addr is valid
    logic                   last;   // last chunk of its job
    addr_t                  addr;
  } pol_chunk_t;

  // One payload burst whose beats are already in the beat FIFO
  typedef struct packed {
    addr_t                 addr;
    logic [BURST_W-1:0]    beats;      // 1 to BURST_BEATS
    logic [SYS_STRB_W-1:0] last_strb;
    logic                  job_end;    // last burst of its job
  } pol_burst_t;

endpackage
