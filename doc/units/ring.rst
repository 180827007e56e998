Ring fetch and registers
========================

The uplink, downlink and UCI queues run their descriptor rings by the same
rules, so the parts that do not depend on the descriptor layout live once in
``rtl/common``. Each queue keeps its own descriptor field decode, validation
rules, completion record, context ports and page-specific registers.

* ``wz_ring_fetch`` compares the doorbell, issues the descriptor read, counts
  its beats, gathers the read error and records which slots hold a stored
  descriptor.
* ``wz_ring_regs`` is the register structure of a ring page: the APB slave,
  the ring bases and indices, halt and restart, the abort request, IRQ_STATUS
  and IRQ_ENABLE, CNT_DONE, CNT_REJECTED and the interrupt. It raises the
  DESC_ERR, FATAL and REJECT causes itself.
* ``wz_ring_cmpl`` writes one 32-byte completion record and holds it for the
  rewrite after a completion write error. The uplink writes its completions
  in wz_out instead.
* ``wz_ring_slot`` is one slot of a job table with its lifecycle. It holds the
  slot state (``wz_ring_state_t``) and the queue's descriptor, validation
  result and path result, whose types are parameters.
* ``wz_ring_jobs`` holds the rules that span the slots: the abort and
  duplicate-tag compares, the busy count, the issue pointer, the done intake
  and the completion gate.
* ``wz_seg_val`` is the validation sequencer of the two LDPC queues (uplink
  and downlink). It sends the segmentation request, evaluates the rules of
  ``wz_seg_checks`` and the G sum, and gives the status in ring order.

The fetch drives only the read channels of its ``axi_req_o`` and the writer
only the write channels, so a queue forms its system port as the OR of the
two.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Module
     - Parameter
     - Use
   * - ``wz_ring_fetch``
     - ``SLOTS``, ``DESC_W``, ``ID``, ``axi_req_t``, ``axi_rsp_t``
     - Job slots, descriptor bits (whole beats), AXI ID of the reads, system
       port structs
   * - ``wz_ring_regs``
     - ``PAGE``, ``ID_VALUE``, ``SLOT_IDX_W``, ``IRQ_W``, ``apb_req_t``,
       ``apb_rsp_t``
     - Offset of the page's ID register, its reset value, slot index bits (the
       busy count has one more), IRQ_STATUS bits
   * - ``wz_ring_cmpl``
     - ``ID``, ``axi_req_t``, ``axi_rsp_t``
     - AXI ID of the completion writes, system port structs
   * - ``wz_ring_slot``
     - ``desc_t``, ``info_t``, ``res_t``, ``ISSUE``, ``KEEP_FLAGS``
     - Descriptor fields, validation result, path result, jobs issued and
       done in ring order, abort and closing kept after the OKAY completion
   * - ``wz_ring_jobs``
     - ``SLOTS``, ``ISSUE``
     - Job slots, issue pointer, done intake and completion gate present
   * - ``wz_seg_val``
     - ``CFG``, ``SLOTS``, ``seg_req_t``, ``seg_rsp_t``
     - Lanes and block limit of the rules, job slots, segmentation port
       structs

Fetch
-----

A fetch starts when the page is running, DESC_HEAD differs from DESC_TAIL,
the slot DESC_HEAD mod SLOTS is free and DESC_HEAD - CMPL_TAIL is below the
ring size. ``fetch_o`` is high in that cycle, and the queue marks the slot
busy while the page advances DESC_HEAD. The read address
DESC_BASE + DESC_W / 8 (DESC_HEAD mod size) is registered, and the read is one
INCR burst of DESC_W / 128 beats. One read is outstanding at a time into a
reserved slot, so RREADY stays high from the address handshake to the last
beat and the read never holds the shared R channel.

Each beat is presented with its slot, its index and its data, and the queue
decodes its own fields from it in the same cycle. ``beat_err_o`` is the OR of
the error responses of the beats so far, so with ``beat_last_o`` it gives the
descriptor error. The stored and descriptor-error flags of a slot are cleared
by its fetch and set by its last beat, and ``stored_idx_o`` counts the
descriptors received, so validation can follow in ring order.

Registers
---------

The shared registers sit at the same offsets from the page base on every page
(0x000 uplink, 0x800 downlink, 0xC00 UCI). Any other offset of the page reads
``page_rdata_i``, which the page wrapper drives from ``page_addr_o``, and page
writes are seen on ``page_wr_o``. Every page has the completion level, DESC_ERR
and FATAL in bits 0 to 2 and REJECT in its top bit, and the wrapper drives the
bits between them (``irq_page_i``) from its own events. Read data and PREADY are registered in the setup phase, so PADDR never
reaches PRDATA or PREADY in the same cycle. A cause raised in the cycle of its
write-one-to-clear stays set. A completion write error sets HALTED and records
the ring index of the failed completion, and RESTART clears HALTED.

Slot lifecycle
--------------

Every queue keeps its table in one ``wz_ring_slot`` per slot, so the table
writes follow the same rules on every page.

.. list-table::
   :header-rows: 1

   * - Event
     - Write
   * - Fetch
     - State cleared, ``busy`` set, ``idx`` from DESC_HEAD, status OK,
       descriptor, validation result and path result cleared
   * - Descriptor beat
     - Descriptor replaced by the value the queue decodes in place from the
       slot's own descriptor, with tag 0 after a failed last beat
   * - Validation result
     - The queue's ``info_t`` (the segmentation result, the UCI code or the
       uplink block CRC and engine settings)
   * - Validation write
     - ``ready``, ``accepted`` for status OK, and the status
   * - Issue
     - ``issued`` (with ``ISSUE``)
   * - Result
     - The queue's ``res_t``, and ``done`` with ``ISSUE`` (the done record of
       the downlink and UCI paths, the stream flags of the uplink)
   * - Abort match
     - ``aborted``
   * - Completion start
     - ``closing``
   * - OKAY completion
     - ``busy``, ``ready``, ``accepted``, ``issued`` and ``done`` cleared,
       and ``aborted`` and ``closing`` too unless ``KEEP_FLAGS``

Later rows win when two events meet in one cycle. The uplink sets
``KEEP_FLAGS`` and leaves ``ISSUE`` off, because its units follow the slot
vectors and wz_out starts its completions.

``wz_ring_jobs`` matches an abort tag against every busy slot whose
descriptor is stored, that is not a descriptor error and that is neither
closing nor starting its completion in that cycle. The duplicate-tag compare
takes the busy, validated slots other than the one under validation, which
are exactly the older jobs. With ``ISSUE`` the issue pointer walks the ring
index, steps over a rejected job in one cycle and presents an accepted one
until it is taken. ``done_ready_o`` rises in the second cycle after reset. The
oldest job (CMPL_HEAD) may start its completion when it is validated, it is
rejected or has its done report, it is not closing and the page is not
halted.

``wz_seg_val`` steps through idle, segmentation request, response, check, sum,
status and write. A descriptor-error job goes from idle straight to the write.
The queue passes its own first failing rule, which is taken in the check
state beside the shared rules and ranks below them.

Assertions
----------

* AR held and stable until ARREADY, read data only while a read is
  outstanding, with the unit's ID and RLAST on the last beat, beats only for a
  busy slot not yet stored, at most one descriptor between fetch and store,
  read channel quiet in reset.
* PREADY only in the access phase, PSLVERR never, the setup phase followed by
  its access phase, the busy count equal to DESC_HEAD - CMPL_HEAD, never a
  completion both written and failed, PREADY and ``irq_o`` low in reset.
* AW and W held and stable until ready, W after AW, BREADY with a write
  outstanding, write responses with the unit's ID, no new record while a
  failed one waits.
* A slot validated only while busy, once per job, accepted only with status
  OK, issued only when accepted and done only when issued, and no write to a
  free slot. A job is never both rejected and a descriptor error.
* Issued jobs held and stable until taken, each once and only when accepted,
  done reports in ring order and only for issued jobs, completions in ring
  order, once and after the done report.
* The segmentation request held and stable until ready, validation only of a
  stored descriptor.

Verification
------------

The modules have no bench of their own. They are exercised through the
uplink, downlink and UCI queue benches (``dv/unit/jobq``, ``dv/unit/dlq``,
``dv/unit/ucq``) and the top-level tests that run rings. Mutant rows M16 and
M38 name lines of ``wz_ring_fetch``, and M65 to M72 lines of ``wz_ring_slot``,
``wz_ring_jobs`` and ``wz_seg_val``.
