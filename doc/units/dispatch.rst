wz_dispatch
===========

wz_dispatch walks the accepted jobs in ring order, cuts them into blocks,
gives each block a reorder entry and a soft buffer, and passes it through
prefill (wz_harq), rate recovery (wz_rr), write-back (wz_harq) and decoding
(one engine). It also holds the soft buffers themselves and their ports. The
unit has two modules.

* ``wz_dispatch`` sequences the blocks, owns the buffer state and muxes the
  ports.
* ``wz_sb_buf`` is one soft buffer, with one ``wz_ram_1r1w`` per bank and a
  valid bit per bank word.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``slots_i``
     - in
     - Slot state, of which busy, ready, accepted and lap are used
   * - ``ctx_slot_o``
     - out
     - Slot whose context is read, answered on ``ctx_i`` one cycle later
   * - ``ctx_i``
     - in
     - ``wz_disp_ctx_t``, the block count C of the job in that slot
   * - ``rob_alloc_o`` / ``rob_alloc_valid_o``
     - out
     - One-cycle pulse per block, always accepted by wz_out
   * - ``rob_release_i``
     - in
     - Pulse, frees the oldest reorder entry
   * - ``pf_req_*``
     - out
     - Block to prefill, valid/ready, in block order
   * - ``pf_wr_*``
     - in
     - Prefill writes, global buffer address, no ready
   * - ``pf_done_*``
     - in
     - Prefill finished, ``clear`` invalidates the whole buffer again
   * - ``rr_blk_*``
     - out
     - Next block for wz_rr, valid/ready, in block order
   * - ``rr_sb_rd_*`` / ``rr_sb_wr_*``
     - in / out
     - Read-add-write port of wz_rr, routed to the buffer of its block
   * - ``rr_done_*``
     - in
     - Block info after wz_rr's last write
   * - ``wb_req_*``
     - out
     - ``wz_blk_ready_t`` toward write-back, valid/ready
   * - ``wb_rd_*``
     - in / out
     - Write-back reads, global address, valid/ready, data SB_RD_LAT (2) cycles
       after the accepted request, in order
   * - ``wb_rd_done_*``
     - in
     - Buffer index whose write-back reads are finished
   * - ``eng_start_*``
     - out
     - ``wz_blk_ready_t`` toward each engine, valid/ready
   * - ``eng_rd_valid_i`` / ``eng_rd_col_i`` / ``eng_rd_data_o``
     - in / out
     - All banks of one circular-buffer column of the engine's loading buffer,
       always accepted, data 2 cycles later
   * - ``eng_load_done_i`` / ``eng_blk_done_i``
     - in
     - Pulses per engine, load finished and block finished

Soft buffers
------------

There are two buffers per engine, with global index engine * 2 + half. A
buffer is CFG.lanes / 32 banks (12 at 384 lanes) of 66 words of 256 bits, and
the address of a word is its circular-buffer column. Every bank word has a
valid bit in flops. The valid bits of a buffer are cleared in one cycle at
allocation and on ``pf_done`` with ``clear``, and any write sets the bit of
its word. A read takes the valid bit of the cycle it is issued and returns
zero for an invalid word, so a freshly allocated buffer reads as zero without
clearing its RAMs.

Per buffer we also keep ``touched`` (columns written by wz_rr) and compute
``has_data`` (columns with any valid bank word). Both go into the
``wz_blk_ready_t`` record when wz_rr reports the block done.

Reads return through the RAM output register and one more register after the
buffer and bank mux, so every read port has a latency of 2 cycles.

Sequencing
----------

The unit follows the jobs with its own 16-bit sequence counter. Job *seq* is
present when slot *seq* mod 8 is busy and ready and its lap bit equals bit 3
of *seq*. The lap bit tells the job from the one eight before it, which can
still hold the slot while it decodes. A rejected job is skipped. An accepted
job produces blocks 0 to C - 1 in order, one allocation per cycle at most.

C is read through the context port. We drive ``ctx_slot_o`` from the next value
of the counter, so C of the following job is already on ``ctx_i`` in the cycle
the walk reaches it and a job change costs no cycle. The answer is trusted
only if the job was present in the cycle the slot was driven. A job that
becomes ready while the walk waits for it is therefore allocated from the next
cycle on.

A block is allocated when all of the following hold:

* the job is present and accepted, and C has been read for it,
* fewer than 8 reorder entries are in use (entry = global block count mod 8,
  released in order by ``rob_release_i``),
* some engine has a free buffer,
* the previous prefill request has been accepted or is accepted in this cycle.

The engine is the one with the fewest blocks assigned and not yet finished
among those with a free buffer, ties to engine 0. The count rises at
allocation and falls on ``eng_blk_done_i``, so a block still decoding after
its buffer was released still counts. At allocation the buffer's valid bits
and ``touched`` are cleared, ``rob_alloc`` is pulsed and the prefill request
is queued.

Allocated blocks wait in an in-order queue. The oldest one is offered to
wz_rr once its prefill is done and wz_rr has reported the previous block, so
several blocks can be allocated and prefilled ahead of rate recovery, up to
the free buffers. On ``rr_done`` the record is pushed to the write-back queue
and to the start queue of the owning engine (two entries each), and
``rr_done_ready_o`` is held low while either is full. An engine takes its
blocks in assignment order.

Release
-------

A buffer is released only when both of its readers are finished (DR-1):

* the engine load, marked by ``eng_load_done_i`` for the engine's oldest
  started and not yet loaded buffer,
* the write-back reads, marked by ``wb_rd_done_i`` with the buffer index.

wz_harq must report ``wb_rd_done`` once for every ``wb_req``, also for a block
that reads nothing.

Port sharing
------------

wz_rr only touches the buffer of its current block, and prefill only writes a
buffer that is allocated and not yet prefilled, so their writes never meet
(assertion). An engine reads the oldest buffer it has started and not yet
loaded. When an engine read and a write-back read address the same buffer in
one cycle, the engine read goes first and ``wb_rd_ready_o`` is low. wz_rr
never shares a buffer with either reader.

Assertions
----------

* A buffer is never allocated while busy, and is released only after both
  readers have finished.
* wz_rr and prefill never write one buffer in the same cycle, and prefill
  writes only a buffer in prefill.
* At most 8 reorder entries are in use, and no entry is released with none in
  use.
* The valid bits of a buffer are all clear after a clear.
* An engine never reads or reports a load without a started buffer, and never
  starts a third one.
* Outgoing valid signals hold until ready with stable data, and every valid and
  ready output is low in reset.

Verification
------------

The unit is tested mainly at the top level. A short bench (``tb_dispatch`` in
``dv/unit/rr``, run by the same ``run.sh``) drives one rejected job and two
accepted jobs of 6 and 3 blocks through behavioural models of wz_harq, wz_rr,
both engines and wz_out with random delays. A small job-table model drives
``slots_i`` and answers context reads one cycle later. Until the third job is
added, its slot holds an accepted job of the previous lap, and the bench checks
that no block is taken from it. It also checks the block order toward
wz_rr, the reorder entries, the last-block flags, the ``touched`` and
``has_data`` masks, a read-after-write on the wz_rr port, every engine load
word of every block (including zeros for words of earlier blocks in a reused
buffer) and the write-back read data. With seed 1 it makes 7,231 checks with
no error, and 67 write-back reads are held by an engine load on the same
buffer.

The ownership proofs in ``dv/formal/dispatch`` build the slot state from free
inputs, with the lap of each slot either matching the walk or not, and answer
the context read one cycle later from a free block count.

Rate
----

Allocation takes one cycle per block. The read ports add no stall except for
write-back reads held by an engine load of the same buffer, which last at most
the 66 cycles of the load.
