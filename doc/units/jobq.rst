wz_jobq
=======

wz_jobq owns the software side of the block. It fetches descriptors from the
ring, has them segmented by wz_seg, validates them and keeps the job table. The
table stays inside the unit. Other units see per-slot state vectors and read
the fields they need through one context read port each. wz_jobq also holds the
registers, the ring indices, the counters and the interrupt. The unit has five
modules of its own and uses the shared ring modules (see Ring fetch and
registers).

* ``wz_jobq`` holds the uplink rules, the slot state and the validation
  sequencer ``wz_seg_val``, and takes its descriptors from ``wz_ring_fetch``.
* ``wz_jobq_table`` holds one table entry per slot, the context read ports and
  the same-page compare, and places ``wz_ring_jobs`` for the abort and
  duplicate-tag compares.
* ``wz_jobq_entry`` is one table entry. It decodes a descriptor beat in place
  from its own descriptor, so no slot reads another slot's descriptor, and
  keeps the entry in a ``wz_ring_slot`` with ``KEEP_FLAGS`` set.
* ``wz_jobq_hmask`` keeps, per slot, the mask of older jobs in flight on the
  same HARQ page.
* ``wz_jobq_regs`` is the uplink page. It places ``wz_ring_regs`` (ring
  bases and indices, halt and restart, abort, IRQ_STATUS, CNT_DONE,
  CNT_REJECTED and ``irq_o``) beside the uplink settings (DTX_THRESH,
  TIMEOUT), the uplink counters and the uplink causes.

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
     - DTX threshold, timeout, completion base, ring mask, ``rings_running``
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
     - Completion write response of that slot, ``ok`` for OKAY
   * - ``irq_o``
     - out
     - Registered interrupt level

Descriptor fetch
----------------

A fetch starts when the rings are running, DESC_HEAD differs from DESC_TAIL,
the slot DESC_HEAD mod N is free, and DESC_HEAD - CMPL_TAIL is below the ring
size. In that cycle the slot is cleared and marked busy with its ring index,
DESC_HEAD advances and the read address DESC_BASE + 64 (DESC_HEAD mod size) is
registered. The read is one INCR burst of four 16-byte beats with ID 0.

One read is outstanding at a time and RREADY stays high until its last beat.
Each beat is decoded straight into the descriptor fields of the entry, so the
next fetch can start in the cycle after the last beat, without waiting for
validation. When any beat returns SLVERR or DECERR the job is marked as a
descriptor error and its tag is cleared to 0.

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

Slot state
----------

A slot holds the job whose ring index is equal to the slot modulo N. Every
vector in ``slots_o`` has one bit per slot and is valid in the same cycle as
the table, so a consumer sees ``ready`` and ``harq_wait`` of a slot together.

.. list-table::
   :header-rows: 1

   * - Field
     - Set when
   * - ``busy``
     - The slot holds a job, from the fetch to the OKAY completion
   * - ``ready``
     - The job is validated
   * - ``accepted``
     - The job is validated with status OK
   * - ``abort``
     - An ABORT write matched the job
   * - ``closing``
     - wz_out has started the completion write
   * - ``lap``
     - Bit log2(N) of the job's ring index (bit 3 at eight slots)
   * - ``takes_beats``
     - The job is validated and its status is neither DESC_ERR nor DUP_TAG
   * - ``harq_wait``
     - An older accepted job on the same HARQ page is still in flight
   * - ``head``
     - Not per slot: the ring index of the next fetch (DESC_HEAD), so every
       job before it has been fetched

The ring indices of the jobs in flight differ by less than N. ``{lap, slot}``
is the ring index modulo 2N, so compared with the same low bits of a sequence
number it tells which job a slot holds, and the signed difference of two such
values orders two jobs. The lap bit tells a job from the one N before it in the
same slot. All vectors come straight from flops, except ``takes_beats``, which
is ``ready`` ANDed with a stored bit, and ``harq_wait``, which is an OR over
one mask row.
Stream flags from wz_ingress carry the job's ring index and are applied only
while the slot still holds that job.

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
``ok`` frees the slot and advances CMPL_HEAD and CNT_DONE. Without ``ok`` the
rings halt, FATAL is raised and FATAL_INDEX takes the job's index. The entry
stays busy, and wz_out writes the completion again after RESTART. While halted
no descriptor is fetched and ``rings_running`` is low. ``rings_running`` does
not follow RING_EN, because fetched jobs must still complete.

Abort
-----

A write to ABORT with bit 31 set compares the tag with every busy entry whose
descriptor has arrived, in the cycle of the write. Every matching entry that is
not closing gets ``abort`` set, and ABORT_STATUS becomes 1. When nothing
matches, or only closing entries match, ABORT_STATUS becomes 2. A
``cmpl_start`` in the same cycle as the write counts as closing. The abort bit
is never cleared until the slot is fetched again.

Registers
---------

APB read data is taken from the register mux in the setup phase and returned
in the access phase. PREADY is a flop set by the setup phase, so PREADY and
PRDATA never depend on an APB input in the same cycle, and an access that
starts in the first cycle after release completes normally. An access phase
without a setup phase before it (the setup fell in reset) completes after one
wait state, and a write takes effect only in the cycle that PREADY is high. The interface specification leaves a few readback details open, and
we chose the following.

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
     - 1728 passed, 0 failed
   * - ``dv/unit/jobq/run.sh``, 256 lanes, eight slots
     - 1728 passed, 0 failed
   * - ``dv/unit/jobq/run.sh``, 384 lanes, four slots
     - 1021 passed, 0 failed
   * - ``dv/formal/hmask``, abc pdr
     - PASS, unbounded
