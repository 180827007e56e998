// Types shared by the output unit and its write engine.
package wz_out_pkg;
  import wz_pkg::*;

  localparam int unsigned BEAT_BYTES = SYS_DATA_W / 8;
  localparam int unsigned BURST_BEATS = 16;  // one burst never passes a 256-byte boundary
  localparam int unsigned B_BITS_W = TBS_W + 5;
  localparam int unsigned TB_BEATS_W = B_BITS_W - 6;

  typedef enum logic [1:0] {
    WR_DATA   = 2'd0,
    WR_REPORT = 2'd1,
    WR_CMPL   = 2'd2
  } wr_kind_e;

  // Transport block handed to the burst generator
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    addr_t               addr;
    logic [B_BITS_W-1:0] b_bits;
  } out_tb_t;

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    addr_t                 addr;
    logic [SYS_DATA_W-1:0] data;
    logic                  last;  // last report of the job
  } out_rpt_t;

  // Owner of an issued write, in B order
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    wr_kind_e          kind;
  } out_wr_tag_t;

  // Job outcome handed from the walker to the completion stage
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              accepted;
    logic              single;        // C is 1, the TB check is the block check
    logic              all_pass;
    logic              dtx;
    logic              prior_absent;
    logic              integrity;
    logic              wr_err;
    logic              no_data;
    logic              undecoded;     // a block was not decoded to its end
    logic [ITER_W-1:0] max_iter;
    logic [CB_W-1:0]   fail_count;
  } out_summary_t;

endpackage
