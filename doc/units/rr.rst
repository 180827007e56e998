wz_rr
=====

wz_rr takes the block-aligned beats of wz_ingress and merges every LLR into the
soft buffer that wz_dispatch assigned to the block. Each LLR is added to its
circular-buffer position with saturation to -127..127 after every addition,
starting from the value already in the buffer (zero, or the prior that wz_harq
loaded). The unit works on one block at a time and has four modules.

* ``wz_rr`` holds the block state machine, spreads each beat over the row
  streams, computes each row's allowance and reports the finished block.
* ``wz_rr_rows`` holds the eight rows, picks the next row round robin and
  gathers its bank word from the row's queue.
* ``wz_rr_row`` is one interleaver row: a 64-entry LLR queue and the row's
  pointer (position, column, lane) into the circular buffer.
* ``wz_rr_rmw`` is the read-add-write pipeline on the soft-buffer port, with
  forwarding of the words still in flight.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``slots_i``
     - in
     - Per-slot job state, read by the assertions only
   * - ``ctx_slot_o`` / ``ctx_i``
     - out / in
     - Zc, Qm, BG, Ncb, K', K, F, E0, E1, N_E0 and the row start points, one cycle after the slot
   * - ``beat_i`` / ``beat_valid_i`` / ``beat_ready_o``
     - in / out
     - Block-aligned beats, ``count`` valid lanes, ``info`` valid on the last beat, ready from a flop
   * - ``blk_i`` / ``blk_valid_i`` / ``blk_ready_o``
     - in / out
     - Next block from wz_dispatch, taken only while the unit is idle
   * - ``sb_rd_valid_o`` / ``sb_rd_addr_o`` / ``sb_rd_data_i``
     - out / in
     - One bank word read per cycle, data SB_RD_LAT (2) cycles later
   * - ``sb_wr_valid_o`` / ``sb_wr_addr_o`` / ``sb_wr_data_o``
     - out
     - One whole bank word written per cycle
   * - ``done_o`` / ``done_valid_o`` / ``done_ready_i``
     - out / in
     - ``info`` of the block's last beat, after the block's last write

The soft-buffer address is the bank and the circular-buffer column (codeword
column minus 2). wz_dispatch routes the port to the buffer of the block that
was last accepted on ``blk_i``, so ``done`` must be accepted before the next
block is offered.

Block flow
----------

A block is accepted on ``blk_i`` first. ``ctx_slot_o`` carries the slot of
``blk_i`` directly, so the context of the block's job arrives in the next
cycle, which chooses E0 or E1 (block index below N_E0 or not) and latches
what the block needs. The setup assertion checks that the slot is busy,
accepted and on the lap of the block's ring index. A second setup
cycle converts each row's start point to a linear position and loads the row
pointers, and then beats are taken. The tag of every beat must equal the tag
of the block (assertion). After the beat with ``last``, the rows drain their
queues, the pipeline empties and ``done_valid_o`` is raised. An empty marker
(one beat with ``count`` 0) therefore goes straight to ``done`` without any
soft-buffer access.

The row start points are those of wz_seg, the position of element
i E_r / Qm for row i. A start point inside the filler is moved to the first
position after it.

Row streams
-----------

Beat lane k holds stream LLR n = n0 + k, which belongs to row n mod Qm. The
unit keeps n0 mod Qm as a phase, so row i takes lanes (i - phase) mod Qm,
Qm lanes apart, and appends them to its queue in one cycle. A beat is taken
only when every row has room for its share of one more beat (16 / Qm LLRs,
rounded up) after the beat that is still being spread and the word leaving in
the same cycle. A queue therefore never holds more than 64 LLRs.

This room test depends on the queue counts and on the row picked for the
current pop, which is too long a path to drive ``beat_ready_o`` directly (it
missed setup by 4.2 ps after placement). The port ready is therefore a flop,
high in ``StStream`` while a one-beat skid register is empty. A beat that
arrives while a row lacks room is held in the skid and spread from there as
soon as the room test passes, and the port ready is low until the skid is
empty again. The rows therefore see the same beat sequence as with a
combinational ready, so the rate is unchanged and no LLR is lost. With a
gap-free stream every block reaches ``done`` in the same cycle as before the
skid was added. Only the cycle in which the port takes each beat moves, and
with the smallest Zc the stream ends a few cycles earlier.

Each row walks its own pointer. The run of a row is the number of LLRs that
fit in the current bank word before the next bank boundary, the column end
(Zc), the filler start or Ncb. After a run the pointer advances, jumps from
the filler start to the first column after the filler, and wraps from Ncb to
column 0, lane 0. The run is recomputed in the cycle after each move, so a row
is served at most every second cycle.

Word selection
--------------

The rows are served round robin. A row is served once its queue holds a whole
run (or at the end of the block), and one bank word of up to 32 LLRs leaves
per cycle. Without repetition (E <= Ncb - F) every position receives at most
one LLR, so the order of service does not matter. With Qm 1 a position can
receive several LLRs, but all from the single row, which pops them in stream
order.

Repetition order
----------------

With repetition and Qm above 1, two rows can reach one position, and the
interface specification requires the additions in stream order. We keep the
round robin and limit how far each row may run ahead of the others.

Let L = Ncb - F be the buffer length and o_r the start of row r as an index
among the L kept positions. All rows advance in lockstep, one element per Qm
stream LLRs, so row r reaches kept position v at element (v - o_r) mod L, and
row y reaches every position exactly d(x, y) = (o_x - o_y) mod L elements
after row x. When o_x = o_y we take d(x, y) = 0 for x < y, because row x comes
first within a stream step, and d(x, y) = L for x > y. Element j of row x then
precedes element j + d(x, y) of row y in the stream, for every pair of rows.

The unit counts the elements each row has popped (p_r). Row y may pop element
t only when row x has already popped element t - d(x, y), that is when
t < p_x + d(x, y). The allowance of row y is the smallest p_x + d(x, y) - p_y
over the checked rows x, capped at 32, and the pop of row y is limited to
min(run, allowance). A row with allowance 0 is not served.

Only pairs with d(x, y) <= 64 are checked. A row queue holds at most 64 LLRs,
and the rows receive the stream in turn, so no row has been given more than
one element beyond another. The newest element of row y is therefore below
p_x + 65, and pairs further apart than the reorder window of 64 elements are
in order without a check. A buffer shorter than the window (limited-buffer
rate matching with a small Zc) needs no special case, because every pair is
checked on its own distance, including d = L for a tie. The checks are
enabled only with repetition and Qm above 1. An assertion checks the bound at
every pop with repetition, so that no row pops past element p_x + 64 of any
other row x.

Row starts are o_r = o_0 + r E / Qm (mod L), so d(x, y) depends only on the
signed difference x - y. Setup computes d(k, 0) and d(0, k) for
k = 1 .. Qm - 1. A pair with x > y uses d(x - y, 0) and a pair with x < y uses
d(0, y - x). The two differ unless E is a multiple of L, so the table must
never be indexed by (x - y) mod Qm.

Some distances deserve a closer look.

* Distance zero (E / Qm a multiple of L). Every row walks the same positions
  in the same step. Row y waits for every lower row, so each bank word is
  written by row 0, then row 1 and so on, and the forwarding in the
  read-add-write pipeline applies them in that order. Each link of this chain
  costs two cycles (counter, then allowance), so the rows drift apart by a few
  beats. The beat room is therefore sized by each row's share of a beat and
  not by 16 LLRs, which would stall the stream with four or more rows.
* Distance one. Row x runs one element behind row x + 1 and pops at most one
  element past it.
* Distance 64 or less. The rows are checked as above.
* Distance 65 or more, and its complement 65 or more. No check, and the
  queue bound keeps the order.

The popped counters are 8 bits wide and compared modulo 256. For a checked
pair p_y - p_x is at most 64 by the allowance and p_x - p_y at most 65 by the
queue bound, which is within the range of the comparison.

Setup converts the row starts to kept indices in the StStart cycle and
settles the distances and checks in the two cycles after it, while the first
beats arrive. With repetition the allowance is held at zero until then, and
without repetition it is always 32.

The allowance is computed from registered counters and registered itself.
The counter of another row can be one pop stale, which only makes the
allowance smaller. The counter of the row itself is always current, because a
row is never served in the cycle after its own pop (its run is recomputed
then).

The scheme cannot stall for good. Take the row m with the smallest p_m, the
lowest index among equals. Every checked d(x, m) is positive, or zero only for
x < m, which then has a larger count. Its allowance is therefore positive. When
beats are refused for lack of room some queue holds more than 48 LLRs, and row
m holds at most one fewer, which is more than a whole run. Row m can then be
served.

Read-add-write
--------------

A word is read at stage 0, its data returns at stage 2, and the sum is written
one cycle later. A read can miss up to three writes that are newer than the
RAM word (the write in flight and the two before it), so the pipeline compares
addresses and takes the newest of those words in place of the RAM data. The
port is never stalled, and consecutive words to one address are handled at
full rate. Lanes outside the run keep the value read, so the whole-word write
leaves them unchanged.

Measured rate
-------------

Rates are LLRs accepted per cycle with a gap-free stream and no back-pressure
on ``done``, from the unit testbench run ``full_rate`` (seed 1). The block
overhead is the time from the last beat to ``done``. The figures are printed
per case in ``full_rate.log`` of the build folder.

.. list-table::
   :header-rows: 1

   * - Case
     - Blocks
     - LLRs per cycle
     - Block overhead (cycles)
   * - Zc 384, no repetition, Qm 1 to 8
     - 30
     - 15.74 to 16.00, 15.98 over all
     - 8 to 19
   * - Zc 384, repetition with Qm above 1, E >= 1000
     - 31
     - 15.99 to 16.00, 16.00 over all
     - 9 to 22
   * - Zc 36, repetition, E 1.5 to 4 times the buffer, Qm 2 to 8
     - 8
     - 15.95 to 16.00
     - 9 to 19
   * - Zc 36, rows 0, 1, 64 and 65 apart, Qm 2 to 8
     - 28
     - 11.98 to 16.00, 15.35 over all
     - 9 to 23
   * - Zc 15, rows 0, 1, 64 and 65 apart, Qm 2 to 8
     - 28
     - 10.12 to 16.00, 14.89 over all
     - 13 to 35
   * - Zc 36, no repetition, Qm above 1
     - 9
     - 14.86 to 16.00
     - 10 to 16
   * - Zc 15, no repetition, Qm above 1
     - 8
     - 8.00 to 16.00
     - 13 to 17
   * - Zc 2 to 5, repetition with Qm above 1
     - 17
     - 2.97 to 16.00
     - 40 to 181
   * - Zc 3, limited buffer of 21 to 28 positions, rows 0 or 1 apart
     - 5
     - 5.29 to 15.67
     - 64 to 106
   * - Zc 2 and 3, Qm 1
     - 6
     - 1.52 to 13.33
     - 37 to 77
   * - Zc 15 and 36, Qm 1, E 641 to 2,572
     - 4
     - 7.94 to 9.23
     - 12 to 15

A row pops at most one run every second cycle, and a run never crosses a
column, so a column of Zc LLRs takes ceil(Zc / 32) pops and a row moves at most
Zc / (2 ceil(Zc / 32)) LLRs per cycle. That is 16 when Zc is a multiple of 32,
9 at Zc 36 and 7.5 at Zc 15. With Qm 1 this is the limit. Short blocks run
faster than these limits because the queues absorb them.

With repetition the rate is that of the same block without repetition, except
where two rows are within a few positions of each other and Zc is small. A
row that trails another by 0 or 1 position can pop only two cycles after the
pop it waits for, so the pair shares the two-cycle slot. The slowest such
cases measured are Qm 2 with rows 0 or 1 apart, at 12.0 LLRs per cycle with
Zc 36 and 10.1 with Zc 15. At Zc 384 every repetition case ran at 15.99 LLRs
per cycle or more.

The low-rate QPSK slot of ``make slot`` (BG1, Zc 384, four blocks with E about
3.2 times the buffer) streams with 514 cycles of back-pressure in total, and
its last completion is written 24,071 cycles after the first LLR.

Verification
------------

The testbench (``dv/unit/rr``) runs wz_rr against a behavioural soft buffer
with valid bits and a read latency of 2, and compares the whole image, the
touched columns and ``done`` after every block. Invalid words are filled with
noise that must never be read back. ``run.sh`` builds into ``build/rr`` (or
``BUILD_DIR``) and prints ``N passed, N failed``. A small job table in the
bench supplies the slot state in the same cycle and answers the context read
from a register one cycle after the slot.

* ``gen_rr_cases.py`` writes 217 cases in the rate-recovery vector format.
  Expected images come from the reference model (``rm.recover``) and must
  agree with a per-LLR loop written from the interface specification. py3gpp
  cross-checks the positions of every one-layer case with Ncb = N
  (``nrRateMatchLDPC``) and the values of those without saturation or prior
  (its ``_rateRecover`` routine, skipped when E is an exact multiple of the
  buffer length).
* The cases cover Qm 1 to 8, layers 1 to 4, RV 0 to 3, BG1 and BG2, Zc 384, 64,
  36, 15, 5, 3 and 2, filler, repetition with saturating values, rows that walk
  the same positions side by side, limited-buffer RV3 wrapping across the
  filler, and nonzero priors.
* Repetition throughput cases use Qm 2, 4, 6 and 8 with E from 1.5 to 4 times
  the buffer length, at Zc 384 and 36, with saturating values and a prior.
* Row-distance cases set the closest pair of rows 0, 1, 64 and 65 positions
  apart (64 is checked, 65 relies on the queue bound), with the higher row
  ahead and, for 1, 64 and 65, also behind. They run at Zc 384 (Qm 2, 4, 6
  and 8, with E / Qm a multiple of the buffer for distance zero at Qm 2, 4
  and 8) and at Zc 36 and 15 for every Qm above 1. Further cases at Zc 384
  put rows 24, 32 and 40 apart in both directions, and one case
  (Qm 4, F 56, E = 2L - 4) has rows 0 and 2 two positions apart one way and
  L - 2 the other, so a table indexed by (x - y) mod Qm would fail it.
* Five cases use a limited buffer of 21 to 28 positions at Zc 3, shorter than
  the window, with rows level or one apart.
* The generator fails a repetition or row-distance case whose image does not
  change when the LLRs are applied in reverse order, so the order of the
  saturating additions matters in each of them. It prints the number of
  positions that change.
* The bench puts E in E0 or E1 at random and fills the other entry with values
  that would misplace every LLR. Empty block markers are mixed in.
* The ``gaps`` run uses 30 % input gaps and 70 % ready on ``done``. The
  ``full_rate`` run has neither, prints the LLRs per cycle of every case, and
  fails a Zc 384 block with E >= 1000 below 15.5 LLRs per cycle without
  repetition and below 15 with repetition.
* When the reference model provides ``wz_model.gen_rr``, its vectors run too.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``gaps``
     - 232 passed, 0 failed
   * - ``full_rate``
     - 232 passed, 0 failed
   * - ``model`` (40 cases of ``wz_model.gen_rr``, seed 1)
     - 43 passed, 0 failed
   * - ``model_long`` (100 cases of ``wz_model.gen_rr``, seed 2)
     - 107 passed, 0 failed
   * - ``dispatch`` (see the wz_dispatch note)
     - 1 passed, 0 failed

The pass counts include the empty block markers.
