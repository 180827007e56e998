// Types shared by the submodules of the polar rate recovery.
package wz_pol_src_pkg;
  import wz_pkg::*;
  import wz_uci_pkg::*;

  localparam int unsigned POL_UPD_LLRS = 2;  // LLRs recovered per cycle, one channel-buffer bank each
  localparam int unsigned POL_SEQ_W = 2;  // job sequence, four values for at most two jobs held
  localparam int unsigned POL_BEATS_W = 10;  // beats of one block, at most 513
  localparam int unsigned POL_LANE_W = 4;  // LLR lane of a beat

  // Job from the intake to the reader
  typedef struct packed {
    addr_t                 llr_addr;
    logic [UCI_E_W-1:0]    e;
    logic                  two_seg;
    logic [UCI_SLOT_W-1:0] slot;
    logic [POL_SEQ_W-1:0]  seq;
  } wz_pol_rd_job_t;

  typedef struct packed {
    logic                  err;   // SLVERR or DECERR
    logic [SYS_DATA_W-1:0] data;  // LLR of lane l in bits [8l+7:8l]
  } wz_pol_beat_t;

  // Beats the reader requested for one block, written when its requests end
  typedef struct packed {
    logic [POL_BEATS_W-1:0] beats;
    logic                   started;  // reads started, recovered whatever the abort bit does
    logic                   aborted;  // not read, the job's abort bit was set
  } wz_pol_rd_rec_t;

endpackage
