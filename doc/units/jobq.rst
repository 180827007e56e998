wz_jobq
=======

wz_jobq owns the software side of the block. It fetches descriptors from the
rings, has them segmented by wz_seg, validates them and keeps the job table.
The table stays inside the unit. Other units see per-slot state vectors and
read the fields they need through one context read port each. wz_jobq also
holds the registers, the ring indices, the counters and the interrupt.

The unit runs in one of two modes. In in-order mode (MODE.DEADLINE 0) it
serves cell 0 and fetches straight into the table, as it always has. In
deadline mode it serves up to four cells: descriptors are fetched and
validated in staging entries, and a scheduler moves one staged job at a time
into the next slot and asks the stream source for its LLRs. Both paths fill
the same table in the same job sequence, so the units downstream do not see
the mode except through the slot state.

The unit has eight files of its own and uses the shared ring modules (see Ring
fetch and registers).

* ``wz_jobq`` holds the in-order fetch and validation, the slot state and the
  per-cell job counts, and switches the system port and wz_seg between the
  in-order path and the staging by mode.
* ``wz_jobq_stage`` is the staging of deadline mode: the fetch over the cells,
  the validation with the cell and deadline rules, the ordering keys, the late
  scan and abort of staged jobs, and the head of each cell.
* ``wz_jobq_sched`` holds the job sequence, the choice of the head that takes
  the next slot, the late scan of the table, the per-slot request state and
  the LLR request port.
* ``wz_jobq_table`` holds one table entry per slot, the context read ports and
  the same-page compare, and places ``wz_ring_jobs`` for the abort and
  duplicate-tag compares.
* ``wz_jobq_entry`` is one table entry. It decodes a descriptor beat in place
  from its own descriptor, so no slot reads another slot's descriptor, takes a
  staged job whole when one is loaded, and keeps the entry in a
  ``wz_ring_slot`` with ``KEEP_FLAGS`` set.
* ``wz_jobq_hmask`` keeps, per slot, the mask of older jobs in flight on the
  same HARQ page.
* ``wz_jobq_regs`` is the uplink register block. It places ``wz_ring_regs``
  with a page per cell (ring bases and indices, halt and restart, abort,
  IRQ_STATUS, CNT_DONE, CNT_REJECTED and ``irq_o``) beside the uplink
  settings (DTX_THRESH, TIMEOUT), the uplink counters and causes, MODE, the
  time base and each cell's SLACK, CNT_CMPL and CNT_MISS.
* ``wz_jobq_pkg`` holds the staged job type, the uplink checks, the choice of
  the code-block CRC and the decode of a descriptor beat, which both paths
  share.

Registers, descriptor and completion layouts follow the interface specification
and ``include/wz_regs.h``.

Slot count
----------

The number of job slots N is ``CFG.job_slots``. wz_top uses N = 8
(``NUM_SLOTS``), and the unit is laid out at N = 4 (``wz_jobq_pnr_top``). The
fetch takes the slot from the low bits of DESC_HEAD, so N must be 2, 4 or 8,
and any other value stops elaboration with an error. The table, the same-page
masks, ``wz_ring_fetch``, ``wz_ring_jobs`` and ``wz_seg_val`` are all built
for N slots.

The ports keep their ``NUM_SLOTS``-wide vectors and ``SLOT_W``-wide slot
numbers, so the rest of the block does not depend on N. A slot at or past N
has no entry and no flops. It is never busy, ready, accepted, aborted or
closing, its tag and its ``harq_wait`` bit are 0, and a context read of it
returns 0. The completion inputs must only name slots below N.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``apb_req_i`` / ``apb_rsp_o``
     - in / out
     - APB4 slave, no wait states after a setup phase, PSLVERR always 0
   * - ``axi_req_o`` / ``axi_rsp_i``
     - out / in
     - System port, AR and R only, the other channels are driven to 0
   * - ``seg_req_o`` / ``seg_req_valid_o`` / ``seg_req_ready_i``
     - out / out / in
     - Segmentation request of the job being validated
   * - ``seg_rsp_i`` / ``seg_rsp_valid_i`` / ``seg_rsp_ready_o``
     - in / in / out
     - Segmentation result, stored in the entry
   * - ``slots_o``
     - out
     - Per-slot state, ``wz_slot_state_t``
   * - ``tags_o``
     - out
     - The eight job tags, for beat tag matching in wz_ingress
   * - ``<p>_ctx_slot_i`` / ``<p>_ctx_o``
     - in / out
     - Context read ports, one per consumer (see below)
   * - ``regs_o``
     - out
     - DTX threshold, timeout, completion base and ring mask of each cell
       (cells 1 to 3 only in deadline mode), ``rings_running``,
       ``deadline_mode`` and ``time_now``
   * - ``ing_flags_i`` / ``ing_flags_valid_i``
     - in
     - Stream flags ORed into the entry of ``slot``
   * - ``events_i``
     - in
     - Single-cycle event pulses for counters and causes
   * - ``cmpl_start_slot_i`` / ``cmpl_start_valid_i``
     - in
     - wz_out has started the completion write of that slot
   * - ``cmpl_done_i`` / ``cmpl_done_valid_i``
     - in
     - Completion write response of that slot, ``ok`` for OKAY, ``miss`` for
       status DEADLINE or flag LATE
   * - ``m_llr_req_o`` / ``m_llr_rsp_i``
     - out / in
     - LLR requests and cancels in deadline mode (``llr_cmd_req_t``)
   * - ``ing_stream_i`` / ``ing_stream_valid_i``
     - in
     - Stream progress of a requested job from wz_ingress
   * - ``irq_o``
     - out
     - Registered interrupt level

Descriptor fetch
----------------

This section and the next describe the in-order path, which serves cell 0.
A fetch starts when the rings are running, DESC_HEAD differs from DESC_TAIL,
the slot DESC_HEAD mod N is free, and DESC_HEAD - CMPL_TAIL is below the ring
size. In that cycle the slot is cleared and marked busy with its ring index,
DESC_HEAD advances and the read address DESC_BASE + 64 (DESC_HEAD mod size) is
registered. The read is one INCR burst of four 16-byte beats with ID 0.

One read is outstanding at a time and RREADY stays high until its last beat.
Each beat is decoded straight into the descriptor fields of the entry, so the
next fetch can start in the cycle after the last beat, without waiting for
validation. When any beat returns SLVERR or DECERR the job is marked as a
descriptor error and its tag is cleared to 0. The deadline word of the
descriptor is not decoded on this path, so an in-order job has no deadline.

Deadline mode advances cell 0's DESC_HEAD and the job sequence without this
path. The in-order fetch and validation therefore count in their own
sequence, which is DESC_HEAD minus the staging fetches of cell 0, and their
slot numbers are offset by the number of staged moves. The fetch passes the
difference to ``wz_ring_fetch`` on ``ring_offset_i``, so the read address
still comes from DESC_HEAD. Both offsets stay 0 until deadline mode has run,
and the path is then exactly as before. After a return to in-order mode a
fetch still takes the slot of the job sequence, which is asserted.

Validation
----------

Jobs are validated in ring order, one at a time, by a small sequencer.

#. A descriptor-error job skips straight to the write with status DESC_ERR.
#. Otherwise the segmentation request is sent and the result is stored in the
   entry (361 cycles in wz_seg).
#. All checks are evaluated in parallel and registered, with the two products
   of the BAD_G check.
#. The sum of the products is compared with G.
#. The first failing check in table order gives the status.
#. The entry is written with ``ready``, ``accepted``, ``status``,
   ``cb_crc_sel``, ``offset`` and ``et_mode``.

Most checks compare descriptor fields with constants or with the segmentation
result. Three need a note.

* BAD_ZC also fails when wz_seg found no lifting size or Zc is above
  ``CFG.lanes``.
* BAD_G needs G mod (QM LAYERS) without a divider. We use the fact that the E
  values of all blocks add up to QM LAYERS G', so G is a whole number of groups
  exactly when N_E0 E0 + (C - N_E0) E1 equals G. G' < C shows as E0 = 0.
* DUP_TAG compares the tag with every busy, validated entry that is not a
  descriptor error. Validation is in order, so these are exactly the older
  jobs still in the table.

``cb_crc_sel`` is CRC24B when C > 1, CRC16 for CRC type 16, and CRC24A
otherwise (CRC type none included). A rejection raises REJECT and counts in
CNT_REJECTED. A descriptor error raises DESC_ERR and counts in CNT_REJECTED.

Staging
-------

In deadline mode ``wz_jobq_stage`` fetches and validates the jobs of every
cell before they take a slot. It has two entries per cell, rounded up to a
power of two (eight at four cells). Each cell keeps its entries in ring order
in a short queue, and the oldest one is the cell's head.

The fetch cell is chosen one cycle ahead, round robin from the cell after the
one fetched last, among the cells whose rings are running, whose DESC_HEAD
differs from DESC_TAIL, whose DESC_HEAD - CMPL_TAIL is below the ring size and
which hold fewer than two jobs in staging, fetching ones included. One
``wz_ring_fetch`` serves every cell. It counts in its own fetch sequence,
whose low bits name the entry, and gets the chosen cell's DESC_HEAD minus that
sequence on ``ring_offset_i``, so the read address is the cell's own. The
entry records the cell and the ring index, and the beats are decoded with the
deadline word.

Validation takes the entries in fetch order through ``wz_seg_val`` and the
uplink checks, as on the in-order path. Two rules follow the others, in this
order:

* BAD_CELL when tag bits [15:14] differ from the job's cell,
* BAD_DEADLINE when DEADLINE_VALID is set and DEADLINE minus TIME, as a
  signed number, is above 2^30. The compare is registered one cycle before
  the validation write.

DUP_TAG compares the tag with every validated job in the table that is not a
descriptor error, and with every other validated staged job. A staged
rejection or descriptor error raises REJECT or DESC_ERR and counts in
CNT_REJECTED, as on the in-order path.

The validation write stores the ordering key. It is DEADLINE for a job with a
deadline. Otherwise it is TIME plus the cell's SLACK, taken from the cycle
before the write, so the staging time of such a job is its validation time.

Staged jobs are scanned for lateness one entry per cycle, so each entry is
seen every eight cycles. An entry whose descriptor is stored, is not a
descriptor error and has a deadline with TIME minus DEADLINE zero or positive
gets its ``late`` bit, which stays set until the job moves. An ABORT write is
compared with every staged entry whose descriptor is stored and is not a
descriptor error, and a match sets the entry's ``aborted`` bit and counts as
found in ABORT_STATUS.

Scheduler
---------

``wz_jobq_sched`` counts the job sequence, which the in-order fetch and the
staged moves both advance. A head needs no stream when its status is not OK,
it is late or it is aborted. A head is a candidate when it is validated and
either needs no stream or no request is waiting. The candidates are ordered
pairwise:

#. A head that needs no stream goes before one that needs a stream.
#. Between two heads that need a stream, the key whose signed difference to
   the other is negative goes first.
#. Two heads that need no stream, or two with equal keys, go in round-robin
   order from the cell after the one that moved last.

The starting point of the round robin advances with every move, whichever
step chose it. The winner is registered, and a move is made when the same
cell has been chosen in two consecutive cycles, the slot of the next sequence
is free and the head still qualifies. The second cycle is needed because the
table compares the HARQ page of the chosen head one cycle ahead of its load.
The choice is dropped in the cycle after a move, because the moved cell then
has a new head, so a head moves at most once every three cycles.

At the move the slot of the next sequence takes the staged job whole: the
descriptor, the segmentation result, the status, the code-block CRC, the
offset, the ET mode and ``takes_beats``. An accepted job sets its HARQ mask in
the same cycle. The scheduler records the cell, the ring index and the
deadline of the slot and decides its request state:

.. list-table::
   :header-rows: 1

   * - Head at the move, first match
     - Slot state
   * - Aborted while staged, or found by an abort in the move cycle
     - ``abort``, no request
   * - Late
     - ``abort`` and ``dl_abort``, no request
   * - Rejected or descriptor error
     - No request
   * - Otherwise
     - ``requested``, and a request is queued for ``m_llr_req_o``

A rejected job with a deadline can thus enter its slot late, with ``abort``
and ``dl_abort`` set. A descriptor error is never found late.

A requested job waits for its stream from its move until wz_ingress reports
its first beat, until it is aborted, or until it leaves the table. While a
job waits, or while its request has not yet left on ``m_llr_req_o``, no head
that needs a stream is a candidate, so at most one requested job waits.

Late scan and cancels
---------------------

The table is scanned one slot per cycle, so each slot is seen every eight
cycles. In deadline mode a slot is found late when it is busy, holds an
accepted job with a deadline, is neither aborted nor closing, and TIME minus
DEADLINE is zero or positive. The scan raises the slot's abort together with
``dl_abort``. An ABORT write that finds the same slot in that cycle wins, and
the slot is aborted without ``dl_abort``. An abort raised by lateness is
never withdrawn, whatever TIME does later.

``m_llr_req_o`` is driven from one register that holds its word until TREADY.
A cancel is due for a busy slot whose request has left, that is aborted, not
yet cancelled and whose stream has not ended (no TLAST reported). The lowest
such slot is sent first, and a cancel goes ahead of a pending request, which
always belongs to a newer job. The word carries the tag in TDATA, the cell in
TDEST and TUSER 1 for a cancel. ``cancelled`` is set when the cancel is
loaded into the register.

Time base and mode
------------------

TIME advances by one every TIME_DIV + 1 cycles, and a write of TIME restarts
the divider. Both scans run every cycle against the current TIME, so they
need no strobe of its changes.

A MODE write is taken only while MODE.IDLE is set, which needs every cell's
RING_EN clear and no job of any cell in the block. A cell's job count is its
staged jobs, fetching ones included, plus its slots in the table, and it also
drives the IDLE bit of the cell's STATUS. A MODE write at any other time is
dropped and sets MODE_ERR. The fetch and the segmentation port follow the
mode, and the read data of the system port goes only to the path of the
current mode.

Slot state
----------

A slot holds the job whose job sequence is equal to the slot modulo N. Until
deadline mode has run, the sequence is the ring index of cell 0. Every vector
in ``slots_o`` has one bit per slot and is valid in the same cycle as the
table, so a consumer sees ``ready`` and ``harq_wait`` of a slot together.

.. list-table::
   :header-rows: 1

   * - Field
     - Set when
   * - ``busy``
     - The slot holds a job, from the fetch or load to the OKAY completion
   * - ``ready``
     - The job is validated
   * - ``accepted``
     - The job is validated with status OK
   * - ``abort``
     - An ABORT write matched the job, the late scan found it late, or it was
       loaded late or aborted
   * - ``closing``
     - wz_out has started the completion write
   * - ``lap``
     - Bit log2(N) of the job's sequence (bit 3 at eight slots)
   * - ``takes_beats``
     - The job is validated and its status is neither DESC_ERR nor DUP_TAG
   * - ``harq_wait``
     - An older accepted job on the same HARQ page is still in flight
   * - ``head``
     - Not per slot: the sequence of the next job to take a slot, so every
       job before it has one
   * - ``deadline_mode``
     - Not per slot: MODE.DEADLINE
   * - ``requested``
     - A request for the job's stream was decided when it was loaded
       (deadline mode)
   * - ``cancelled``
     - A cancel for the job has been issued on ``m_llr_req_o``
   * - ``dl_abort``
     - The abort was raised by the deadline, not by an ABORT write
   * - ``cell_id``
     - The job's cell, 0 in in-order mode

The sequence numbers of the jobs in flight differ by less than N.
``{lap, slot}`` is the sequence modulo 2N, so compared with the same low bits
of a sequence number it tells which job a slot holds, and the signed
difference of two such values orders two jobs. The lap bit tells a job from
the one N before it in the same slot. All vectors come straight from flops,
except ``takes_beats``, which is ``ready`` ANDed with a stored bit, and
``harq_wait``, which is an OR over one mask row. Stream flags from wz_ingress
carry the job's sequence and are applied only while the slot still holds
that job.

Each slot also keeps its cell and its ring index in that cell's rings. The
completion context carries both, and FATAL_INDEX takes the ring index of a
failed completion. In in-order mode the ring index is DESC_HEAD at the fetch.

Context reads
-------------

A consumer drives a slot on its ``ctx_slot`` port in cycle t and gets the
context of that slot, as the table stood in cycle t, from a register in cycle
t+1. Each port has its own register and its own mux over the slots of the
fields it carries. The registers are reset to 0.

.. list-table::
   :header-rows: 1

   * - Consumer
     - wz_jobq ports
     - Type
   * - wz_ingress, policing of the current job
     - ``ing_ctx_slot_i``, ``ing_ctx_o``
     - ``wz_ing_ctx_t``
   * - wz_ingress, block packer
     - ``pack_ctx_slot_i``, ``pack_ctx_o``
     - ``wz_ing_ctx_t``
   * - wz_rr
     - ``rr_ctx_slot_i``, ``rr_ctx_o``
     - ``wz_rr_ctx_t``
   * - wz_dispatch
     - ``disp_ctx_slot_i``, ``disp_ctx_o``
     - ``wz_disp_ctx_t``
   * - wz_harq
     - ``harq_ctx_slot_i``, ``harq_ctx_o``
     - ``wz_harq_ctx_t``
   * - wz_engine, one per engine
     - ``eng_ctx_slot_i[e]``, ``eng_ctx_o[e]``
     - ``wz_eng_ctx_t``
   * - wz_out, job start
     - ``out_ctx_slot_i``, ``out_ctx_o``
     - ``wz_out_ctx_t``
   * - wz_out, completion
     - ``cmpl_ctx_slot_i``, ``cmpl_ctx_o``
     - ``wz_cmpl_ctx_t``

The engine ports are unpacked arrays sized by ``CFG.engines``. The fields are
copied from the entry without further logic, except ``crc_en`` and
``crc_none`` (CRC type is not none, or is none) and the HARQ ``page``, which is
bits 47 to 12 of the HARQ base.

The completion port is the one exception to "as the table stood in cycle t".
It also carries a stream flag that arrives in cycle t for the job it reads,
which the entry only holds from cycle t+1. wz_out forms the record from this
read at the earliest two cycles after the job's last write response, so an
OVERRUN flag from a beat taken before that response reaches the record.

Same-page wait
--------------

Two jobs on the same 4 KB HARQ page must not overlap their HARQ accesses, so
the newer one waits until the older one has completed. wz_jobq_hmask keeps one
N-bit mask per slot, and ``harq_wait[s]`` is the OR of mask row s ANDed with
``busy``. Rows and columns at or past N are 0.

* Row s is written when validation accepts job s. Bit j is set when slot j is
  busy, accepted, on the same page, and not completing with OKAY in that
  cycle. Validation is in ring order, so these are exactly the older accepted
  jobs. A rejected or descriptor-error job makes no HARQ access, so it neither
  waits nor is waited on, and the HARQ base of a descriptor-error job may not
  have been read at all.
* Column j is cleared in every row when slot j completes with OKAY and when
  slot j is fetched again. Row j is cleared at the same time.

A job completing in the cycle of the write is left out because its column
clear in that cycle cannot see the new bit. The fetch clear cannot find a set
bit in normal operation, since a slot is only fetched after its OKAY
completion. It is kept so that the mask of a new job never inherits a stale
column.

The page compare is registered every cycle against the descriptor of the slot
under validation. At the write it holds the value of the cycle before, which
is the same job and the same pages for every slot that is still validated.

Completion and halt
-------------------

``cmpl_start_valid_i`` sets ``closing`` in the entry. A ``cmpl_done`` with
``ok`` frees the slot and advances the CMPL_HEAD and CNT_CMPL of the slot's
cell and CNT_DONE. With ``miss`` it also advances the cell's CNT_MISS and sets
its MISS cause. Without ``ok`` the rings of every cell halt, FATAL is raised,
FATAL_INDEX takes the job's ring index and FATAL_CELL its cell. The entry
stays busy, and wz_out writes the completion again after RESTART. While halted
no descriptor is fetched for any cell and ``rings_running`` is low.
``rings_running`` does not follow RING_EN, because fetched jobs must still
complete.

Abort
-----

A write to ABORT with bit 31 set compares the tag with every busy entry whose
descriptor has arrived, in the cycle of the write. Every matching entry that is
not closing gets ``abort`` set, and ABORT_STATUS becomes 1. When nothing
matches, or only closing entries match, ABORT_STATUS becomes 2. A
``cmpl_start`` in the same cycle as the write counts as closing. The abort bit
is never cleared until the slot is fetched or loaded again. In deadline mode
the same write also searches the staged jobs (see Staging), and a match there
counts as found as well.

Registers
---------

APB read data is taken from the register mux in the setup phase and returned
in the access phase. PREADY is a flop set by the setup phase, so PREADY and
PRDATA never depend on an APB input in the same cycle, and an access that
starts in the first cycle after release completes normally. An access phase
without a setup phase before it (the setup fell in reset) completes after one
wait state, and a write takes effect only in the cycle that PREADY is high.

Cell k's registers sit in the page at 0x100 k. ``wz_ring_regs`` holds the
ring registers of each page and the registers common to all cells in page 0.
``wz_jobq_regs`` adds SLACK, CNT_CMPL and CNT_MISS to every cell page, and
DTX_THRESH, TIMEOUT, the uplink counters, MODE, TIME, TIME_DIV, FATAL_CELL and
the causes above REJECT (MODE_ERR and the four MISS bits) to page 0 only. The
offsets of page-0 registers read 0 in pages 1 to 3, and writes to them are
ignored. In in-order mode only cell 0's completion base and ring mask are
passed to the other units.

The interface specification leaves a few readback details open, and we chose
the following.

* Address bits that the map ignores (DESC_BASE_LO [5:0], CMPL_BASE_LO [4:0])
  read as 0.
* RING_LOG2 reads back the written value, and the ring size uses 1 for 0 or
  values above 12.
* IRQ_ENABLE bit 0 reads as 0, the completion interrupt is enabled by
  CTRL.CMPL_IE.
* ABORT_STATUS is updated in the cycle of the ABORT write, so the next read
  sees it.
* ``irq_o`` is registered and follows IRQ_STATUS one cycle later.

An event in the cycle of a write-one-to-clear of the same cause leaves the
cause set. CMPL_TAIL and a completion in the same cycle both take effect.

Assertions
----------

* AR held and stable until ARREADY, segmentation request held and stable
  until ready (AR in ``wz_ring_fetch``).
* R beats arrive only while a read is outstanding, with ID 0 and RLAST on the
  fourth beat, and only for a busy slot (``wz_ring_fetch``).
* Validation only of a stored descriptor.
* Completion start and done only for validated slots, stream flags only for
  busy slots.
* The busy slot count equals DESC_HEAD - CMPL_HEAD.
* A set mask bit names a busy job that is older than the owner of the row, no
  slot waits on itself, the mask of a free slot is 0, and a row is only
  written for a busy slot that is not yet validated.
* A fetch takes slot DESC_HEAD mod N, validation names a slot below N, a busy
  entry holds a ring index equal to its slot modulo N, and no slot at or past N
  is ever in use or has a tag.
* PREADY only in the access phase, PSLVERR never, the APB setup phase is
  followed by its access phase.
* MODE changes only while the block is idle, and no staging fetch, move or
  request word happens in in-order mode.
* Every staged job takes exactly one slot, a moved job holds its slot with
  its ring index in the next cycle, and no two moves fall in consecutive
  cycles or into a busy slot.
* While a head is eligible and the next slot is free, a head moves within
  four cycles.
* A cell's staged jobs are in ring order, and its moves take consecutive ring
  indices.
* At most one requested job waits for its stream when a request is queued,
  and the request word is held and stable until TREADY.
* In in-order mode the fetch takes the slot of the job sequence, and the
  sequence equals DESC_HEAD until deadline mode has run.

Verification
------------

``dv/unit/jobq/run.sh`` builds a directed testbench with wz_seg attached at 384
lanes and at 256 lanes. The bench has an APB master task, an AXI read slave
that serves descriptors written from the interface specification with random
ARREADY and beat gaps, and tasks for the completion side. Expected values come
from the specification. It covers:

* reset values, access widths, read-only writes, unmapped reads and an access
  that starts in the first cycle after reset,
* doorbell, RING_EN gating, back-to-back fetches and their addresses,
* every validation status, precedence between two failing checks, DUP_TAG and
  DESC_ERR from SLVERR,
* completion with OKAY and with an error, HALTED, FATAL_INDEX and RESTART,
* the completion-ring gate on DESC_HEAD - CMPL_TAIL,
* abort found, repeated, not found and ignored while closing,
* counters, causes, set over clear and ``irq_o`` for CMPL and enabled causes,
* every context port against the fields of job 0 (BG1, TBS 4000, Zc 192),
* stream flags ORed into the entry, a late flag of a departed job dropped, and
  a completion read at the edge of a flag write that already carries it,
* ``takes_beats`` low for DUP_TAG and DESC_ERR jobs,
* the same-page wait of three jobs on one page and one on the next, its
  release on completion, a job validated in the cycle that the older job
  on its page completes, and a rejected and a descriptor-error job on the
  page of a later job, which take no mask and are not waited on.

Three checks run in every cycle. Every context port reads a random slot and is
compared one cycle later with the entry as it stood in the cycle of the read,
the completion port with the stream flag of that cycle added.
The slot vectors and tags are compared with the entries. A model of the mask
rules, fed with the slot vectors, the completion input and the pages of the
placed descriptors, gives the expected masks and ``harq_wait``. A second,
standalone wz_jobq_hmask is driven directly to check the column clear on
fetch, which the queue itself cannot reach, beside a rejected slot on the
page.

With 256 lanes the jobs that need Zc 384 must fail BAD_ZC instead.

The bench also runs at four slots (``JOB_SLOTS=4``), where the same cases run
with the slot taken modulo four. Further cases run at both counts: a full
table with the fetch stopped on a busy slot and a tag reused once its job has
left, an abort across a lap, a same-page chain across a reused slot, and
several laps over two pages with every fifth job rejected. Every cycle the
bench checks that each busy slot holds the ring index and lap bit of its
fetch, and that the slots past the count stay idle with zero tags, entries
and mask rows and columns.

A deadline-mode sequence runs at every slot count, with the bench standing in
for the LLR source and for wz_out. It checks:

* the cell page registers after reset and after writes, the read-only
  completion levels of cells 1 to 3, MODE refused while a cell is enabled
  (MODE_ERR and its interrupt), and TIME with TIME_DIV 3, 9 and a write,
* the fetch round robin over four cells, BAD_CELL, DUP_TAG against a staged
  job, BAD_DEADLINE, the key of a job without a deadline, and the
  scheduler's choices against a model while one requested stream is held,
* a job that becomes late in its slot after a TIME write, with the late scan
  and the cancel within their bounds, CNT_MISS and the MISS cause, and a job
  late before it moves, which enters aborted without a request,
* an abort of a staged job, of a requested job with its cancel, and an ABORT
  write in the cycle the late scan finds the same job, which keeps the
  software cause,
* a completion write error of cell 2 that halts every cell, FATAL_CELL and
  FATAL_INDEX, and the per-cell counts after RESTART,
* a return to in-order mode, where cell 0's jobs again take slots in the job
  sequence with no request and no deadline abort.

Monitors check in every cycle that at most one requested job waits for its
stream when a request leaves, and the time from a staged descriptor's last
read beat to its validation, against the 400-cycle staging bound. The worst
case seen is 368 cycles.

The proof ``dv/formal/hmask`` places wz_jobq_hmask in an abstract ring with
in-order fetch and validation and completions in any order. It proves with
PDR, unbounded, that every set bit names a busy, older, accepted job, that only
an accepted job has a mask, that no slot waits on itself, that a free slot has
an empty mask and that ``wait_o`` is the OR of the row. Each validation in the
harness accepts or rejects its job freely. The same harness runs in the random
simulation of ``dv/formal/run.sh``.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``dv/unit/jobq/run.sh``, 384 lanes, eight slots
     - 2085 passed, 0 failed
   * - ``dv/unit/jobq/run.sh``, 256 lanes, eight slots
     - 2085 passed, 0 failed
   * - ``dv/unit/jobq/run.sh``, 384 lanes, four slots
     - 1378 passed, 0 failed
   * - ``dv/formal/hmask``, abc pdr
     - PASS, unbounded
