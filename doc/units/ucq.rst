wz_ucq
======

wz_ucq is the software side of the UCI path. It fetches UCI descriptors from
their ring, validates them, derives each job's code parameters, keeps the
four-slot UCI job table, hands accepted jobs to wz_pol_src in ring order and
writes one completion record per job, also in ring order, after wz_pol_out
reports the job's last payload write response. The UCI register page, its
ring indices, counters, abort compare and interrupt causes live here too.

The ring fetch, the slots, the cross-slot rules and the completion writer come
as one ``wz_ring_queue``, the ring core that the downlink queue places too,
and the register structure is the ``wz_ring_regs`` of the other pages (see
Ring fetch and registers). In wz_top the unit sits inside wz_uci, wz_apb_page
gives it the third page (PADDR[11:10] equal to 3), and its system port is
requester SYS_ID_UCQ of wz_sys_arb.

* ``wz_ucq`` holds the descriptor field decode, the validation sequencer and
  the completion record. It places ``wz_ring_queue``, whose four
  ``wz_ring_slot`` instances hold the table and whose ``wz_ring_jobs`` keeps
  the issue pointer, the done intake, the abort compare and the completion
  gate.
* ``wz_ucq_code`` checks the validation rules and computes the code
  parameters of one job over 14 cycles.
* ``wz_ucq_regs`` is the UCI page. It places ``wz_ring_regs`` beside
  UCI_DTX_THRESH, the three segment counters and the UCI causes.

Registers, descriptor, validation, code parameters and the record follow the
interface specification, section "UCI decoder", and ``include/wz_regs.h``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``apb_req_i`` / ``apb_rsp_o``
     - in / out
     - UCI page, PSEL already decoded by the page split
   * - ``axi_req_o`` / ``axi_rsp_i``
     - out / in
     - Own view of ``m_axi_sys``, AR and R for descriptors, AW, W and B for
       completions, ID SYS_ID_UCQ
   * - ``job_o`` / ``job_valid_o`` / ``job_ready_i``
     - out / out / in
     - ``wz_uci_job_t`` of each accepted job to wz_pol_src, in ring order
   * - ``slots_o``
     - out
     - ``wz_uci_slot_state_t``, busy, abort and closing per slot
   * - ``dtx_thresh_o``
     - out
     - UCI_DTX_THRESH, 7 bits
   * - ``done_i`` / ``done_valid_i`` / ``done_ready_o``
     - in / in / out
     - ``wz_uci_done_t`` of each accepted job from wz_pol_out, in ring order,
       taken in every cycle out of reset
   * - ``irq_o``
     - out
     - UCI interrupt, registered, ORed with the others in the top

The APB and system port structs are type parameters.

Fetch and validation
--------------------

``wz_ring_fetch`` reads one 64-byte descriptor at a time into slot *i* mod 4.
Each beat is decoded into the entry as it arrives: TAG and A from beat 0,
E_UCI from beat 0, LLR_ADDR and PAYLOAD_ADDR from beat 1 and COOKIE from
beat 3. A descriptor with a failed beat keeps tag 0 and is validated as
DESC_ERR without the checks.

Validation takes the stored descriptors in ring order. ``wz_ucq_code``
registers A, E_UCI and the alignment of the two addresses and then steps
through short stages, each about one adder deep:

.. list-table::
   :header-rows: 1

   * - Stage
     - Result
   * - Segments
     - A below 12, A above 1706, L, C from A and E_UCI, E_UCI zero
   * - Sizes
     - E_r by a shift of E_UCI, E_r above 8192, A' / C and the filler bit
   * - K
     - K = A' / C + L and K + n_PC
   * - Checks
     - K + n_PC above E_r, n_PC^wm from E_r above K + 189, ceil(log2 E_r)
       and ceil(log2 K) from the leading one of x - 1, 9 E_r and 7 E_r by
       shift and add
   * - Length
     - n1 from 8 E_r against 9 * 2^(m - 1) (two set bits) and 16 K against
       9 E_r, n2 = ceil(log2 K) + 3, n = max(min(n1, n2, 10), 5)
   * - Mode
     - Repetition when E_r >= N, puncturing when 16 K <= 7 E_r, else
       shortening
   * - Triangle
     - Seven-step binary search for the largest t with t (t + 1) < 2 E_r,
       T = t + 1
   * - Status
     - The first failing rule in the order of the specification

The search keeps t (t + 1) in a register. Setting bit b of t adds
2^b (2t + 2^b + 1), which is a shifted sum, so no stage multiplies or divides.
The sequencer gives its result 14 cycles after it takes the request, which is
small beside the fetch and the decode of a job.

Issue, done records and completion
----------------------------------

The issue pointer walks the ring index. A rejected job is stepped over in one
cycle, and an accepted job is presented on ``job_o`` until wz_pol_src takes
it. A job found by an abort before it is issued is still issued, and
wz_pol_src ends it before its first segment. The done record is stored in the
entry. The segments it wrote follow from its payload bits W (none, segment 0
or all), and every written segment that is not DTX counts as decoded.

The completion pointer is UCI_CMPL_HEAD. The oldest job may complete when it
is validated, it is rejected or has its done record, the writer is idle and
the rings are not halted. ``wz_ring_cmpl`` takes the record in the start
cycle, which also sets ``closing``, and writes it as two 16-byte beats with
ID SYS_ID_UCQ. The final status of an accepted job is, highest first,
ABORTED (an abort found the job, or the path ended it by one), UCI_LLR_ERR,
OUTPUT_ERR, UCI_DTX, UCI_CRC_FAIL and OK. A rejected job reports its
validation status with words 1 to 5 zero apart from ABORT_SEEN, and C is zero
for DESC_ERR, UCI_SMALL_A and UCI_BAD_A.

Aborts, errors and counters
---------------------------

A UCI_ABORT write with the go bit compares its tag with every slot whose
descriptor is stored, that is not a descriptor error and whose completion has
not started, including one that starts in the same cycle. A match sets the
slot's abort bit in ``slots_o`` and ABORT_SEEN in the record, and
UCI_ABORT_STATUS reads 1 when a job was found and 2 otherwise.

A completion write answered with SLVERR or DECERR sets HALTED and FATAL and
records the index in UCI_FATAL_INDEX. The writer keeps the record and writes
it again once UCI_RESTART clears HALTED. Fetch stops while halted, and issue
and done intake go on.

.. list-table::
   :header-rows: 1

   * - Register or cause
     - Event
   * - UCI_CNT_DONE
     - Completion written with OKAY
   * - UCI_CNT_REJECTED, REJECT or DESC_ERR
     - Validation write of a rejected or descriptor-error job
   * - UCI_CNT_BLOCKS, UCI_CNT_CRC_FAIL, UCI_CNT_DTX
     - Done record taken, by its decoded, CRC-failed and DTX segments
   * - LLR_ERR, OUT_ERR
     - Done record taken with the flag set
   * - FATAL
     - Completion write error

Reset
-----

Every register, the table and the pointers are reset by ``rst_ni``. PREADY,
every AXI valid and ready, ``job_valid_o``, ``done_ready_o`` and ``irq_o`` are
low in reset. ``done_ready_o`` rises in the second cycle after reset.

Assertions
----------

* The job is held and stable until taken, handed on once and only when
  accepted, with A in range and the filler bit equal to odd A with two
  segments.
* A done record only for an issued job without one, in ring order, with no
  more bits or segments than its job.
* Completions in ring order, once, not while halted, and for an accepted job
  only after its done record, responses only for a closing job.
* The code sequencer gives one-cycle responses and takes no request while
  busy. For an accepted job, n lies in 5 to 10, K + n_PC <= E_r <= 8192,
  K <= N, repetition exactly when E_r >= N, and T is the smallest size whose
  triangle holds E_r.
* In ``wz_ucq_regs``, a job is never both rejected and a descriptor error,
  no completion is written while halted, and a counted segment is never both
  decoded and DTX.

The fetch, register, ring core and writer assertions are listed under Ring
fetch and registers.

Synthesis
---------

``make synth`` (Yosys and OpenSTA, ASAP7 RVT slow corner, 2,604 ps, before
placement, RAM wrappers as black boxes) gives 14,736 cells
(2,123 square micrometres) and 824 port bits. The worst setup slack is
+929.1 ps, from the write response valid of the AXI port to the done counter
of the ring registers. No input reaches an output in the same cycle. The
flow's synthesis for layout gives 14,878 cells, within the 40,000-cell layout
budget, so the unit is laid out whole.

Verification
------------

``dv/unit/ucq/run.sh`` lints the unit with Verilator ``-Wall`` and slang
``-Werror`` and runs two benches.

The code sweep (``tb_ucq_code``) drives ``wz_ucq_code`` alone.
``gen_code_cases.py`` takes every A from 0 to 2047 with the E_UCI values at
its rule and code edges (E_r at K + n_PC - 1 to K + n_PC + 1, at 8192 and
8193, at the puncturing, n1 and n_PC^wm edges, E_UCI 0, 1087, 1088 and
2^32 - 1) for one and two segments, and 3,000 random jobs whose E_r sits at a
power of two, at 9/16 of one or at a triangle edge. The expected status, C
and code come from ``uci.validate`` of the model.

The queue bench (``tb_ucq``) places wz_ucq with ``wz_axi_mem`` (latency 5 to
100 cycles, 80 % readiness, SLVERR on chosen descriptor beats and completion
writes) and ``wz_apb_master``, and stands in for the path: it takes jobs with
random readiness and returns the planned done record of each after 0 to 60
cycles. ``gen_cases.py`` draws about 200 jobs per seed in six groups (ring
sizes 2 to 16, one group reset in mid-traffic): every directed code and
validation edge of the model's UCI vectors, random accepted jobs in the three
A ranges, random jobs breaking each rule, descriptor errors, aborts (found,
on a rejected job held behind an accepted one, and ignored while the
completion write is held) and completion write errors. It plans each
accepted job's done record with LLR errors, aborts, DTX, CRC failures and
write errors drawn often enough that every pair meets in the precedence. The
expected status, C and code come from the model, and the record, counters
and causes from the generator's own reading of the specification.

.. list-table::
   :header-rows: 1

   * - Check
     - How
   * - Job fields
     - Every field of ``job_o`` at each handshake, against the model's code
       and the descriptor
   * - Order
     - Slot of each fetch, accepted jobs only and in order on ``job_o``,
       completion address and index, only descriptor reads on AR and RREADY
       never low under read data
   * - Records
     - Every byte of every record, at each write response
   * - Aborts
     - Found, found again, unknown tag, no go bit, ignored while closing,
       abort flag in ``slots_o``
   * - Halt
     - HALTED and FATAL, UCI_FATAL_INDEX, no fetch or completion for 200
       cycles, done records still taken, rewrite after UCI_RESTART
   * - Registers and irq
     - Reset values, DTX threshold to ``dtx_thresh_o``, counters, causes,
       write-one-to-clear, CMPL level with CMPL_IE
   * - Reset
     - Reset in mid-traffic, handshakes low in reset, APB setup in the first
       cycle after release

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - Lint (Verilator, slang)
     - 2 passed
   * - Code sweep, 105,094 cases (63,731 accepted)
     - 383,769 passed, 0 failed
   * - Queue bench, seed 1 (204 jobs)
     - 7,960 passed, 0 failed
   * - Queue bench, seed 2 (205 jobs)
     - 7,876 passed, 0 failed

Planted faults in a copy of the tree were each caught: the n1 compare
loosened, OUTPUT_ERR and UCI_DTX swapped, the closing term dropped from the
abort compare, the written-segment rule, two record flag bits swapped, the
n_PC^wm limit, the triangle compare, the C field of UCI_SMALL_A and the
K + n_PC compare. Dropping ``!halted`` from the completion gate was not
caught, because the writer stays in its halt state until HALTED clears and
the term is redundant.
