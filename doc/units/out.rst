Output unit
===========

wz_out collects the decoded blocks, puts them back in global block order,
assembles each transport block, checks its CRC and writes the hard bits, one
report per block and the job's completion record on the AW, W and B channels
of the system port. Each completion goes to the completion ring of the job's
cell. The unit has six files:

* ``wz_out`` walks the jobs and blocks in order, packs the payloads and runs
  the TB CRC.
* ``wz_out_blk`` forms the report of the block being walked and folds its
  outcome into the job summary.
* ``wz_out_rob`` holds the reorder buffer and the result of each entry.
* ``wz_out_wr`` is the write engine with the burst generator, AW and W issue
  and the response tracker.
* ``wz_out_cmpl`` tracks the writes of each job and writes the completions.
* ``wz_out_pkg`` holds the types they share.

Data flow
---------

The reorder buffer is one ``wz_ram_1r1w`` of 8 entries by 22 columns of
``CFG.lanes`` bits (176 words). The two engines' hard-bit words are arbitrated
round-robin into a registered write port. Results and HARQ outcomes are stored
in flops, so ``res_ready_o`` and ``harq_done_ready_o`` are high out of reset.
An entry is complete when both have arrived.

The walker keeps its own 16-bit job sequence. Job ``seq`` sits in slot
``seq`` mod 8, and the walker takes it once that slot is busy and ready and its
``lap`` bit equals bit 3 of ``seq``. The lap bit tells the job from the one
eight before it, which can still hold the slot while its completion record is
written. The parameters of the job are latched from ``ctx_i`` (see Job context
below). A rejected job goes straight to the completion queue. For an accepted job it takes the next reorder entries in
order, one per block, and reads columns 0, 1, ... of each entry. Column c gives
min(Zc, K' - L_CB - c Zc) bits, so exactly the payload of the block is read. A
block that was not decoded is read the same way and its bits are replaced by
zeros. Once the last column read of an entry is issued, the entry is released
(``rob_release_o``) in the same cycle in which its 16-byte report is queued for
RPT_ADDR + 16 r.

``wz_out_blk`` is combinational. From the entry's result and HARQ outcome it
builds the report (iterations, SYN_OK, CRC_OK, the eight block flags, the
block index, SAT_CNT, MAG_SUM and E_r) and decides whether the block passes.
It also gives the job summary with the block included: all blocks passed, the
largest iteration count, the failed-block count, and an OR over the blocks
of DTX, PRIOR_ABSENT, HARQ_INTEGRITY, HARQ_WR_ERR, NO_DATA and "not decoded".
The walker stores the summary when the report is queued and hands it to the
completion stage after the last block.

The read data passes a four-entry FIFO (reads are issued on credit) into a
``wz_bitpack`` from ``CFG.lanes`` to 128 bits. The last chunk of the TB carries
``in_last_i``, so every TB starts on a fresh beat. Each beat is fed to a
``wz_crc`` with CRC24A and then to a 32-beat FIFO in the write engine.

Writes
------

The write engine loads one TB at a time (OUT_ADDR and B) and cuts it into INCR
bursts that end at the next 256-byte boundary or at the end of the TB, so no
burst passes 4 KB. A data burst is started only when all its beats are in the
beat FIFO, so W never waits on the decoder in the middle of a burst. Bytes are
written with bit t of the TB at bit 7 - (t mod 8) of its byte, and the last
beat of the TB enables only the bytes of the TB.

Three sources share AW and W, in this priority: the completion, the head
report, and the next data burst. A transaction is issued on AW as soon as AW is
free, and its beat count and kind go to a two-entry queue that drives W in the
same order. AW can therefore run up to two transactions ahead of W, which keeps
W busy with slaves that raise WREADY only once they hold an address. The queue,
the W beat counter and the byte mirror are the common ``wz_w_issue``, which the
UCI and downlink write stages use too. Report and completion beats bypass the
mirror, and the second completion beat is the last of its transaction. Beats of
a data burst are reserved in the beat FIFO when its address is issued, and only
one report may have an address without its data. Every write uses ID 1, so
responses return in issue order, and a 16-entry FIFO of {slot, kind} gives the
owner of each B response. BREADY is high out of reset. At most 16 writes are
outstanding.

The W beats of a completion whose LATE flag is still open are held for one
cycle, the first cycle of its AWVALID, because the flag is decided in that
cycle and goes into the first beat. This applies only in deadline mode, to a
job with a deadline, on the first attempt. The system-port arbiter takes W
only from the cycle after it grants the AW, so the hold costs no W cycle
there.

Completion
----------

For each job slot the unit keeps the number of hard-bit and report writes
outstanding, flags for "last data burst issued", "last report issued", "error
response seen" and the TB CRC result. The completion of the job at the head of
the completion queue is started when, for an accepted job, both flags are set,
nothing is outstanding and the CRC result is in, and in every case when
``regs_i.rings_running`` is high. ``cmpl_start_valid_o`` pulses once, in the
cycle the record is built. HARQ outcomes need no tracking here, because an
entry is only read after its ``harq_done``.

The record goes to the ring of the job's cell, at
``cmpl_base[cell] + 32 (ring_idx & ring_mask[cell])``, as one two-beat burst.
The cell and the ring index are latched with the record from the completion
context. In in-order mode every job is in cell 0 and its ring index is its
sequence number, which gives the address of the single ring. The B response
is reported on ``cmpl_done_o``. After an error response the unit waits until
``rings_running`` has gone low and high again (RESTART) and writes the same
record again. The address is formed anew for the retry, so a CMPL_BASE that
software changed while halted is used.

Status follows the precedence of the interface specification:

.. list-table::
   :header-rows: 1

   * - Condition
     - Status
   * - Job status from the context is not OK
     - That status (DESC_ERR or a validation code)
   * - Abort bit set, ``dl_abort`` clear
     - ABORTED
   * - ``dl_abort`` set and some block not decoded
     - DEADLINE
   * - Error response on a hard-bit or report write
     - OUTPUT_ERR
   * - TB does not pass
     - DECODE_FAIL
   * - Otherwise
     - OK

"Not decoded" is the block's ``decoded`` bit clear, which is the case for a
block stopped by an abort and also for a DTX block, which the engine never
decodes. A job with a DTX block therefore completes with DEADLINE once its
deadline has aborted it. A job whose deadline abort found every block already
decoded keeps its own status. ABORT_SEEN is the slot's abort bit, which a
deadline abort sets as well, so the flag shows either cause, on rejected jobs
too.

LATE is open for a job when deadline mode is on, the context has a valid
deadline and the status is not DEADLINE. The flag is decided in the cycle
after the write engine takes the record, which is the first cycle of its
AWVALID. It is set when TIME minus DEADLINE, taken as a signed 32-bit number,
is zero or positive in that cycle. The decision is written into the held
record and closes the flag, so the rewrite after RESTART carries the first
attempt's decision whatever TIME has done meanwhile. ``cmpl_done_o.miss`` is
set for status DEADLINE or LATE, and the job queue counts misses from it.

Note the following derived values:

* A block passes when CRC_OK is set, or for CRC type none when SYN_OK is set
  and NO_DATA is not.
* The TB passes when every block passes and, for C > 1, the CRC24A remainder of
  the B bits is zero. TB_CRC_OK reports this for accepted jobs.
* C in the record is 0 for DESC_ERR, BAD_CRC_TYPE and BAD_TBS. TAG and COOKIE
  are 0 for DESC_ERR.
* Rejected jobs carry only ABORT_SEEN and LATE among the flags, and zero
  iterations and failed-block count.

``out_err_o`` pulses once for the first error response on a job's hard-bit or
report writes, and ``blk_fail_o`` once per block that did not pass.

Job context
-----------

The job table stays in wz_jobq. The unit reads the slot state on ``slots_i``
and two context ports, each answered one cycle after the slot is driven.

* The walker reads ``wz_out_ctx_t`` (C, CRC type none, K', L_CB, Zc, B,
  OUT_ADDR and RPT_ADDR). It drives the slot of ``seq`` and, while a summary is
  being queued, the slot of ``seq + 1``. A job is taken one cycle after its
  slot was seen busy, ready and on the right lap, so the context is always
  that of the validated job. When the next job is ready before the summary
  of the current one is queued, it is taken with no lost cycle.
* The completion reads ``wz_cmpl_ctx_t`` (idx, status, ingress flags, C, tag,
  cookie, cell, ring index, deadline valid and deadline). Jobs complete in
  sequence order, so the slot of the next head is a counter that steps with
  every OKAY response. The read moves to the next slot as soon as a record
  has been built, which is why the cell, the ring index and the deadline are
  kept beside the record for a retry. The abort and ``dl_abort`` bits come
  from ``slots_i`` in the cycle the record is built.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``slots_i``
     - in
     - Slot state from wz_jobq (``busy``, ``ready``, ``accepted``, ``abort``,
       ``dl_abort`` and ``lap`` are used)
   * - ``ctx_slot_o`` / ``ctx_i``
     - out / in
     - Walker context read, ``wz_out_ctx_t`` one cycle after the slot
   * - ``cmpl_ctx_slot_o`` / ``cmpl_ctx_i``
     - out / in
     - Completion context read, ``wz_cmpl_ctx_t`` one cycle after the slot
   * - ``regs_i``
     - in
     - ``cmpl_base`` and ``ring_mask`` of each cell, ``rings_running``,
       ``deadline_mode``, ``time_now``
   * - ``rob_alloc_i`` / ``rob_alloc_valid_i``
     - in
     - Entry reserved, in round-robin order
   * - ``rob_release_o``
     - out
     - Pulse when the oldest entry has been read
   * - ``hd_i`` / ``hd_valid_i`` / ``hd_ready_o``
     - in / in / out
     - Hard-bit words per engine
   * - ``res_i`` / ``res_valid_i`` / ``res_ready_o``
     - in / in / out
     - Block results per engine, after the block's words
   * - ``harq_done_i`` / ``harq_done_valid_i`` / ``harq_done_ready_o``
     - in / in / out
     - HARQ outcome per block
   * - ``axi_req_o`` / ``axi_rsp_i``
     - out / in
     - AW, W and B of the system port (AR and R are left to wz_jobq)
   * - ``cmpl_start_slot_o`` / ``cmpl_start_valid_o``
     - out
     - Completion of this slot has started
   * - ``cmpl_done_o`` / ``cmpl_done_valid_o``
     - out
     - Completion response, with ``ok`` for OKAY and ``miss`` for status
       DEADLINE or flag LATE
   * - ``out_err_o``, ``blk_fail_o``
     - out
     - Event pulses for the register block

Assertions
----------

The modules assert AXI valid and data stability, valid and ready low in reset,
no burst across 4 KB, a response only with a write outstanding, entries
allocated and released in order, each entry's tag matching the walker's job
and block, results only for allocated entries, no completion before the job's
write responses, no completion while the rings are halted, job summaries in
sequence order, and that a job is still in its slot when the walker takes it.

For deadline scheduling they also assert that:

* the completion address lies in its cell's ring and is 32-byte aligned,
* in in-order mode the job is in cell 0 with its ring index equal to its
  sequence number,
* ``dl_abort`` is never set without the abort bit,
* a record never has both DEADLINE and LATE, and it changes only in the LATE
  decision cycle,
* LATE is decided once, while the response is awaited, and ``miss`` matches
  the written record,
* the W hold falls only in the first cycle of a completion's address, and no
  completion beat is sent while held,
* a block that was not decoded is never reported as passing.

Verification
------------

The unit is verified at the top level. ``dv/unit/out/run.sh`` adds a directed
bench, ``tb_out``, with an emulated job table, dispatch, two engines, HARQ and
a write-only memory model with random stalls, latency and SLVERR faults. The
job table answers both context reads one cycle later with the table as it
stood at the request. A slot gets random contents when its job completes, so
a read of a freed or stale slot shows up in the written bytes.
``gen_cases.py`` builds about 25 jobs covering C = 1 to 4, Zc from 8 to 384, a
TB that starts 32 bytes before a 4 KB boundary, DTX and NO_DATA blocks, a TB
whose blocks pass but whose TB CRC fails, a hard-bit write error, an aborted
job, CRC type none, DESC_ERR, two rejections, and a completion that fails once
and is rewritten after the rings resume. Six more rejections follow that
completion, so the walker runs eight jobs ahead of the completions and meets
slots that still hold the job eight before. Jobs outnumber the slots, so slots
and entries are reused. Every second job carries a descriptor deadline, which
in-order mode must ignore. The expected bytes of every TB, report and
completion are computed from the interface specification in Python, with
py3gpp for the TB CRCs.

With ``--deadline`` the generator builds about 47 jobs for four cells in
deadline mode. Each cell has its own ring mask and CMPL_BASE, and cell 1's
ring index wraps. The jobs cover:

* plain traffic spread over the four cells,
* DEADLINE against ABORTED and the job's own status, with blocks stopped by
  an abort, deadline aborts that find every block decoded, and a deadline
  abort of a rejected job,
* LATE on either side of the signed boundary and across the wrap of TIME,
  a deadline without its valid bit, and a rejected job that is late,
* TIME ticking through the completion, so the bench decides LATE from TIME in
  the first cycle of the record's AWVALID,
* a cell-2 completion that fails and is rewritten after the ring has moved,
  with TIME written while halted.

The bench checks every expected byte, that nothing is written past a TB or for
a rejected job, the event counts, that every hard-bit and report response of a
job precedes its completion AW, the ``miss`` bit of every completion, the
number of failed completions, and the memory model's protocol checks. The
fast run adds a six-block TB of 50,544 bits with no stalls and requires at
least 92 % W utilization over its hard bits. We see 409 beats in 423 cycles,
with the six reports interleaved.

.. list-table::
   :header-rows: 1

   * - Run
     - Checks passed
   * - Lint (Verilator ``-Wall`` and slang)
     - 2
   * - Random stalls and latency, seeds 1 to 3
     - 11 each
   * - Full speed, with the large TB
     - 12
   * - Deadline mode, random stalls, seeds 1 and 2
     - 11 each
   * - Deadline mode, full speed
     - 11

``dv/unit/out/run.sh`` reports 80 passed, 0 failed.
