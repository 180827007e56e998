wz_harq
=======

wz_harq moves code-block soft buffers between the HARQ memory on the 256-bit
AXI4 master and the soft buffers held by wz_dispatch. It has two halves that
share nothing but a record per reorder entry. The prefill half
(``wz_harq_pf``) reads a block's header and lines into its buffer before rate
recovery. The write-back half (``wz_harq_wb``) writes the header and the
touched lines back after rate recovery. The record is written when prefill
finishes and is read when write-back accepts the block, so the block's HARQ
page, identifier and code parameters are read once from the job context, at
prefill start, and kept until write-back ends.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``slots_i``
     - in
     - Slot state, of which accepted and harq_wait are used
   * - ``ctx_slot_o``
     - out
     - Slot of the block taken on ``pf_req``, the context returns one cycle later
   * - ``ctx_i``
     - in
     - ``wz_harq_ctx_t``, the HARQ page, HARQ_ID, combine, BG, Zc, Ncb and K'
   * - ``axi_req_o`` / ``axi_rsp_i``
     - out / in
     - HARQ master, reads on ID 0, writes on ID 1
   * - ``pf_req_*``
     - in
     - Block with its reorder entry and buffer, valid/ready, in block order
   * - ``pf_wr_*``
     - out
     - Prior data beats into the buffer (bank k is beat k, column j is line j), no ready
   * - ``pf_done_*``
     - out
     - Prefill finished, ``clear`` asks dispatch to invalidate the buffer
   * - ``wb_req_*``
     - in
     - Block after rate recovery with its touched columns and flags
   * - ``wb_rd_*``
     - out / in
     - Buffer reads, data returns ``SB_RD_LAT`` cycles after acceptance
   * - ``wb_rd_done_*``
     - out
     - Buffer index whose write-back reads are over, one per block
   * - ``done_*``
     - out
     - Reorder entry and HARQ flags once the last write response is in
   * - ``harq_err_o``
     - out
     - One-cycle pulse per block with an integrity or write error

Every VALID and READY output is low in reset. RREADY and BREADY are high
from the first cycle after reset.

Prefill
-------

Four prefill contexts form a ring, so several blocks can be accepted while
earlier ones still read. ``ctx_slot_o`` follows the slot of ``pf_req``, and the
cycle after a block is accepted its context is latched from ``ctx_i`` and the
page of its image is computed. That cycle was already spent on the page add, so
the context read adds no latency. Whether the job was accepted is taken from
``slots_i`` in the cycle the block is accepted. Two issuers walk the ring in
block order and share the AR channel. The header issuer runs ahead and reads
each combine block's header, and the line issuer follows it and reads the lines
of every block whose header is usable. A header read takes the AR channel
before a line read in the same cycle.

The header issuer visits every context once. A flush block, or a block of a
rejected job, needs no header and is passed at once. A combine block first
waits while the same-base wait of its slot is set (see Ordering), and its
header read is then issued as soon as the AR register and the read window have
room. The issuer does not wait for the verdict, so it can be up to three blocks
ahead of the line issuer, and a block's header normally returns among the line
beats of the block before it.

The line issuer visits a context only after the header issuer has passed it. A
flush block, or a block of a rejected job, finishes at once with ``clear`` 0. A
combine block waits for its header verdict. If the header is usable the issuer
reads every line of the bitmap, one burst per line of ``ceil(Zc/32) + 1``
beats, otherwise it finishes the block without a line read. The first line of
a block is taken straight from the verdict's bitmap, so a block whose header is
already in costs no AR cycle when the issuer moves on to it.

Each burst is recorded in a tracking FIFO when it is issued, and its entry is
the buffer space that the read reserves before it is issued. A read is issued
only while fewer than 32 bursts are in the FIFO, or in the cycle that RLAST
frees an entry, so exactly 32 reads can be outstanding. The FIFO has 33
entries because its own ready does not see that cycle's pop, and the 33rd
entry is never filled. Because reads on one ID return in order, its head names
every returning beat. Data beats go straight to ``pf_wr`` without any storage,
so nothing can hold off the R channel.

The header verdict is taken in this order:

.. list-table::
   :header-rows: 1

   * - Header read
     - Outcome
   * - SLVERR or DECERR
     - Integrity failure
   * - Magic differs
     - Prior absent
   * - Magic holds, CRC-32 differs
     - Integrity failure
   * - VALID 0, or HARQ_ID, BG, Zc, Ncb, K' or r differs
     - Prior absent
   * - Otherwise
     - Usable, lines are read

A wrong magic is treated as absent because a never-written image must not
raise an error. A line fails on any error response in its burst, a CRC-32
mismatch, or a meta beat whose word 1 differs from HARQ_ID, r and j or whose
words 2 to 7 are not zero. After a failure no further line of the block is
issued, and reads already in flight are drained and discarded.

``pf_done`` is sent in block order once the line issuer has finished the block
and every burst of the block has been checked. ``clear`` is 1 for every combine
block whose prior is not used, that is absent or failed, so the buffer is
invalidated before rate recovery even if some lines already landed in it.

Header read-ahead
~~~~~~~~~~~~~~~~~

The pointers keep one order around the ring. The ``pf_done`` head is never
ahead of the line issuer, which is never ahead of the header issuer, which is
never ahead of the allocation tail. Each context has a header-passed flag and
a lines-issued flag, both cleared at allocation. An issuer acts on a context
only while its own flag is clear, so neither issuer passes a block twice when
the ring is full and its pointer comes back round to the head block.

We considered these cases when reading headers ahead:

- A header whose HARQ base is still used by an earlier job. The header issuer
  stops at that block until the wait of its slot drops, and the blocks behind
  it wait with it because the issuer runs in order. The line issuer keeps
  reading the lines of the blocks ahead of it, whose waits are clear. Each line
  read also samples the wait of its own block, although the job queue never
  raises a wait once the job is accepted.
- An abort of a block whose header is in flight. Prefill does not look at
  aborts, and nothing cancels a read once it is issued. The header beat
  returns into the block's own context, which stays allocated until every
  burst the block issued has been checked, so the beat never reaches a
  reused context. The block completes prefill as usual, and its write-back
  then follows the ABORTED flag (nothing for combine).
- SLVERR on a header read ahead. The verdict, an integrity failure, is
  stored in the block's context when the beat is checked, whichever block the
  line issuer is on. When the line issuer reaches the block it issues no line
  and the block finishes with ``clear`` 1.
- A line failure of an earlier block while later headers are in flight. The
  failure only stops the lines of its own block. The headers of later blocks
  are checked and stored as usual.

With 32 reads in flight and 100 cycles of read latency the window covers
416 beats at Zc 384, so the R channel stays busy across a block change. At
Zc 64 a line is 3 beats and the window covers 96 beats against a round trip of
about 104 cycles, so the R channel can carry data on at most about 92 % of
cycles there. Every header read also holds one window entry for a whole round
trip while it carries a single beat, which costs about 2 beats per block. A
block of 24 lines at Zc 64 therefore stays near 90 % in steady state, and the
first line round trip of a run pulls the figure of a short run below that.
Blocks of 15 lines or fewer are limited by the four contexts instead, because
a block holds its context (and its soft buffer) for a header round trip plus a
line round trip. More contexts would not help in the subsystem, since dispatch
hands out one of the four soft buffers with each ``pf_req``.

Write-back
----------

Four write-back contexts form a second ring. The case is fixed when a block is
accepted:

.. list-table::
   :header-rows: 1

   * - Block
     - Writes
   * - Rejected job, or combine with DTX or ABORTED
     - Nothing
   * - Combine with an integrity failure, flush with DTX or ABORTED, or no touched column
     - Header with VALID 0
   * - Otherwise
     - Header VALID 0, after its response the touched lines, after all their
       responses the header VALID 1 with the touched columns OR the usable prior bitmap

A combine block flagged DTX or ABORTED writes nothing even after an integrity
failure. Every header written with VALID 0 carries a zero bitmap. On a write
error response the remaining writes are still issued, the final header is
written with VALID 0 and the block is flagged ``wr_err``. If the final header
itself fails there is nothing left to write and only the flag is set.

Headers are built by a small generator (words, then the CRC a cycle later) and
queued with their address. Lines are issued by one line issuer that walks the
ring in order, so AW bursts, buffer reads and W beats of lines all follow one
order. Headers take priority on AW. Buffer data goes through an 8-beat FIFO,
and a read is issued only when that FIFO and an 8-entry meta FIFO have room,
because returned buffer data cannot be held off. Lanes at or above Zc in the
last data beat are written as zero. The line CRC-32 runs on the data as it
returns, and the meta beat is queued behind the line's data beats.

The write-back half is three modules, connected by name inside
``wz_harq_wb``:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``wz_harq_wb``
     - Contexts, same-base wait, header generator, line issuer, buffer
       release and ``done``
   * - ``wz_harq_wb_issue``
     - Header address queue, AW register, 32-entry tracker of outstanding
       writes and the B channel
   * - ``wz_harq_wb_beats``
     - Line queue, buffer reads, lane masking, line CRC-32, data and meta
       FIFOs, header beat queue and the W channel

``wb_rd_done`` is sent when the data of a block's last buffer read has
returned, or as soon as the line issuer reaches a block that reads nothing.
The issuer passes every block once. Blocks that read nothing can carry it
around the ring to a block whose lines are issued but not yet answered, and
it then waits there until the context is reused.
``done_o`` follows in block order after the block's last write response, with
``prior_absent``, ``integrity`` and ``wr_err``.

With four contexts, the header responses of one block overlap the line beats
of the next, so at least two blocks are always in flight.

Ordering
--------

No read or write of a block is issued while ``slots_i.harq_wait`` of its slot
is set. wz_jobq sets the wait while an older job on the same 4 KB HARQ page is
still in flight. Each access samples the wait in the cycle it is issued:

- the header read and every line read in prefill,
- the header with VALID 0, every line and the header with VALID 1 in
  write-back.

The wait is never latched at block start. A latched copy would hang a
retransmission whose first transmission has completed and whose slot was
refilled by a newer job. In write-back the oldest block that has not yet
written anything waits at the head of the ring, so a waiting block holds the
blocks behind it. A header already in the header queue is not recalled if the
wait rises, which the job queue never does for an accepted job.

Jobs aborted at entry
~~~~~~~~~~~~~~~~~~~~~

In deadline mode ingress closes an accepted job that has no request as soon as
it becomes current, and passes its C blocks on as empty markers with the
ABORTED flag. The unit has no logic of its own for them, and each block is
handled like any other aborted block:

* Prefill treats the block by its mode. A flush block passes at once, and a
  combine block reads its header and lines after the same-base wait, because
  prefill does not look at aborts.
* In write-back a combine block writes nothing, so its image is kept.
* A flush block writes its header with VALID 0 once the same-base wait of its
  slot has dropped, that is after the earlier job on the base has left the
  table. A later combine retransmission on that base then finds no prior.

The invalid header is what keeps a later combine job off the older image. If
the flush job made no access, its retransmission would combine with the soft
bits of the transmission before it and extend that image's bitmap.

``wz_harq_wb`` asserts that a flush block flagged DTX or ABORTED is always set
up to write its header only, that no write-back and no header starts while
the same-base wait of the block's slot is set, and that a header-only block
reports done only after its header has been answered.

CRC-32
------

``wz_harq_crc32`` updates the reflected zlib register over one whole word, with
bit 0 of the little-endian word entering first. The matrices come from a
constant function, and each output bit is one reduction XOR. Callers tie the
state or the data input to a constant to split the update across two pipeline
stages. A line CRC covers the data beats followed by the 4-byte tail (HARQ_ID,
r, j), which is the same 32-bit word as meta word 1.

Verification
------------

``dv/unit/harq/run.sh`` generates the cases with ``gen_cases.py``, which builds
prior images and the expected final images from the interface specification
with ``zlib.crc32``. The testbench drives a small job-table model, an AXI4
memory with random latency, random ready and SLVERR on chosen addresses (or on
one numbered write to an address), and a behavioural soft buffer. The table
model answers context reads one cycle later and computes ``harq_wait`` by the
job-queue rule. When a job is entered it records the busy jobs already in the
table on the same 4 KB page, and the wait is the OR of those that are still
busy. A case can also hold the wait of a slot high for a number of cycles,
starting at once, at the answer to the invalid header or at the first line
write, and no access to the watched image may be issued while it is high. A
case can also free a slot once a given number of ``done`` reports has been
seen. The bench checks
that no more than 32 reads are outstanding, ``pf_done``, the buffer after
prefill, ``done`` flags, ``harq_err`` pulses, buffer release, that no line is
written before the invalid header is answered, that no valid header is written
with line responses outstanding, and the whole memory image at the end. The
two_blocks and stream cases also require 32 reads outstanding at some point.

.. list-table::
   :header-rows: 1

   * - Case
     - Checks
   * - flush_zc384, flush_zc36
     - Flush of a few columns, partial last beat at Zc 36
   * - combine_valid
     - Prefill into the buffer, bitmap extended
   * - combine_other_id, combine_other_block
     - Prior absent, ``clear`` 1
   * - line_slverr, line_crc_bad, header_crc_bad
     - Integrity failure, header VALID 0 only
   * - write_error
     - SLVERR on a line write, final header VALID 0
   * - dtx_flush, dtx_combine
     - Header invalidated, image kept
   * - two_blocks
     - Overlapping write-backs, 32 reads outstanding
   * - same_base_read, same_base_write
     - Read and write held until the earlier job leaves, ring index wrap
   * - abort_behind_lines
     - Three aborted combine blocks behind a flush block still writing lines,
       one ``wb_rd_done`` per block and no read after release
   * - line_write_slverr
     - SLVERR on a line write of a combine block, final header VALID 0,
       ``wr_err``
   * - header_write_slverr
     - SLVERR on the first header write, lines still written, final header
       VALID 0
   * - final_header_slverr
     - SLVERR on the final header write, the answered VALID 0 header stays
   * - abort_at_entry_flush
     - Flush job aborted at entry (empty blocks with the ABORTED flag) behind
       a job that left a valid image on its base. No access to the first
       block's image before the earlier job leaves, both headers end with
       VALID 0, and the combine retransmission behind it reports the prior
       absent.
   * - abort_during_writeback
     - Job abort while its first block writes lines, two ABORTED combine
       blocks behind it keep their images
   * - readahead_header_slverr
     - SLVERR on a header read ahead of the lines of the block before it,
       integrity failure and ``clear`` 1 for that block only
   * - readahead_wait
     - Header held by the same-base wait while the block ahead of it reads all
       its lines, and the block behind it held as well
   * - wait_held
     - Wait held high for 400 cycles across the prefill of a combine block,
       then again across its write-back, no AR or AW for the block meanwhile
   * - wait_raised_mid_block
     - Wait raised once the header with VALID 0 is answered, no line written
       until it drops
   * - wait_before_final_header
     - Wait raised while the only line write is in flight, header with VALID 1
       held until it drops
   * - stream_zc384, stream_zc64
     - Back-to-back combine blocks against priors of all 66 columns, R channel
       busy on at least 90 % of cycles
   * - stream_zc64_24
     - The same at Zc 64 with priors of 24 columns, a known failure

The stream cases use a fixed read latency of 100 cycles, keep ARREADY high
and send every R beat as soon as it is due, so that the figure measures the
design and not the memory. Their write-backs are flagged DTX, so a buffer is
released as soon as write-back accepts the block and the next prefill is not
held by write latency. The bench counts R beats from the first header beat
to the last line beat and fails the case below 90 %. It also prints the span
from the first header read issued. Inside the window one line round trip
passes before the first line beat, which is why the Zc 64 case runs 64
blocks. A buffer is given to a new block only after write-back has released
it, as dispatch does.

.. list-table::
   :header-rows: 1

   * - Case
     - Beats
     - Window (cycles)
     - R busy
   * - stream_zc384, 6 blocks
     - 5,154
     - 5,255
     - 98.0 %
   * - stream_zc64, 64 blocks
     - 12,736
     - 14,021
     - 90.8 %
   * - stream_zc64_24, 40 blocks
     - 2,920
     - 3,341
     - 87.3 %

Cases listed in ``dv/unit/harq/known_failures.txt`` still run and are
reported, but do not fail the bench. The list holds ``stream_zc64_24``, whose
figure is below 90 % for the reasons given under Header read-ahead. The other
27 cases pass at seeds 1 and 2.
