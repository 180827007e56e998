Decoder engine
==============

An engine decodes one code block at a time with layered offset min-sum, as
defined in the interface specification, section "LDPC decoding". ``wz_engine``
holds four parts:

* ``wz_ldpc_ctl`` sequences the block. It reads the job context, sequences
  the load, runs the layer schedule, counts iterations and decides
  termination. It holds three parts of its own:

  * ``wz_ldpc_front``, the edge front end with the write-back scoreboard and
    ``wz_ldpc_shift``, which reads the edge ROM and reduces the shift to
    V mod Zc.
  * ``wz_ldpc_rot``, the rotation of every posterior and snapshot column, the
    edge tables of the rows in flight and the snapshot restore counter.
  * ``wz_ldpc_term``, the readout sequence, the early-termination CRC checks
    and the block result.

* ``wz_ldpc_dp`` is the lane-parallel datapath with the posterior, check-message
  and Q memories, the cyclic shifter and the load masks. It holds
  ``wz_ldpc_cnu``, the check-node unit with the finished records of the rows
  in flight and the new posteriors of the write-back. The message record and
  its helpers are in the package ``wz_ldpc_msg_pkg``.
* ``wz_ldpc_snap`` holds the hard-decision snapshot of two iterations and its
  one-bit-per-lane rotator.
* ``wz_bitpack`` and ``wz_crc`` (from ``rtl/crc``) check the systematic hard
  bits against the code-block CRC.
* A readout FIFO of 24 words feeds both ``hd_o`` and the packer.

The base-graph tables are the constant package ``wz_ldpc_rom_pkg``, generated
by ``scripts/gen_bg_rom.py``. The lane count is ``CFG.lanes``, 16 or a multiple
of 32 up to 384, and every Zc up to it is supported.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``slots_i``
     - in
     - Slot state from wz_jobq, of which only ``abort`` is used
   * - ``ctx_slot_o``
     - out
     - Slot of the offered block, for the context read
   * - ``ctx_i``
     - in
     - ``wz_eng_ctx_t`` of that slot one cycle later (BG, Zc, iLS, K', K, Ncb,
       MAX_ITER, ET mode, OFFSET, CRC enable and CB CRC selection)
   * - ``start_i`` / ``start_valid_i`` / ``start_ready_o``
     - in / in / out
     - Block hand-off (tag, reorder entry, info, ``has_data``)
   * - ``rd_valid_o`` / ``rd_col_o``
     - out
     - Soft-buffer read of circular-buffer column 0 to N/Zc - 1
   * - ``rd_data_i``
     - in
     - Column data, exactly two cycles after the request
   * - ``load_done_o``
     - out
     - One pulse when the soft buffer is no longer needed
   * - ``hd_o`` / ``hd_valid_o`` / ``hd_ready_i``
     - out / out / in
     - Hard bits of one systematic column in natural lane order
   * - ``res_o`` / ``res_valid_o`` / ``res_ready_i``
     - out / out / in
     - Block result, after the last hard-bit word
   * - ``blk_done_o``
     - out
     - One pulse when the result is taken

``start_ready_o``, ``rd_valid_o``, ``hd_valid_o``, ``res_valid_o`` and both
pulses are low in reset.

Block sequence
--------------

A block goes through these steps.

#. Setup. The job context of the block's slot is latched. The control finds the
   trailing zeros and the odd factor of Zc and marks the active rows (rows 0
   to 3, and row r when its parity column holds data).
#. Load. One column per cycle, N/Zc + 2 cycles in all. Codeword column t is
   written while the soft buffer returns the column requested two cycles
   earlier, so request and write share one counter. Filler lanes get +511,
   columns 0 and 1 and lanes at or above Ncb get 0. ``load_done_o`` follows
   the last column.
#. Iterations. Every iteration is a pass over the active rows in increasing
   order. The first iteration uses zero check messages. At the end of an
   iteration the control applies the termination rule. With ET off and with
   ET CRC no decision holds the rows, so the next iteration's first row is
   read right behind the previous iteration's last row and the pipeline
   drains only once. With ET syndrome the pipeline drains after every
   iteration.
#. Check pass. When the last iteration did not converge, a parity-only pass
   over the active rows decides SYN_OK.
#. Readout. Columns 0 to K/Zc - 1 are read at one column per cycle, rotated
   back to natural order and sent to ``hd_o`` and to the CRC, with the
   filler lanes cleared (see Filler lanes). The result follows once the CRC
   remainder has settled and the last word has been taken on ``hd_o``.

The final readout releases the block as it starts. The result fields other
than CRC_OK are latched, and the engine returns to idle while the readout
FIFO, ``hd_o`` and the CRC drain in the background. The next block can then
set up and load behind the readout:

* The readout issues column c at least two cycles before the load writes
  column c, because the FIFO holds every systematic column and a readout
  therefore never waits for credit.
* The load clears the rotation of each column as it writes it, rather than
  all rotations at setup.
* The datapath keeps the Zc of the last pass for its shifter until the next
  load ends, and the load masks use the new block's Zc.
* A readout, including an ET CRC check, starts only after the previous
  result has been taken, so the sink and the result register serve one block
  at a time.
* The readout sink latches its parameters when the readout starts: the
  reorder entry, the CRC select and enable, K' and the packer's word size. The
  next block's load changes the datapath's Zc while the FIFO can still hold
  words of the last readout (22 words at three cycles each above Zc 256), so
  the packer must not follow the datapath.

If the job is aborted while the final readout drains, the block reports
``decoded`` 0.

Filler lanes
~~~~~~~~~~~~

Filler lanes load +511 and then take part in the rows like any other lane.
The saturation of P_new at 511 loses part of each positive message, so a
filler posterior can drift below zero over many iterations. Its sign stays in
the posterior, the snapshot and the row parity, because the posterior
arithmetic and the syndrome are specified over it.

The filler lanes are cleared where a word enters the readout FIFO, which
feeds both ``hd_o`` and the CRC. That covers the output readout, the ET CRC
checks and the all-zero test of a passing check. The sink latches K' when a
pass starts, and a running bound (K' minus Zc for every word pushed so far)
gives the first filler lane of the next word. The bound is clamped to the
lane range and registered, so only a lane compare and an AND sit in front of
the FIFO. The bound relies on both passes pushing their words in column
order, and ``wz_ldpc_term`` asserts that no word is pushed outside a pass.
``wz_engine`` asserts that no lane of the FIFO head at codeword position K'
or above reaches ``hd_o`` or the packer as 1, with the lanes computed from
the word's column rather than from the running bound.

After a CRC stop the restore writes the filler lanes from the snapshot like
the others, so the check pass sees their signs and the output readout clears
them again.

Every hard-bit word of a block leaves on ``hd_o`` before the block's result,
because the output unit closes the reorder entry on the result. A FIFO word is
removed only when both ``hd_o`` and the packer have taken it, but the packer
can take the last word while ``hd_o`` is stalled. The CRC remainder can then
settle first. The readout is therefore done only when the CRC has settled and
the last word has left the FIFO, whichever comes later. With ``hd_ready_i``
high the last word leaves well before the CRC settles, so this costs no
cycles in normal operation.

Job context
~~~~~~~~~~~

``ctx_slot_o`` is a register that follows the slot of ``start_i``, and
wz_jobq answers on ``ctx_i`` one cycle after it. The slot is registered so
that no start port reaches an output port in the same cycle, because the
engine is timed as a box at the top and a path through it would be missed
there. ``start_i`` holds still while it is offered, so the control raises
``start_ready_o`` once the block has been offered for two cycles, and the
context is then the offered block's. The context is latched with the block,
so the setup step is unchanged. A block that waits behind a busy engine
starts without delay, because its context arrives while the engine is still
decoding. A block offered to an idle engine waits two cycles. The abort is
taken from ``slots_i.abort`` of the running block's slot in every cycle.

CRC early termination
~~~~~~~~~~~~~~~~~~~~~

With ET CRC the CRC of iteration i is checked while iteration i+1 runs, so
the rows never wait for a check. The iterations chain as with ET off.

* Snapshot. Every write-back also stores the hard decisions of the column it
  writes (the sign bits of P_new, still rotated) into a snapshot RAM of two
  buffers of 68 columns, chosen by the parity of the row's iteration. The
  control keeps the rotation of each snapshot column beside it. The last write
  of a column in iteration i leaves that iteration's final hard decisions in
  buffer i mod 2.
* Check. Once the last write-back of iteration i has landed (``wr_done`` of
  the iteration's last row), the control reads the systematic columns of
  buffer i mod 2 at one column per cycle. A one-bit-per-lane rotator turns
  each column back to natural order and feeds the readout FIFO with
  ``hd_o`` disabled, so the packer and the CRC see the same words as in an
  output readout. The posterior and its shifter stay with the rows.
* Verdict. The check passes when the remainder is zero, the bits are not all
  zero or iteration i converged, and the block is not NO_DATA. The
  convergence flag of each iteration is latched per snapshot buffer when the
  iteration's last row has been checked and written. A failing check lets
  the next completed iteration be checked. A passing check stops the block.
* Interlock. The first row of iteration i+2 overwrites buffer i mod 2, so it
  may start only once iteration i has failed its check. With checks shorter
  than an iteration this never holds the rows. The interlock applies only
  while checks run, so a NO_DATA block (which never starts a check) and the
  check pass are never held. The first row of the second iteration never
  waits. A check that is due always starts once the previous block's result
  has been taken, so every wait ends, and an abort kills a held block like
  any other.
* Stop. No further row starts, the rows in flight finish, and the block
  reports i iterations with the convergence flag of iteration i. The control
  then copies buffer i mod 2 into the posterior, one column per cycle, each
  lane set to -1 or 0 by its hard decision, and restores the column
  rotations from the snapshot. The check pass (when iteration i did not
  converge) and the output readout then run unchanged on the posterior and
  see exactly the hard decisions of iteration i. The output readout computes
  CRC_OK again from the same bits.

The last iteration is never checked early. Its result comes from the output
readout as with ET off. When its rows end while the check of the iteration
before it is still running, the control waits for that verdict first. A pass
then stops the block at the previous iteration and the last iteration's
updates are discarded by the restore. A failing check lets the block finish
normally with MAX_ITER iterations, where the output readout may still find a
passing CRC.

A NO_DATA block never starts a check and runs all its iterations.

Aborts
~~~~~~

A block flagged DTX or ABORTED, or whose job is already aborted at setup,
reads nothing. It pulses ``load_done_o`` and reports ``decoded`` 0 with zero
iterations.

After setup the abort bit of the block's slot is registered once and then
kills the block in any phase that uses the datapath: the load, the
iterations, the check-only pass, the restore after a CRC stop, and the wait
for the final readout of a block that has finished decoding. The kill acts as
follows:

* A kill during the load ends it with its ``load_done_o`` pulse, so dispatch
  sees exactly one pulse per block.
* The row reader and writer drop their current row, and once the kill state
  is entered no soft-buffer read, edge, write-back or restore is issued.
* The control holds a kill state for four cycles with the datapath flush
  raised. The flush empties the front end and its pending columns, drops the
  row reads in the pipeline, the record writes and every write-back stage,
  and keeps only the final readout of an earlier block. Nothing of the killed
  block reaches the posterior, the records or the snapshot. The row and
  write-back done pulses of the killed rows land within three cycles, which
  is why the state lasts four.
* The block then reports the iterations it had completed, ``decoded`` 0, no
  hard bits and the ABORTED flag in ``res_o.info``.

A CRC check of the killed block that is already running cannot be stopped,
because the packer empties only at its last word. It drains on its own and
its verdict is dropped. Until it has drained, no readout or check starts,
while the next block may already set up and load.

When the result stage still holds the previous block's result, because that
block's final readout is draining or its result has not been taken, the
killed block's result is parked in a second register and the engine goes
idle for the next block. The parked result is issued right after the one
ahead of it, so results keep their block order.

The control asserts that an aborted block leaves the datapath within 40
cycles of its abort bit, that nothing is issued in the kill state and that no
datapath command of the killed block follows the first kill cycle. The
datapath asserts that a flush holds nothing of the killed block past its
first cycle.

Datapath
--------

Posterior values stay in the rotated domain. The control keeps the current
rotation of every column (``rot_q``) and asks the shifter for
(V mod Zc - rotation) mod Zc. The write-back stores the column rotated by the
edge's shift. The readout uses a shift of Zc minus the rotation.

The row read pipeline, one circulant per cycle:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - F1 to F3 (control)
     - Edge ROM, V split around the odd factor of Zc, V mod Zc, relative shift
       and scoreboard check
   * - R0
     - Posterior, sign and record RAM reads
   * - s1
     - RAM outputs registered, the posterior through the forwarding mux
   * - s2
     - Shifter stage one (shift right and left by the split point), old check
       message from the record and the edge sign
   * - s3
     - Shifter stage two (per-lane select within Zc)
   * - s4
     - Q = P - R_old and its saturated magnitude, Q buffer and sign write,
       hard decision into the row parity
   * - s5
     - Check node: min1, min2, index and sign XOR
   * - s6
     - Record written, offset applied to the finished copy

The write-back pipeline starts as soon as the last Q of a row is in the Q
buffer. It reads Q in the schedule's write-back order (W0), registers the RAM
output (W1, W2), forms R_new and the 10-bit saturated P_new (W2), and writes
the posterior (W3). The finished record already has the offset applied, so
R_new is a select and a negation. Hard-decision changes are reduced over two
more cycles.

We keep up to four rows in flight. The Q buffer, the finished records and the
edge tables in the control have four banks used in turn, and a fifth row
waits until the write-back of the oldest has been issued.

Write-back scoreboard
~~~~~~~~~~~~~~~~~~~~~

A column is marked pending when an edge reads it and cleared when its
write-back enters the pipeline (W0). An edge whose column is pending holds the
whole front end at F3, so reads stay in schedule order. A released read reaches
the RAM at W2 at the earliest, while the write lands at W3. The datapath
therefore forwards the new value at s1, from the W3 register when the read was
at W2 and from a one-word hold register when it was at W3. The loop from the
last read of a row to the first read of a shared column by the next row is
seven cycles.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Wrapper
     - Words x bits at 384 lanes
     - Use
   * - Posterior
     - ``wz_ram_1r1w``
     - 68 x 3,840
     - P per column, rotated
   * - Records
     - ``wz_ram_1r1w``
     - 46 x 6,912
     - min1, min2, index and sign XOR per row and lane
   * - Edge signs
     - ``wz_ram_1r1w``
     - 1,472 x 384
     - Sign of Q per (row, edge) and lane
   * - Q buffer
     - ``wz_ram_1r1w``
     - 76 x 4,608
     - Q and the hard decision of P, four banks of 19 edges
   * - Hard-decision snapshot
     - ``wz_ram_1r1w``
     - 136 x 384
     - Sign of P_new per column, two buffers of 68 columns
   * - Readout FIFO
     - ``wz_ram_1r1w`` in ``wz_fifo_ram``
     - 24 x 390
     - Hard-bit words to ``hd_o`` and the packer
   * - Forwarding hold
     - flops
     - 1 x 3,840
     - Last written posterior word

The record RAM is read with every edge rather than once per row, so that the
record travels down the pipeline with its edge and rows in flight never share
a register. Four banks of finished records (with the offset applied) are kept
in flops for the write-back. They are a register bank of four words of 6,912
bits rather than a memory, because the write-back reads a record one cycle
after the row writes it and a 4-word RAM would need a bypass of the same width.

The readout FIFO keeps its words in a RAM and reads them ahead into a
four-word flop queue, so a read never waits on the pop of the same cycle. Its
count covers the RAM, the read in flight and the queue, so the credit seen by
the control is unchanged. The snapshot needs all 68 columns, not only the
systematic ones, because the check pass after a stop by CRC must see the
parity columns of the passing iteration too. Its column rotations (2 x 68 x 9
bits) are flops in ``wz_ldpc_rot``.

Base-graph and schedule ROM
---------------------------

``scripts/gen_bg_rom.py`` reads the shift tables of TS 38.212 (tables 5.3.2-2
and 5.3.2-3) from the CSV files of the installed py3gpp package and writes
``rtl/engine/wz_ldpc_rom_pkg.sv``. The package holds:

* ``ROW_BASE`` and ``ROW_DEG`` for the 46 BG1 rows and the 42 BG2 rows (BG2 at
  index 46).
* ``EDGE_COL`` and ``EDGE_SHIFT`` per edge in read order, with V for all eight
  sets.
* ``EDGE_WR``, the read-order index of every write-back slot.
* ``MOD_ODD``, x mod o for x below 384 and odd o from 1 to 15.

V mod Zc is computed without a divider. With Zc = o 2^t, it equals
((V >> t) mod o) << t plus the low t bits of V.

The read order groups a row's columns by the most recent of the three previous
rows that writes them. Columns that none of them writes come first, then those
of the row three back, two back, and the previous row's last. The write order
puts the columns that the next row reads first, then those of the row after
it, then those of the third row. Both keep increasing column order inside each
group, so the shared columns of two neighbouring rows are written in the order
they are read. Looking three rows back rather than one matters because the
write-back of a row runs behind the reads of up to two later rows. The order
of edges inside a row does not change any decoded value, because the check
node takes a minimum, a second minimum and a sign XOR, and ties between equal
minima give the same message.

Run ``python3 scripts/gen_bg_rom.py`` after any change to the generator. The
output is stable under ``verible-verilog-format``.

Measured cycles per iteration
-----------------------------

Measured with ``dv/unit/engine/run.sh measure`` on BG1 at Zc 384 with random
soft values and four iterations, as the mean distance between the first reads
of row 0 in consecutive iterations. The same script checks the iteration
count, flags and hard bits of every case against the model. The soft values
never pass the CRC, so the ET CRC cases run all four iterations and each of
the first three is checked while the next runs. The "before" columns are the
same script on the design that held the rows for every check, ordered each
row against its two direct neighbours only and had three banks.

.. list-table::
   :header-rows: 1

   * - Received columns
     - Active rows
     - Circulants
     - ET off
     - ET CRC
     - ET off before
     - ET CRC before
   * - All
     - 46
     - 316
     - 377
     - 377
     - 425
     - 520
   * - 2 to 25 (RV0)
     - 4
     - 76
     - 100
     - 102
     - 101
     - 206
   * - 35 to 58 (RV2)
     - 28
     - 207
     - 259
     - 259
     - 290
     - 384

With rows drained one at a time the first figure was 1,599. Before the
three-row ordering, an RV2 iteration held about 59 scoreboard stall cycles and
22 cycles in which a fourth row waited for a bank, and a fourth bank alone gave
287 instead of 290. The three-row ordering alone gave 279 on RV2 and 412 on all
columns. With it the rows stall less often on the row just before them and run
into the bank limit instead, so the fourth bank is now worth 20 cycles on RV2
and 35 on all columns, for 19 Q buffer words and 6,912 record flops. The
block adds the load (N/Zc + 2 cycles), one drain of about 18 cycles and the
check pass when the last iteration did not converge. The readout overlaps the
next block's load.

The measurement also prints the cycles from offering a block to an idle
engine until ``load_done_o``. It was 70 at Zc 384 on BG1 with the whole job
table at the port, and the context read adds two cycles to it. A block that queues behind a busy engine has its context by the time
the engine is free, and the overlap cases check that it is still taken as the
final readout of the previous block begins.

The loop from a row's last read to the next row's first read of a shared
column sets most of the stalls. We measured its cost by delaying the
scoreboard release by one and by two cycles in a scratch copy of the design,
which is what an added pipeline stage in that loop does. ``make slot`` gives
the worst RV, which is RV2 in every run.

.. list-table::
   :header-rows: 1

   * - Loop
     - RV2 cycles per iteration
     - All columns
     - ``make slot``
     - RV2 before
     - All before
     - ``make slot`` before
   * - Seven cycles
     - 259
     - 377
     - 155,010
     - 290
     - 425
     - 172,616
   * - Eight cycles
     - 271
     - 395
     - 161,738
     - 306
     - 447
     - 181,619
   * - Nine cycles
     - 284
     - 419
     - 169,057
     - 325
     - 475
     - 192,349

Every added cycle in the loop now costs about 12 cycles per RV2 iteration
instead of 17, and about 7,000 cycles of slot time. The bound of 172,800 holds
with up to two added stages (3,743 cycles to spare at two).

Verification
------------

``dv/unit/engine/run.sh [SEED] [COUNT]`` lints the RTL (Verilator ``-Wall`` and
slang), generates COUNT cases with the reference model
(``wz_model.gen_engine``), builds ``tb_engine`` with ``--assert --timing`` and
compares ITERATIONS, SYN_OK, CRC_OK, NO_DATA and every hard-bit column of
every case. The bench serves ``rd_data_i`` with the two-cycle latency (noise
in other cycles), applies random back-pressure on ``hd_o`` and ``res_o``,
places the job in a random slot and has a 400,000-cycle watchdog per case.
A behavioural job table in the bench answers every context read one cycle
later with the table as it stood at the request. Every other slot holds an
empty context with its abort raised, and the job's own context is written in
the cycle the block is first offered, so a block started on a stale or wrong
context fails. Five ET CRC cases follow the random ones,
drawn by the generator (``--et-cases``) from blocks whose model decode passes
at its last iteration, passes at the iteration before the last, passes in an
iteration that also converged (so SYN_OK comes from the convergence flag kept
for the snapshot), or never passes, and a NO_DATA block with 3 to 12
iterations, which must run them all without a check. The second is drawn from BG1 blocks with four active rows and Zc of
300 or more, so that its check verdict can come after the last iteration's
rows have all been read. The bench prints how many blocks an overlapped check
stopped and how many of those verdicts came after the last row.

The filler blocks come next. They are BG2 blocks at Zc 4 to 8, sent at a
code rate of about 0.1 through heavy noise, which pass their CRC in an
iteration where a filler posterior is below zero and would fail it with that
sign. Three stop at an early check (iterations 7, 19 and 20 of 25) and one
passes at its last iteration. ``--et-cases`` and ``gen_lanes.py`` rebuild
them from their recipes in ``dv/tests/cases/engine_filler_blocks.txt`` and
stop with an error when a recipe no longer has that property.
``python3 -m wz_model.gen_engine --seed S --find-filler SECONDS`` searches for
more. Such blocks are rare. The two ten-minute searches that found these
gave five, none above Zc 8.

Four more cases check a DTX block, a block of an aborted job, an abort during
decoding and an abort raised while a row start waits at the snapshot interlock
(ET CRC on the RV0 columns at Zc 384, where a check can outlast an iteration).
The last case fails if the interlock never held, and the watchdog fails any
case that hangs. The overlap cases (``--overlap-cases``) offer a second block
while the first one decodes. Besides both results, they check that the second
block loads before the first result and that it is taken in the cycle the first
block's final readout begins, so the context read adds no time between blocks
that queue at the engine.

The bench then runs the same cases again with ``+long_stalls``. In that run
``hd_ready_i`` is held low for 8 to 40 cycles when the last column of a block
is first offered, and for as long at random elsewhere (3 % of cycles). Both
runs check that every hard-bit word carries the block's ``rob`` and that all
K/Zc words were taken before the result. The script adds the pass counts of
both runs. The ordering rule is also asserted in ``wz_engine``
(no result while the readout FIFO holds a word).

The abort cases follow. Besides a DTX block, a block of an aborted job, an
abort during decoding, an abort at the CRC check interlock, one in the
check-only pass and one during the final readout, the bench aborts 31 blocks
of noise or of the vectors at chosen cycles of each phase: the load, mid-row
on both base graphs, the check-only pass, a running CRC check and the
restore. A block of the vectors is offered as soon as the abort is raised.
Each case checks that the aborted block is reported with ``decoded`` 0, the
ABORTED flag and no hard-bit word, that its result and the next start both
come within 40 cycles of the abort bit, that ``load_done_o`` and
``blk_done_o`` pulse once per block, and that the next block matches the
model. Six more cases abort a block in its load, in its rows or while it waits
to start its final readout, behind a final readout of the block before it
that is held for 150 to 2,500 cycles. The next block must still be taken
within 40 cycles, and the results must keep their order.

A sweep then runs an ET syndrome block, an ET CRC block and a block stopped
by a passing check once without an abort and records every cycle at which
the block changes state, starts a CRC check or gets its verdict, up to its
final readout. Each block is run again with the registered abort landing one
cycle before, at and one cycle after each of these cycles, 80 cases at full
size, with the same checks.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``dv/unit/engine/run.sh``, seed 1
     - 852 passed, 0 failed (178 and 178 at full size, 196 and 196 at 16
       lanes, 97 in the 16-lane run on seed 4, the rest lint and the
       zero-start run)
   * - Engine free after an abort, every phase and the sweep
     - 7 cycles at worst, last read, write-back or restore at most 2 cycles
       after the abort bit
