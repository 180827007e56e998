wz_pol_dec
==========

wz_pol_dec is the CRC-aided successive-cancellation list decoder of the UCI
path, list size 8. It decodes one segment at a time from a channel buffer of
wz_pol_src, with the bit kinds of that buffer from wz_pol_cons, and sends the
chosen path's K information bits to wz_pol_out. The arithmetic is that of the
interface specification, section "Polar decoding", bit for bit. The unit has a
bench of its own and sits in wz_top inside wz_uci.

The unit has these files:

* ``wz_pol_dec`` takes blocks, loads them, runs the phases and forms the
  output words.
* ``wz_pol_ctl`` walks the decoding tree and holds the path pointers, two
  ``wz_pol_ptr`` tables (LLR stages and partial-sum stages).
* ``wz_pol_llr`` holds the channel copy, the LLR stages and the f and g units
  (``wz_pol_fg``, 16 lanes per path).
* ``wz_pol_psum`` holds the partial sums.
* ``wz_pol_path`` holds the path metrics, the parity-check and CRC registers
  and the metric offset, forms the candidates and applies the survivors.
* ``wz_pol_sel`` keeps 8 of 16 candidates in rank order.
* ``wz_pol_trace`` records the survivors, picks the output path and traces
  its bits back into output words.
* ``wz_pol_mask`` holds the block's copy of the bit kinds.
* ``wz_pol_dec_pkg`` holds the operation structs, the fixed-point functions and
  the stage RAM layout.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``blk_i`` / ``blk_valid_i`` / ``blk_ready_o``
     - in / in / out
     - ``wz_pol_blk_t`` from wz_pol_src, taken when the decoder is idle
   * - ``chrd_o`` / ``chrd_valid_o``, ``chrd_data_i``
     - out, in
     - Channel buffer reads (``wz_pol_chrd_t``), the 16 saturated LLRs
       (``wz_pol_chword_t``) ``POL_CHBUF_RD_LAT`` cycles later
   * - ``mask_rd_o`` / ``mask_rd_valid_o``, ``mask_rd_data_i``
     - out, in
     - Bit-kind reads (``wz_pol_mask_rd_t``), 32 kinds
       (``wz_pol_mask_word_t``) ``POL_MASK_RD_LAT`` cycles later
   * - ``release_valid_o`` / ``release_buf_o``
     - out
     - One pulse per decoded block, once its LLRs and kinds are copied
   * - ``dout_o`` / ``dout_valid_o`` / ``dout_ready_i``
     - out / out / in
     - ``wz_pol_dout_t`` words to wz_pol_out, c_(32w) in bit 0, the
       segment's ``wz_pol_res_t`` on the last word

The configuration struct gives the list size (``pol_list``, 2, 4 or 8, all
three run by the bench). Each path has 16 f and g units, one per LLR of a
channel word (``POL_CHUNK`` in the package). The block, read, word and output
types are type parameters.

Block flow
----------

A decoded block runs through four phases, one block at a time.

* Load. The N/16 channel words and N/32 kind words are read at one per cycle
  each and copied into the decoder's channel RAM and kind RAM. The buffer is
  released as soon as the last word has arrived, so rate recovery can refill
  it and wz_pol_cons can rebuild its kinds while the block is decoded.
* Decode. The tree walk below, from leaf 0 to leaf N - 1.
* Choice. The active paths are ranked by final metric through the selector.
  With CRC11 the first path in rank order whose CRC register is zero is
  chosen, else rank 0. With CRC6 rank 0 is chosen. The CRC result is that
  of the chosen path, and the metric is min(OFS + PM_0, 4095).
* Traceback and output. The chosen path's bits are traced back and written
  into a word buffer, which is then sent from word 0, ceil(K/32) words.

A marker block (``dtx``, ``llr_err`` or ``aborted`` set) is not read. It
passes at once as one word with count 0 and ``last`` set. Its buffer is not
released by the decoder, since wz_pol_src frees it at the hand-over.

Tree walk
---------

Stage s holds 2^s LLRs per path, stage log N being the channel. For leaf 0
the walk runs f from stage log N - 1 down to stage 1. For an even leaf i > 0
it runs g at stage t (the trailing zeros of i), then f down to stage 1. The
leaf LLR itself is formed in the leaf cycle from the stage-1 pair, f for an
even leaf and g with the previous bit for an odd one.

* Stages 5 to 9 and the channel are in RAM, and an operation there takes one
  chunk of 16 LLRs per path and cycle over four stages: read (E0), pointer
  select (E1), f or g (E2) and write (E3). The next operation starts after the
  last write.
* Stages 1 to 4 are flops. An operation that writes stage 3 or below reads
  and writes in one cycle.
* A frozen or parity-check leaf takes one cycle, in which every path takes
  its bit and grows its metric. An information leaf takes four: candidates,
  pairwise compare, rank and placement, and the survivor update.

The stage RAM has two banks, the first and second half of each stage, so that
f and g read one word of each. A word holds the same chunk of all eight
copies (1,024 bits), so all paths read and write in step, and each path picks
the copy its pointer names.

Path pointers
-------------

Each path holds, per stage, a pointer to the physical copy it reads. A write
of a stage puts path p's values in copy p and points p at it. A selection
copies the parent's pointer row into the survivor's slot, so no LLR is moved.
A copy another path still reads is therefore replaced only when that path also
writes the stage, in the same operation. The partial sums of left children
at stages 4 to 8 use the same scheme with a table of their own. The rule is
checked by an assertion in ``wz_pol_ptr`` and proved on ``wz_pol_ctl`` (see
Verification).

Partial sums
------------

When leaf i is decided, it closes the subtrees of the stages below its
trailing ones, and their sums fold into the partial sums of the left child
that closes. Stages 0 to 3 of these are registers per path (15 bits), copied
from the parent at a selection. From stage 4 on, a leaf only folds the small
stages into 16 bits, and the next g operation folds in the stored stages
chunk by chunk: chunk c of the left child at stage t is that fold plus, for
each stage s from 4 to t - 1 whose bit s - 4 of c is clear, chunk c mod
2^(s-4) of stage s. The g operation stores the chunk it used, as the left
child's sums of stage t, for the folds after it. Stage 9's sums are used once
and not stored.

Selection
---------

The selector registers the 16 candidates, compares every pair in the next
cycle (for i below j, candidate i is ahead of j when it is active and j is
not, or both are and i's metric is not larger), and in the third counts for
each candidate the candidates ahead of it. Slot r takes the active candidate of count r. Ranks
of active candidates are distinct, so each slot has at most one. In the
update cycle each survivor takes its parent's pointers, partial sums,
parity-check and CRC registers, and its metric less the rank-0 metric, which
is added to the offset OFS with saturation.

Traceback
---------

Every information bit records each slot's parent and bit, four bits to a
256-entry history row. After the choice the rows are read from the last back
to the first, one per cycle, following the chosen slot through its parents,
and each group of eight rows is written as one output word.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Shape
     - Holds
   * - Channel banks A and B
     - 2 x 32 x 128
     - First and second half of the channel LLRs
   * - Stage banks A and B
     - 2 x 31 x 1,024
     - Stages 5 to 9 of all copies
   * - Partial sums, stages 6 to 8
     - 4, 8 and 16 x 128
     - Left-child sums of all copies (stages 4 and 5 are flops)
   * - History
     - 256 x 128
     - Parent and bit of every slot at every information bit
   * - Output words
     - 32 x 32
     - The chosen path's bits
   * - Kinds
     - 32 x 64
     - The block's bit kinds

Cycles
------

The bench's measure run gives, from the hand-over to the last output word
with no stalls: 142 cycles for N = 32 with K = 18, 764 for N = 256 with
K = 31 (the HARQ-ACK case), 3,006 for N = 1,024 with K = 75 and 5,606 for
N = 1,024 with K = 864 (the largest case). A block costs about N/16 cycles of
load, 4 cycles per information bit, one per other leaf, one per flop
operation, chunks plus three per RAM operation and K/4 cycles of traceback.

Synthesis
---------

``make synth`` (Yosys and OpenSTA, ASAP7 RVT slow corner, 2,604 ps, before
placement, RAM wrappers as black boxes) gives 143,971 cells (15,866 square
micrometres) and 595 port bits besides the ten RAMs. The worst setup slack is
+1,150.9 ps, on the path from a stage-1 LLR pointer in wz_pol_ctl through the
leaf LLR into a path metric. No input reaches an output in the same cycle.

The unit is far past the 40,000-cell layout budget, so it is laid out by
sub-unit (``syn/pnr_split.txt``). The flow's synthesis turns RAMs of 4,096
bits and less into flops, the two channel banks and the partial-sum RAMs among
them, so its counts exceed the share of each sub-unit in the figure above.

.. list-table::
   :header-rows: 1

   * - Sub-unit
     - Size
     - Instances
     - Cells
     - Port bits
   * - ``wz_pol_llr``, RAM wrappers cut out
     - list size 2
     - 1
     - 16,654
     - 1,900
   * - Channel bank (``wz_ram_1r1w``, 32 x 128)
     - full
     - 2
     - 22,752
     - 269
   * - Stage bank (``wz_ram_1r1w``, 31 x 1,024)
     - full
     - 2
     - 25 (23 of them register-file macros)
     - 2,061
   * - ``wz_pol_ctl``
     - full
     - 1
     - 5,578
     - 477
   * - ``wz_pol_psum``
     - full
     - 1
     - 35,061
     - 449
   * - ``wz_pol_path``
     - full
     - 1
     - 6,143
     - 627
   * - ``wz_pol_sel``
     - full
     - 1
     - 9,645
     - 348
   * - ``wz_pol_trace``
     - full
     - 1
     - 8,117
     - 260
   * - Remaining top (``wz_pol_mask`` and the sequencer)
     - full
     - 1
     - 14,565
     - 3,492

Most of the unit is in wz_pol_llr, whose pointer select and f and g units
grow with the list size. Alone at list size 8 it has 153,903 cells, and with
its RAM wrappers cut out it still has 40,051 at list size 4, so its layout
runs at list size 2 and its banks are laid out on their own. A layout of it
at list size 8 needs its datapath split, for example into groups of lanes.
The leaf LLR of wz_pol_llr is formed from its pointer inputs in the same
cycle, so its own layout has an input-to-output path, timed against both port
budgets.

Bench
-----

``dv/unit/pol_dec/run.sh`` lints the unit with Verilator ``-Wall`` and slang,
writes the model's decoder vectors (``python3 -m wz_model.uci_vectors --units
dec``, 40 random cases beside the directed ones) and runs every block three
times. Each run compares the bits, count, ``last``, CRC result and metric of
every output word with the model, and checks the block fields it carries. A buffer model serves
reads with two cycles of latency, scrambles a buffer once it is released or
handed over with a marker, and fails a read or release of a buffer the
decoder does not hold.

* The default run stalls the hand-over and the output at random and adds a
  marker block after every seventh block (DTX, read error and abort in turn).
* The heavy run stalls harder, adds a marker after every third block and
  starts from random flop values.
* The measure run has no stalls and no markers and prints the cycles per
  block, summed up by ``cycles.py``.
* Two more builds, at list sizes 4 and 2 (``-GPOL_LIST=4``, ``-GPOL_LIST=2``),
  run the default stalls on the model's decoding at the same list size of
  the directed cases and 10 random ones (``--list-size``). The three builds
  and their vector sets are made side by side.

Verification
------------

Five proofs sit in ``dv/formal``.

* ``pol_sel`` proves on ``wz_pol_sel`` with four paths (8 candidates) and
  3-bit metrics that the survivors are min(4, active) active candidates in
  slots 0 up, in rank order under the tie rule, and that every active
  candidate left out ranks behind the last survivor. The proof is bounded at
  depth 8, which covers the pipeline, and assumes counting facts that
  ``pol_count`` proves on free inputs. At eight paths the whole property is
  checked in the formal random simulation only.
* ``pol_sel_rank`` proves by k-induction at eight paths (16 candidates) and
  4-bit metrics that the ranks of the active candidates are correct and
  distinct and that each slot holds the candidate of its rank.
* ``pol_count`` proves the counting facts on free sets of 8 members.
* ``pol_ptr_walk`` proves, by PDR on ``wz_pol_ctl`` with eight paths, N of 32
  or 64, free bit kinds and free survivor parents, that the walk reads a stage
  only after writing it in the same block, never applies a selection beside a
  stage write, and writes only stages that have pointers.
* ``pol_ptr`` proves, by k-induction on the same harness with those three
  facts assumed, that every active path reads each stage through a pointer to
  the copy that holds its own values.
