wz_pol_cons
===========

wz_pol_cons builds the bit kinds of one channel buffer for the polar decoder,
following TS 38.212 section 5.3.1.2 with the rules of the interface
specification. Each index u_0 to u_(N-1) is frozen, information or parity
check (``pol_bit_e``). There are two mask sets, one per channel buffer, held
apart from the LLR storage, and the unit builds one set at a time.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``req_i`` / ``req_valid_i`` / ``req_ready_o``
     - in / in / out
     - Buffer and code of one construction (``wz_pol_cons_req_t``), ready while idle
   * - ``done_o``
     - out
     - Per buffer, high from the end of its construction until the next request for it is accepted
   * - ``mask_rd_valid_i`` / ``mask_rd_i``
     - in
     - Mask word read (``wz_pol_mask_rd_t``), only of a buffer whose ``done_o`` is high
   * - ``mask_valid_o`` / ``mask_o``
     - out
     - 32 bit kinds of the word, ``POL_MASK_RD_LAT`` (2) cycles after the read

Construction
------------

The constant tables are in ``wz_pol_seq_pkg``, which
``scripts/gen_pol_seq.py`` writes from the reliability sequence in the
installed py3gpp (TS 38.212 table 5.3.1.2-1) and from its own transcription of
the sub-block interleaver pattern (table 5.4.1.1-1), which it checks against
py3gpp. The package holds the sequence as 128 words of 8 entries, most reliable
first, the rank of every index as 32 words of 32, and P and its inverse.

A construction runs in two passes.

* The walk reads one sequence word per cycle from Q_1023 downwards. An entry is
  eligible when it is below N and not frozen by rate matching. Eligible entries
  are numbered in walk order, so pick c is the (c + 1)-th most reliable index
  of Q_I,tmp. Picks below K + n_PC form Q_I. The walk records the rank of the
  last such pick, the indices of picks K to K + 2 that are parity checks (K + 1
  and K + 2 only, with n_PC^wm), and among picks below K the first one of
  smallest weight (popcount, the log of the row weight). It stops once K + n_PC
  picks are counted, so it takes at most 128 cycles.
* The fill computes one mask word of 32 indices per cycle and writes it to the
  buffer's mask set. An index is information when it is not frozen by rate
  matching and its rank is at or above the recorded one, and a parity check
  when it is also one of the recorded indices.

An index i is frozen by rate matching when J^-1(i) falls in the punctured or
shortened range. J^-1 maps the sub-block of i back through the inverse pattern
and keeps the offset, so no search is needed. Puncturing also freezes the
indices below ceil(3N/4 - E_r/2) when E_r >= 3N/4, else below
ceil(9N/16 - E_r/4), both computed by shifts and adds.

From request to ``done`` a construction takes at most 135 cycles in the unit
testbench. Small N takes the longest, because their eligible entries are
spread over the whole sequence and the walk passes all 128 words. The smallest
block with N = 1,024 (E_r = 513) takes about 260 cycles to rate-recover, so
large blocks never wait for their masks. A block of N = 32 to 128 with a small
E_r can fill in fewer cycles than its construction and then waits up to about
130 cycles for it.

The mask sets are one 64 by 64-bit RAM behind ``wz_ram_1r1w`` (buffer bit and
word as address). Its write port belongs to the fill and its read port to the
decoder.

Synthesis
---------

``make synth`` (Yosys and OpenSTA, ASAP7 RVT slow corner, 2,604 ps, before
placement, RAM wrappers as black boxes) gives 11,033 cells
(1,331 square micrometres) and 120 port bits. The worst setup slack is
+996.0 ps, from the code length of the request through the puncturing limit
to its register. No input reaches an output in the same cycle. The flow's
synthesis for layout gives 34,141 cells, within the 40,000-cell layout
budget, so the unit is laid out whole. The reliability sequence and the rank
table are constant arrays of 10,240 bits each, which the flow reads as
read-only memories, so ``syn/run_pnr.sh`` raises the flow's memory size check
to 10,240 bits for this unit.

Verification
------------

The testbench (``dv/unit/pol_cons``) builds every case into the two buffers in
turn and reads each buffer back in random word order while the next case builds
in the other. It checks every mask word and the read latency. ``run.sh`` lints
the unit with Verilator ``-Wall`` and slang, checks that the committed package
equals the generator's output, and prints ``N passed, N failed``.

* The model's construction vectors (``wz_model.uci_vectors --units cons``, 29
  directed codes and 120 random ones) cover every rate-matching mode, N from 32
  to 1,024, puncturing on both sides of 3N/4 and K + n_PC = E_r.
* ``gen_cases.py`` adds 52 codes from the model's library: parity-check codes
  with and without n_PC^wm, 6 of them with a tie for the smallest weight,
  puncturing on both sides of 3N/4 and shortening.
* The ``gaps`` run has random request and read gaps, ``back_to_back`` none.

A tie for the smallest weight inside one sequence word of 8 entries does not
occur for any valid code, so the tie order within a word is not exercised.
