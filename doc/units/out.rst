Output unit
===========

wz_out collects the decoded blocks, puts them back in global block order,
assembles each transport block, checks its CRC and writes the hard bits, one
report per block and the job's completion record on the AW, W and B channels
of the system port. The unit has five files:

* ``wz_out`` walks the jobs and blocks in order, packs the payloads and runs
  the TB CRC.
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

The record is written at CMPL_BASE + 32 (idx & ring_mask) as one two-beat
burst. Its B response is reported on ``cmpl_done_o``. After an error response
the unit waits until ``rings_running`` has gone low and high again (RESTART) and
writes the same record again. The address is formed anew for the retry.

Status follows the precedence of the interface specification: the job status
(DESC_ERR or a validation code), then ABORTED when the slot's abort bit is
set, then OUTPUT_ERR, then DECODE_FAIL, else OK. Note the following
derived values:

* A block passes when CRC_OK is set, or for CRC type none when SYN_OK is set
  and NO_DATA is not.
* The TB passes when every block passes and, for C > 1, the CRC24A remainder of
  the B bits is zero. TB_CRC_OK reports this for accepted jobs.
* C in the record is 0 for DESC_ERR, BAD_CRC_TYPE and BAD_TBS. TAG and COOKIE
  are 0 for DESC_ERR.
* Rejected jobs carry only ABORT_SEEN among the flags, and zero iterations and
  failed-block count.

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
* The completion reads ``wz_cmpl_ctx_t`` (idx, status, ingress flags, C, tag
  and cookie). Jobs complete in sequence order, so the slot of the next head
  is a counter that steps with every OKAY response. The read moves to the
  next slot as soon as a record has been built, which is why the index is
  kept beside the record for a retry. The abort bit comes from ``slots_i`` in
  the cycle the record is built.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``slots_i``
     - in
     - Slot state from wz_jobq (``busy``, ``ready``, ``accepted``, ``abort``
       and ``lap`` are used)
   * - ``ctx_slot_o`` / ``ctx_i``
     - out / in
     - Walker context read, ``wz_out_ctx_t`` one cycle after the slot
   * - ``cmpl_ctx_slot_o`` / ``cmpl_ctx_i``
     - out / in
     - Completion context read, ``wz_cmpl_ctx_t`` one cycle after the slot
   * - ``regs_i``
     - in
     - ``cmpl_base``, ``ring_mask``, ``rings_running``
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
     - Completion response, with ``ok`` for OKAY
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
and entries are reused. The expected bytes of every TB, report and completion are
computed from the interface specification in Python, with py3gpp for the TB
CRCs.

The bench checks every expected byte, that nothing is written past a TB or for
a rejected job, the event counts, that every hard-bit and report response of a
job precedes its completion AW, and the memory model's protocol checks. The
fast run adds a six-block TB of 50,544 bits with no stalls and requires at
least 92 % W utilization over its hard bits. We see 407 beats in 421 cycles,
with the six reports interleaved.

.. list-table::
   :header-rows: 1

   * - Run
     - Checks
   * - Lint (Verilator ``-Wall`` and slang)
     - 2
   * - Random stalls and latency
     - 8
   * - Full speed, with the large TB
     - 9
