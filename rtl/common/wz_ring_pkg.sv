// Slot state shared by the descriptor ring queues.
package wz_ring_pkg;

  import wz_pkg::*;

  // Lifecycle of one slot of a descriptor ring queue, kept by wz_ring_slot
  typedef struct packed {
    logic                  busy;
    logic                  ready;      // validated
    logic                  accepted;   // validated with status OK
    logic                  issued;     // handed to the path
    logic                  done;       // done report received
    logic                  aborted;    // an abort request found the job
    logic                  closing;    // completion write started
    logic [RING_IDX_W-1:0] idx;
    logic [$bits(status_e)-1:0] status;  // validation outcome, also the UCI codes
  } wz_ring_state_t;

endpackage
