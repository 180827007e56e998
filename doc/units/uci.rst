wz_uci
======

wz_uci joins the five UCI units into the subsystem that wz_top places behind
the third APB page. wz_ucq hands accepted jobs to wz_pol_src in ring order.
wz_pol_src reads the LLRs, asks wz_pol_cons for the masks of a free channel
buffer and recovers each segment into wz_pol_chbuf. wz_pol_dec reads the
buffer and the masks, releases the buffer once it has loaded them and passes
the decided bits to wz_pol_out, whose done record closes the job in wz_ucq.
The module holds no logic of its own beyond the wiring and its assertions.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``apb_req_i`` / ``apb_rsp_o``
     - in / out
     - UCI page, PSEL already decoded by wz_apb_page
   * - ``ucq_axi_req_o`` / ``ucq_axi_rsp_i``
     - out / in
     - Descriptor reads and completion writes, requester SYS_ID_UCQ
   * - ``src_axi_req_o`` / ``src_axi_rsp_i``
     - out / in
     - LLR reads, requester SYS_ID_POL_SRC
   * - ``out_axi_req_o`` / ``out_axi_rsp_i``
     - out / in
     - Payload writes, requester SYS_ID_POL_OUT
   * - ``busy_o``
     - out
     - A UCI slot is busy
   * - ``irq_o``
     - out
     - UCI interrupt condition, ORed into ``irq_o`` of wz_top

The configuration struct and the request, response, job, block, output word
and done record types are parameters.

Hand-offs
---------

* Job: wz_ucq to wz_pol_src, with the slot state (abort bits) and the DTX
  threshold alongside.
* Masks: wz_pol_src requests construction of the buffer it allocates, and
  wz_pol_cons reports per buffer when the masks are complete.
* Channel buffer: wz_pol_src allocates and accumulates, wz_pol_dec reads. Both
  read ports of the buffer and the masks answer a fixed two cycles after the
  request, which wz_pol_dec counts on. Their valid outputs feed only the
  assertions.
* Release: wz_pol_dec releases a buffer only for a decoded block. The buffer
  of a marker block (DTX, read error, abort) stays with wz_pol_src.
* Done: wz_pol_out sends one record per job after its last payload write
  response, and wz_ucq writes the completion.

Assertions
----------

A shadow of the issued jobs, and a flag per buffer handed to the decoder,
back these checks:

* at most four jobs in the path, and every job comes from a busy slot,
* done records in issue order, and no output word without a job in the path,
* a decoded block reaches the decoder only with its masks complete and into a
  buffer the decoder does not hold,
* channel and mask reads, and releases, only of a buffer the decoder holds,
  and no accumulation into it or allocation of it,
* channel and mask data exactly two cycles after each read, and never without
  one,
* job and done record held while stalled,
* no job in the path once every slot is free, and no handshake or interrupt
  in reset.

Verification
------------

``dv/unit/uci/run.sh`` lints wz_uci (Verilator ``-Wall`` and slang) and runs
the subsystem bench on the plain set of jobs at seeds 1 and 2 and on the error
set at seed 1. The bench places wz_uci on the requester
ports 5 to 7 of a wz_sys_arb with the other five ports idle, in front of
``wz_axi_mem`` with 4 to 40 cycles of latency and 70 % ready. Software is
``wz_apb_master`` on the UCI page.

``dv/unit/uci/gen_cases.py`` draws the LLR bytes of the jobs from the model's
encoder and channel, and takes the expected payload bytes, completion records,
LLR beat counts, counters and causes from ``wz_model.uci_job``. Each draw is
repeated until the model gives the planned outcome, so the outcome does not
depend on the seed. The plain set has six jobs.

.. list-table::
   :header-rows: 1

   * - Job
     - A, E_UCI
     - Outcome
   * - 0
     - 19, 8,192 (E_r 8,192, N 256, 32 repetitions, n_PC^wm, CRC6)
     - OK, alone on an idle path
   * - 1
     - 361, 1,100 (C 2, filler bit)
     - OK
   * - 2
     - 64, 2,048, LLR magnitudes of 3 at most
     - DTX by the threshold of 6
   * - 3
     - 100, 400, uniform random LLRs
     - CRC failure
   * - 4
     - 12, 24 (N 32, parity-check bits, CRC6)
     - OK
   * - 5
     - 200, 700 (N 1,024, puncturing)
     - OK

Jobs 1 to 5 are posted with one doorbell, more jobs than slots, so jobs of
different N follow each other through the path. The bench checks every
completion byte, every payload byte and that no byte of the last beat past the
payload is written, the LLR beats read per job, the registers and counters at
the end, the causes and the CMPL interrupt. The memory checks the AXI ID of
every burst by address and allows writes only on the completion ring and the
payload areas. A cycle watchdog (400,000 cycles) ends a hung run as a failure.

The bench also counts, at the decoder's intake, the cases the jobs are meant
to reach, and fails when one is missing: N = 32 and N = 1,024, each
rate-matching mode, segment 1, the filler bit, parity-check bits with and
without n_PC^wm, E_r = 8,192, CRC6, DTX by the threshold, a CRC failure and a
channel read of a repetition sum above +127. Both seeds pass (43 checks each,
about 14,900 cycles). A copy of wz_uci with the DTX threshold tied to zero
fails five checks at seed 1 (job 2's record and payload, three counters and
the DTX case).

The error set has four jobs, posted with one doorbell. The bench holds the
first R beat of job 0's LLR reads, so the LLR reader cannot start job 1, writes
UCI_ABORT for job 1 once it is validated, checks that the abort was found and
then releases the reads.

.. list-table::
   :header-rows: 1

   * - Job
     - A, E_UCI
     - Outcome
   * - 0
     - 400, 4,096 (C 2), SLVERR on LLR beat 138 (segment 1)
     - LLR read error, segment 0 written (W 200)
   * - 1
     - 20, 1,024, aborted while queued
     - ABORTED, no LLR read, W 0
   * - 2
     - 64, 2,048, SLVERR on the payload write
     - OUTPUT_ERR, W 64
   * - 3
     - 20, 1,024, every LLR zero
     - DTX by the all-zero rule

For a job with a read error the LLR beats read must not exceed the model's
count, since the reader stops issuing reads once the error returns. The set
passes with 30 checks (about 7,800 cycles). A copy of wz_uci with the slot
state to wz_pol_src tied to zero fails five checks on it (job 1 decoded and
written, and the aborted case not reached).

Ring halts, aborts of a job already reading, decoding or writing, and traffic
beside the uplink and downlink are left to the unit benches of wz_ucq,
wz_pol_src and wz_pol_out and to the top-level tests.
