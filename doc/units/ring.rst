Ring fetch and registers
========================

The uplink, downlink and UCI queues run their descriptor rings by the same
rules, so the parts that do not depend on the descriptor layout live once in
``rtl/common``. Each queue keeps its own descriptor field decode, validation
rules, completion record, context ports and page-specific registers. The
downlink and UCI queues place the whole ring as one ``wz_ring_queue``. The
uplink queue places the parts itself, because wz_out writes its completions.

* ``wz_ring_queue`` is the ring core of the downlink and UCI queues. It joins
  the fetch, one ``wz_ring_slot`` per slot, ``wz_ring_jobs`` and
  ``wz_ring_cmpl``, forms the completion address and merges the system port.
* ``wz_ring_fetch`` compares the doorbell, issues the descriptor read, counts
  its beats, gathers the read error and records which slots hold a stored
  descriptor.
* ``wz_ring_regs`` is the register structure of a queue's ring pages: the APB
  slave, the ring bases and indices of each cell, halt and restart, the abort
  request, IRQ_STATUS and IRQ_ENABLE, CNT_DONE, CNT_REJECTED and the
  interrupt. It raises the DESC_ERR, FATAL and REJECT causes itself. The
  uplink has a page per cell, the downlink and UCI queues one page each.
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
only the write channels, so ``wz_ring_queue`` forms the system port as the OR
of the two.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Module
     - Parameter
     - Use
   * - ``wz_ring_queue``
     - ``SLOTS``, ``ID``, ``desc_t``, ``info_t``, ``res_t``, ``axi_req_t``,
       ``axi_rsp_t``
     - Job slots, AXI ID of the reads and completion writes, descriptor
       fields, validation result, done report, system port structs
   * - ``wz_ring_fetch``
     - ``SLOTS``, ``DESC_W``, ``ID``, ``axi_req_t``, ``axi_rsp_t``
     - Job slots, descriptor bits (whole beats), AXI ID of the reads, system
       port structs
   * - ``wz_ring_regs``
     - ``PAGE``, ``ID_VALUE``, ``SLOT_IDX_W``, ``IRQ_W``, ``CELLS``,
       ``apb_req_t``, ``apb_rsp_t``
     - Offset of the first page's ID register, its reset value, slot index
       bits (the busy count has one more), IRQ_STATUS bits, ring pages (1 for
       the downlink and UCI, the configured cell count for the uplink)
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
INCR burst of DESC_W / 128 beats. A caller whose ring index differs from
DESC_HEAD gives the difference on ``ring_offset_i``, which is added before the
mask and is 0 when left open. One read is outstanding at a time into a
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

The registers of ``wz_ring_regs`` sit at the same offsets from the page base
in every queue (0x000 uplink, 0x800 downlink, 0xC00 UCI). Any other offset of
the page reads ``page_rdata_i``, which the page wrapper drives from
``page_addr_o``, and page writes are seen on ``page_wr_o``. Every page has the
completion level, DESC_ERR and FATAL in bits 0 to 2 and REJECT in its top bit,
and the wrapper drives the bits between them (``irq_page_i``) from its own
events. Read data and PREADY are registered in the setup phase, so PADDR never
reaches PRDATA or PREADY in the same cycle. A cause raised in the cycle of its
write-one-to-clear stays set. A completion write error sets HALTED and records
the ring index of the failed completion, and RESTART clears HALTED.

With ``CELLS`` above 1 the page repeats every 0x100 from ``PAGE``, once per
cell. The ring registers of a cell sit at the same offsets in its own page,
and the registers common to all cells only in the first page:

.. list-table::
   :header-rows: 1

   * - Placed
     - Registers
   * - Per cell
     - CTRL, STATUS, DESC_BASE_LO, DESC_BASE_HI, RING_LOG2, DESC_TAIL,
       DESC_HEAD, CMPL_BASE_LO, CMPL_BASE_HI, CMPL_HEAD, CMPL_TAIL
   * - First page only
     - ID, RESTART, IRQ_STATUS, IRQ_ENABLE, FATAL_INDEX, ABORT, ABORT_STATUS,
       CNT_DONE, CNT_REJECTED

In pages 1 and up the offsets of the common registers also read
``page_rdata_i``, and writes to them reach only ``page_wr_o``, so the page
wrapper decides what they read. Cell 0's STATUS keeps its fields with the busy count. The
STATUS of a higher cell has RUNNING, HALTED and IDLE only, where IDLE means
that the cell's busy count is zero.

HALTED is one bit for every cell. A completion write error of any cell stops
the fetches of all of them, because a cell runs only while its RING_EN is set
and HALTED is clear. IRQ_STATUS returns the completion level of cell k above 0
in bit 12 + k, beside cell 0's in bit 0, and ``irq_o`` is the registered OR
of every cell's level with its own CMPL_IE and of the enabled causes.
CNT_DONE counts the OKAY completions of every cell, which arrive one at a
time.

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

Ring core
---------

``wz_ring_queue`` holds everything between the register page and the fields
that are the queue's own. The queue keeps its beat decode, its validation
sequencer and its completion record, and connects them through these groups:

.. list-table::
   :header-rows: 1

   * - Group
     - Ports
     - Use
   * - Register page
     - ``running_i``, ``halted_i``, ``desc_base_i``, ``cmpl_base_i``,
       ``ring_mask_i``, the four indices, ``fetch_o``, ``cmpl_start_o``,
       ``cmpl_ok_o``, ``cmpl_fail_o``, ``busy_o``, ``busy_count_o``, the
       abort request and ``abort_found_o``
     - Ring state from ``wz_ring_regs`` and the events that move it
   * - Descriptor beats
     - ``beat_idx_o``, ``beat_data_o``, ``beat_failed_o``, ``beat_desc_i``,
       ``stored_o``, ``desc_err_o``, ``stored_idx_o``
     - Each beat goes out with its index and comes back as every slot's
       descriptor with the beat merged in. Only the slot of the beat takes it.
   * - Validation
     - ``val_slot_i``, ``tags_i``, ``dup_tag_o``, ``info_valid_i``,
       ``info_data_i``, ``val_write_i``, ``val_status_i``
     - Slot under validation, duplicate-tag compare, validation result and
       status write
   * - Issue and done
     - ``issue_valid_o``, ``issue_ready_i``, ``issue_slot_o``,
       ``issue_idx_o``, ``done_valid_i``, ``done_slot_i``, ``done_data_i``,
       ``done_ready_o``
     - Accepted jobs in ring order to the path, and their done reports
   * - Slots
     - ``record_i``, ``state_o``, ``desc_o``, ``info_o``, ``res_o``
     - Record of the slot at CMPL_HEAD, and the slot contents the queue reads
   * - System port
     - ``axi_req_o``, ``axi_rsp_i``
     - Descriptor reads and completion writes with the queue's ID

The slots are built with ``ISSUE`` set and ``KEEP_FLAGS`` clear. The
completion gate of ``wz_ring_jobs`` starts the writer, the start closes the
slot at CMPL_HEAD and the OKAY response frees it. The address
CMPL_BASE + 32 (CMPL_HEAD mod size) is formed from the page in every cycle,
and the writer takes it again when HALTED clears, so a record written again
after RESTART goes to the base programmed by then.

Assertions
----------

* AR held and stable until ARREADY, read data only while a read is
  outstanding, with the unit's ID and RLAST on the last beat, beats only for a
  busy slot not yet stored, at most one descriptor between fetch and store,
  read channel quiet in reset.
* PREADY only in the access phase, PSLVERR never, the setup phase followed by
  its access phase, the busy count of each cell equal to its DESC_HEAD -
  CMPL_HEAD, at most one cell's completion per cycle and never one both
  written and failed, PREADY and ``irq_o`` low in reset.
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
* In ``wz_ring_queue``, completion responses only for a closing job, and the
  fetch and the writer never driving the same bit of the system port.

Verification
------------

The modules have no bench of their own. They are exercised through the
uplink, downlink and UCI queue benches (``dv/unit/jobq``, ``dv/unit/dlq``,
``dv/unit/ucq``) and the top-level tests that run rings. ``wz_ring_queue`` is
covered by the downlink and UCI benches. The uplink bench covers the cell
pages: reset values on every page, writes kept per page and ignored at the
shared offsets of pages 1 and up, and the completion level of each higher
cell with and without its CMPL_IE. Mutant rows M16 and
M38 name lines of ``wz_ring_fetch``, and M65 to M72 lines of ``wz_ring_slot``,
``wz_ring_jobs`` and ``wz_seg_val``.
