wz_jobq
=======

wz_jobq owns the software side of the block. It fetches descriptors from the
ring, has them segmented by wz_seg, validates them and keeps the eight-slot job
table that every other unit reads. It also holds the registers, the ring
indices, the counters and the interrupt. The unit has two modules.

* ``wz_jobq`` holds the descriptor fetch, the validation sequencer, the job
  table and the abort compare.
* ``wz_jobq_regs`` is the APB register file with DESC_HEAD, CMPL_HEAD, the
  halt state, IRQ_STATUS, the counters and ``irq_o``.

Registers, descriptor and completion layouts follow the interface specification
and ``include/wz_regs.h``.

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
   * - ``job_table_o``
     - out
     - The eight ``wz_job_t`` entries, flops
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
the slot DESC_HEAD mod 8 is free, and DESC_HEAD - CMPL_TAIL is below the ring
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
  until ready.
* R beats arrive only while a read is outstanding, with ID 0 and RLAST on the
  fourth beat.
* No fetch into a busy slot, validation only of a stored descriptor.
* Completion start and done only for validated slots, stream flags only for
  busy slots.
* The busy slot count equals DESC_HEAD - CMPL_HEAD.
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
* counters, causes, set over clear and ``irq_o`` for CMPL and enabled causes.

With 256 lanes the jobs that need Zc 384 must fail BAD_ZC instead.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``dv/unit/jobq/run.sh``, 384 lanes
     - 319 passed, 0 failed
   * - ``dv/unit/jobq/run.sh``, 256 lanes
     - 319 passed, 0 failed
