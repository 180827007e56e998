wz_pol_src and wz_pol_chbuf
===========================

wz_pol_src reads the LLRs of each UCI job from memory, takes the magnitude sum
of every block and rate-recovers the block into one of two channel buffers,
wz_pol_chbuf, while the decoder works on the other. It asks wz_pol_cons for the
buffer's masks and hands the block to the decoder once both are ready. The
unit follows the UCI decoder section of the interface specification and
TS 38.212 section 5.4.1 in reverse.

* ``wz_pol_src`` holds the job intake, the block sequencer, the buffer states
  and the output queue.
* ``wz_pol_src_rd`` issues the LLR reads and holds the returned beats.
* ``wz_pol_src_walk`` takes two LLRs per cycle from the beats and finds the
  natural position of each (triangle, bit de-selection, sub-block
  de-interleaving).
* ``wz_pol_chbuf`` and ``wz_pol_chbuf_bank`` hold the two buffers and
  accumulate into them.

Ports of wz_pol_src
-------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``job_i`` / ``job_valid_i`` / ``job_ready_o``
     - in / in / out
     - Jobs in ring order from wz_ucq (``wz_uci_job_t``)
   * - ``slot_state_i``
     - in
     - Per-slot state, of which the abort bits are used
   * - ``dtx_thresh_i``
     - in
     - UCI DTX threshold register, sampled as each block starts
   * - ``axi_req_o`` / ``axi_rsp_i``
     - out / in
     - System-port reads, ID ``SYS_ID_POL_SRC``, RREADY always high
   * - ``cons_req_o`` / ``cons_req_valid_o`` / ``cons_req_ready_i``, ``cons_done_i``
     - out / in
     - Construction of the masks of the allocated buffer, and its completion
   * - ``alloc_*_o``, ``upd_*_o`` / ``upd_ready_i``, ``upd_idle_i``
     - out / in
     - Allocation and accumulate port of wz_pol_chbuf
   * - ``blk_o`` / ``blk_valid_o`` / ``blk_ready_i``
     - out / out / in
     - Blocks to the decoder (``wz_pol_blk_t``) in job order
   * - ``rel_valid_i`` / ``rel_buf_i``
     - in
     - The decoder gives back the buffer of a decoded block after its last read
   * - ``idle_o``
     - out
     - No job, read, block or request left

Ports of wz_pol_chbuf
---------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``alloc_valid_i`` / ``alloc_buf_i`` / ``alloc_shorten_i``
     - in
     - Clears the written flags of a buffer and sets its default for unwritten positions
   * - ``upd_buf_i``, ``upd_valid_i`` / ``upd_pos_i`` / ``upd_llr_i``, ``upd_ready_o``
     - in / out
     - Up to two accumulations per cycle into the filling buffer, ready when both bank queues have room for two
   * - ``upd_idle_o``
     - out
     - No accumulation queued or in flight
   * - ``rd_valid_i`` / ``rd_i``
     - in
     - Decoder read of 16 positions (``wz_pol_chrd_t``)
   * - ``rd_valid_o`` / ``rd_data_o``
     - out
     - Saturated word (``wz_pol_chword_t``), ``POL_CHBUF_RD_LAT`` (2) cycles after the read

Block flow
----------

Every job gives one block per segment. The sequencer starts a block when a
buffer is free, no construction request is waiting and the reader has started
the block's reads. It allocates the buffer (its written flags are cleared in
that cycle), sends the construction request, samples the DTX threshold and
starts the walker. When the walker has taken all the block's beats and the
last accumulation is written, the block goes to the output queue. A block with a buffer leaves the queue once its masks are built,
one cycle after wz_pol_cons reports them, because the done flags are
registered on the way in. The cycle after a construction request is taken is
excluded as well, since the registered flag still shows the buffer's last
block then. A decoded block's buffer stays with the decoder until it is released. The
buffer of a block that is not decoded (DTX, read error) is freed as the
block is handed over, so the decoder releases only what it decodes.

The next block starts filling a few cycles after the previous one has gone to
the queue, so one buffer fills while the decoder holds the other. Jobs need no
gap between them.

Reads
-----

The reader keeps its own queue of two jobs and runs ahead of the walker. Each
block is read from its first beat, so the beat that holds the end of segment 0
and the start of segment 1 (E_r not a multiple of 16) is read once for each
segment. Bursts are at most 16 beats and end at 4 KB boundaries. A burst is
issued only when the 32-beat FIFO has room for all its beats counting those
still in flight, so R is never held off. When a block's requests end, the
reader writes a record with the number of beats it requested. The walker takes
the beats of its block until it has taken that many, so it needs no tag on the
beats.

Beats come back in request order, and a small queue gives the job of each
burst. An error beat (SLVERR or DECERR) marks its job failed in the reader,
which then stops the job's requests after the burst in flight and requests
none for the job's later block. The walker sees the error beat, marks the
block and discards the rest of its beats. The block passes as a marker with
``llr_err`` and ``last`` set, and a later block of the job is discarded
without a marker.

An abort is taken at one point only, the reader's block start. The reader
requests nothing for a block whose job's abort bit is set as the block's reads
would start, and its record of that block says so. A block whose reads have
started is recovered, decoded and written in full whatever the abort bit does
later. The sequencer therefore starts a block only once the reader has decided
on it (its record is there, or its reads are under way). A skipped block
becomes a marker with ``aborted`` and ``last`` set and takes no buffer and no
construction request, so the job ends at the next block boundary. The
sequencer sees the reader's decision through registers and never the abort
bits themselves.

Rate recovery
-------------

The walker takes two LLRs per cycle from a beat (one when the pair would cross
the beat, which happens only in the first beat of segment 1 with an odd start
lane), clamps -128 to -127 and adds both magnitudes to the block's sum.

The triangle position follows from running counters. The walker keeps k (the
index in e of the current entry), T - i, the rows left below it in its column,
j + 1 and T - 1 - j. The next entry is one row down (k + T - i) when that row
exists and k + T - i < E_r, else the top of the next column (k = j + 1). Both
the next entry and the one after it are one add and one compare away, so two
positions come out every cycle, including at column turns and NULL
positions. The position in y is k mod N for repetition (a mask, N is a power
of two), k + N - E_r for puncturing and k for shortening, and the natural
position is J(n), the pattern entry of n's sub-block shifted up with n's
offset kept.

DTX is ``mag_sum < DTX_THRESHOLD * E_r`` (one 7 by 14-bit product per block)
or ``mag_sum == 0``. The sum and the DTX flag are reported for blocks that
fill completely, and both are zero in a read-error or abort marker.

Channel buffers
---------------

Each buffer holds 1,024 positions as a 16-bit accumulator and a written bit.
Position p lives in word p / 16, bank p mod 2 and lane (p mod 16) / 2. Each
bank is one 64 by 136-bit RAM per buffer behind ``wz_ram_1r1w`` with its own
queue of six updates and a read-add-write pipeline, so the two LLRs of a cycle
go to their banks independently. The banks balance well in practice, which
keeps the rate near two even though both LLRs of a pair can hit one bank.

A word is read when its update leaves the queue, merged in the next cycle
(the LLR added into its lane at full width, the written bit set) and written
back. The word written in the cycle before the merge is not yet in the read
data, so a forwarding register supplies it, and back-to-back updates of one
word or position run at full rate. A word valid flag per bank, word and buffer
(256 flops) is cleared when the buffer is allocated. A merge into a word whose
flag is clear starts from zero with every written bit clear, so nothing is
walked at allocation and no earlier block's value survives.

The decoder's read returns the saturated sum (to [-127, +127], once, so the
order of the repetitions does not matter) for written positions and 0, or +127
when the buffer was allocated for shortening, for unwritten ones. The read
port of a buffer's RAM serves the merge while the buffer fills and the decoder
while the decoder holds it. Assertions check that the two never meet.

Measured rate
-------------

The ``measure`` run of the unit testbench (seed 1) reads with a fixed 100-cycle
latency and no stalls, and its decoder model holds each buffer for 5,600
cycles. The rate of a block is its E_r over the cycles from its allocation to
its last accumulation.

.. list-table::
   :header-rows: 1

   * - Blocks
     - Count
     - LLRs per cycle
     - Cycles beyond E_r / 2
   * - Repetition, E_r >= 1,024
     - 47
     - 1.976 to 1.997
     - 5.5 to 11
   * - Repetition, E_r < 1,024
     - 10
     - 1.417 to 1.957
     - 6 to 7
   * - Puncturing
     - 11
     - 1.739 to 1.976
     - 6 to 6.5
   * - Shortening
     - 15
     - 0.174 to 1.975
     - 5.5 to 110.5

The block with 110 cycles beyond E_r / 2 is the first job of the run, which
waits for the read latency. All blocks together ran at 1.987 LLRs per cycle.

These figures predate the bench's two jobs with an abort on a first read,
which shifted the random draws of the jobs after them. On the current seed-1
vectors, every block common to both fills in the same number of cycles before
and after the abort decision moved to the reader, except the first job's
block, which is one cycle shorter, and all blocks together run at 1.983 LLRs
per cycle.

The ``serial`` run offers each job to an idle path. The largest case
(A = 1,706, E_UCI = 16,384, two segments of E_r = 8,192, N = 1,024) takes
15,547 cycles from the job to the release of its second buffer: 4,206 cycles to
fill segment 0 (read latency included), segment 1 filling during the first
decode, then the second decode. The descriptor read, the payload writes and
the completion are outside this figure.

Synthesis
---------

Each unit is synthesized on its own by ``make synth`` (Yosys and OpenSTA,
ASAP7 RVT slow corner, 2,604 ps, before placement, RAM wrappers as black
boxes).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Port bits
     - Worst setup slack
     - Worst path
   * - wz_pol_src
     - 12,008
     - 886
     - +841.9 ps
     - DTX threshold port to the product of threshold and E_r
   * - wz_pol_chbuf
     - 7,775
     - 183
     - +900.5 ps
     - Buffer select of the accumulate port to the write data of a bank RAM

Neither has a path from an input to an output in the same cycle, which is
why wz_pol_src registers the construction done flags and takes the abort bits
only into the reader, where they reach registers alone. The
flow's synthesis for layout gives 11,887 cells for wz_pol_src and 9,210 for
wz_pol_chbuf, both within the 40,000-cell layout budget, so each is laid out
whole. These synthesis figures were taken while the sequencer still registered
the abort bits itself, and wz_pol_src has not been synthesized again since the
abort decision moved to the reader.

Verification
------------

The testbench (``dv/unit/pol_src``) runs wz_pol_src with wz_pol_chbuf and
wz_pol_cons, an AXI read slave with random AR back-pressure, latency and R gaps
and SLVERR on chosen beats, and a decoder model. The decoder model takes one
block at a time, checks its fields, reads every channel word and mask word of a
decoded block in random order, holds the buffer and releases it. ``run.sh``
lints wz_pol_src and wz_pol_chbuf with Verilator ``-Wall`` and slang and prints
``N passed, N failed`` (one count per job and run).

* ``gen_cases.py`` turns every block of the model's rate-recovery vectors
  (``wz_model.uci_vectors --units src``: every mode, N from 32 to 1,024,
  saturating repetition values, the review's sequence-order example, all-zero
  blocks, thresholds on both sides of a block's mean magnitude) into a
  one-segment job. It adds jobs from the model's library: two segments (the
  largest case among them), an SLVERR in segment 0, in segment 1 only, in the
  beat both segments share and in a block's last beat, aborts before the job,
  while segment 0 fills, once memory accepts the first read of segment 0 and
  once it accepts the first read of segment 1, and a magnitude sum
  exactly at and just below the threshold times E_r. Expected LLRs, sums, DTX
  flags and masks all come from the model.
* The bench checks the AR fields, 4 KB boundaries, RREADY, that no more than
  32 beats are ever outstanding, the read latencies and that the unit is idle
  with nothing outstanding at the end.
* Runs: ``stall`` (random stalls), ``heavy_stall`` (AR ready 20 %, R gaps 60 %,
  latency up to 400, rare block ready, long holds), ``measure`` and ``serial``.
