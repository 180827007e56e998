wz_dlq
======

wz_dlq is the software side of the downlink. It fetches downlink descriptors
from their ring, has them segmented by the shared wz_seg, validates them, keeps
the four-slot job table, hands accepted jobs to wz_enc_src in ring order and
writes one completion record per job, also in ring order. The downlink register
page, its ring indices, counters and interrupt live here too. The unit has
two modules of its own and uses the shared ring modules (see Ring fetch and
registers), and the APB page split sits beside it.

* ``wz_dlq`` holds the descriptor field decode, the downlink rules, the
  completion record and the context read ports, and validates through
  ``wz_seg_val``. It places one ``wz_ring_queue`` for the rest of the ring:
  the descriptor fetch, the four slots, the issue pointer, the done intake,
  the abort and duplicate-tag compares, the completion gate and the
  completion writer.
* ``wz_dlq_regs`` is the downlink page (offsets 0x800 to 0xBFF). It places
  ``wz_ring_regs`` (DL_DESC_HEAD, DL_CMPL_HEAD, the halt state,
  DL_IRQ_STATUS, DL_CNT_DONE, DL_CNT_REJECTED and ``irq_o``) beside
  DL_CNT_BLOCKS and the downlink causes.
* ``wz_ring_cmpl``, inside the ring core, writes the 32-byte record of the
  oldest job with ID SYS_ID_DLQ and reports the write response.
* ``wz_apb_page`` splits the APB port on PADDR[11:10] between the uplink page
  (wz_jobq, 0 and 1), the downlink page (2) and the UCI page (wz_ucq, 3).

Registers, descriptor and record layouts follow the interface specification,
section "Downlink encoder", and ``include/wz_regs.h``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``apb_req_i`` / ``apb_rsp_o``
     - in / out
     - Downlink page, PSEL already decoded by wz_apb_page
   * - ``axi_req_o`` / ``axi_rsp_i``
     - out / in
     - Own view of ``m_axi_sys``, AR and R for descriptors, AW, W and B for
       completions, ID SYS_ID_DLQ
   * - ``seg_req_o`` / ``seg_req_valid_o`` / ``seg_req_ready_i``
     - out / out / in
     - Segmentation request through wz_seg_arb, slot field holds the 2-bit slot
   * - ``seg_rsp_i`` / ``seg_rsp_valid_i`` / ``seg_rsp_ready_o``
     - in / in / out
     - Segmentation result, stored in the entry
   * - ``slots_o``
     - out
     - ``wz_dl_slot_state_t``, busy, ready, accepted, abort and closing per slot
   * - ``job_o`` / ``job_valid_o`` / ``job_ready_i``
     - out / out / in
     - Accepted jobs to wz_enc_src, in ring order
   * - ``src_ctx_slot_i`` / ``src_ctx_o``
     - in / out
     - Context of wz_enc_src, registered, one cycle from slot to context
   * - ``enc_ctx_slot_i`` / ``enc_ctx_o``
     - in / out
     - Context of wz_enc, same timing
   * - ``rm_ctx_slot_i`` / ``rm_ctx_o``
     - in / out
     - Context of wz_rm, same timing
   * - ``done_i`` / ``done_valid_i`` / ``done_ready_o``
     - in / in / out
     - One done report per accepted job from wz_rm, in ring order
   * - ``irq_o``
     - out
     - Downlink interrupt, registered, ORed with the uplink one in the top

Operation
---------

Fetch works like the uplink. One descriptor is read at a time as an INCR burst
of four 128-bit beats, job *i* goes to slot *i* mod 4, and DL_DESC_HEAD
advances when the read is decided. A fetch needs RUNNING, a descriptor between
head and tail, a free slot and room in the completion ring. RREADY stays high
for the whole burst.

Validation takes stored descriptors in ring order. The sequencer sends the
segmentation request, stores the response in the entry and then runs the
checks over four cycles:

* the segmentation rules come from ``wz_seg_checks`` in ``wz_pkg``, fed with a
  ``wz_desc_t`` built from the downlink fields,
* the G-whole check multiplies n_e0 by E0 and the rest of the blocks by E1 in
  one cycle and compares the sum with G in the next,
* BAD_ALIGN looks at bits [3:0] of PAYLOAD_ADDR and OUT_ADDR,
* DUP_TAG compares the tag with every other validated slot that is not a
  descriptor error.

The first failing rule in the order of the specification gives the status. A
descriptor read error skips the checks and records DESC_ERR, and the tag and
cookie of such a job are reported as zero.

The issue pointer walks the ring index. A validated job that was rejected is
stepped over in one cycle, and an accepted job is presented on ``job_o`` until
wz_enc_src takes it. ``done_ready_o`` is high outside reset, and the report is
stored in the entry (blocks, end cause and the output error flag).

The completion pointer is DL_CMPL_HEAD. The oldest job may complete when it is
validated, it is either rejected or has its done report, the writer is idle and
the rings are not halted. Rejected jobs therefore wait behind an accepted job
that is still encoding. The record is composed from the entry in the start
cycle, which also sets ``closing``. AW is presented with both W beats held in a
register, and the W beats follow the AW handshake.

Final status of an accepted job, highest first:

.. list-table::
   :header-rows: 1

   * - Condition
     - Status
   * - Done cause DL_END_PAYLOAD
     - PAYLOAD_ERR (0x23)
   * - Abort found, or done cause DL_END_ABORT
     - ABORTED (0x20)
   * - Done report with ``out_err``
     - OUTPUT_ERR (0x21)
   * - Otherwise
     - OK

C in the record is zero for DESC_ERR, BAD_CRC_TYPE and BAD_TBS. BLOCKS_WRITTEN
is the block count of the done report, and zero for rejected jobs.

Aborts and errors
-----------------

A DL_ABORT write with the go bit compares its tag with every slot whose
descriptor is stored, that is not a descriptor error and whose completion has
not started, including a completion that starts in the same cycle. A match sets
the abort bit of the slot, which wz_enc_src reads from ``slots_o`` and which
becomes ABORT_SEEN in the record. DL_ABORT_STATUS reads 1 when a job was found
and 2 otherwise. A job that is validated but not yet issued still goes to
wz_enc_src, which ends it before its first block.

A completion write answered with SLVERR or DECERR sets HALTED and FATAL and
records the index in DL_FATAL_INDEX. The writer keeps the record and writes it
again once DL_RESTART clears HALTED. Fetch stops while halted, and issue and
done intake go on.

DL_CNT_BLOCKS adds the block count of each done report when it arrives, so a
rewritten completion does not count twice. PAYLOAD_ERR and OUT_ERR causes are
also raised by the done report.

Reset
-----

Every register, the table and the pointers are reset by ``rst_ni``. PREADY,
every AXI valid and ready, the segmentation handshakes, ``job_valid_o``,
``done_ready_o`` and ``irq_o`` are low in reset. ``done_ready_o`` rises in the
second cycle after release because it comes from a register that is set on the
first clock edge.

wz_apb_page steers the response mux from a register that loads the page
decoded from PADDR[11:10] whenever PSEL is high. PADDR is stable across the setup and access phases, so
the register always holds the page of the transfer being answered, and no APB
input reaches PREADY or PRDATA in the same cycle. An access whose setup fell
in reset gets the wait state of the selected page.

Verification
------------

The unit bench is ``dv/unit/dlq``. ``run.sh`` builds it for 384 and 256 lanes
and prints ``N passed, M failed``. ``gen_cases.py`` writes the descriptors and
the expected records, with validation from the model's uplink rules and the
downlink address and tag rules added in the generator.

The bench places wz_dlq behind wz_apb_page (with wz_jobq_regs as the uplink
page), wz_seg_arb and wz_seg (with a second requester competing for it),
``wz_axi_mem`` with random latency and injected errors, and ``wz_apb_master``.
It plays wz_enc_src and wz_rm on the job, context and done ports.

.. list-table::
   :header-rows: 1

   * - Check
     - How
   * - Completion records
     - Every byte of every record against the generator, at each write response
   * - Order
     - Slot of each fetch, accepted jobs only and in order on ``job_o``,
       completion address and index
   * - Contexts
     - All three ports read for each issued job, against the generator
   * - Aborts
     - Found before the done report, on a rejected job held behind an accepted
       one, ignored while the completion write is held, unknown tag, no go bit
   * - Halt
     - Completion write error, HALTED and FATAL, DL_FATAL_INDEX, no fetch or
       completion for 200 cycles, rewrite after DL_RESTART
   * - Registers and irq
     - Reset values, counters, causes, write-one-to-clear, CMPL level with
       CMPL_IE, uplink page ID through the split
   * - Reset
     - Reset in mid-traffic, handshakes low in reset, APB setup in the first
       cycle after release
