Reference model
===============

The reference model in ``dv/model`` is a bit-exact transaction-level model of
the decode subsystem, written in Python with NumPy from the interface
specification alone. It produces the expected values for every RTL test, and
it is checked against py3gpp where py3gpp covers the same function.

What the model covers
---------------------

* Descriptor decoding, segmentation and every validation status in order.
* Stream policing rules 1 to 4, early TLAST, overrun and zero fill. The
  inactivity timeout is modelled only where the outcome cannot depend on cycle
  timing: a stream that has ended for good, and a stall that the test marks
  on a beat and makes longer than TIMEOUT for the jobs it names. Beats dropped
  by rules 3 and 4 or discarded after an earlier job's G LLRs neither advance
  nor restart it. They advance the tail guard, one cycle per beat, which
  closes the current job as the timeout does after 2^20 such cycles with no
  beat taken by it. Rule 2 looks at every later job
  up to seven past the first accepted job at or after the current one. That
  job cannot leave the table before its stream closes, while a rejected job
  can, so a run of rejected jobs lets the table reach further than seven
  jobs past the current one. A job that takes G LLRs without TLAST closes
  at once, and the next job is current while its later beats are discarded.
* Clamping and descrambling with the TS 38.211 Gold sequence (clamping only
  when DESCR_OFF is set), SAT_CNT, MAG_SUM and DTX.
* Rate recovery in stream order with saturation after every addition,
  including repetition, filler and limited-buffer rate matching.
* The fixed-point layered offset min-sum decoder with active rows, convergence,
  the three ET modes, the check-only pass, the CRC rule with its all-zero and
  NO_DATA cases, and blocks that are not decoded.
  Filler decisions count as 0 in the CRC checks and the hard bits, although
  a filler posterior can fall below zero. ``filler_search`` also decodes with
  the filler signs, only to find the blocks of the ``filler_*`` tests, whose
  outcome differs between the two.
* HARQ flush and combine, the integrity and write-error paths, and the header
  and line layouts with their CRC-32. A combine block that is DTX or an empty
  abort marker reads its header and the lines of a usable prior, takes
  PRIOR_ABSENT or HARQ_INTEGRITY from them, and writes nothing.
* Hard-bit packing, the TB check, reports, completion records and the job
  status and flags.
* Job aborts at a stream position or after a number of the job's HARQ
  bursts, with the iteration count of a block stopped in an engine left open.
* HARQ-ACK multiplexed on a PUSCH as TS 38.212 clause 6.2.7 places it, and
  the demultiplexer upstream of the block that descrambles the whole
  codeword and removes the HARQ-ACK LLRs (``uci_mux``), for stimulus only.
* The downlink encoder (``dl``): payload bits, TB and code-block CRCs,
  segmentation and filler, LDPC encoding, bit selection with repetition and
  limited-buffer rate matching, bit interleaving, the packed coded bits of a
  job and its completion record.
* Every outcome of the downlink error table: descriptor read error, each
  validation code, an error on a given payload beat, a coded-bit write error,
  a completion write error with its restart, and an abort before block n.
* The polar UCI path from validation to the payload bytes, with the bit-exact
  list decoder, and a UCI job's completion record, payload bytes and
  interrupt causes for every row of the UCI error table (UCI model below).
  The UCI registers and ring pointers are not modelled.

Descriptor read errors other than through the fault file, the register block
and all timing are outside the model.

Cross-checks with py3gpp
------------------------

The checks run with ``python3 -m pytest -q dv/model/tests`` or
``python3 dv/model/tests/run_all.py``.

.. list-table::
   :header-rows: 1

   * - Function
     - Checked against py3gpp
   * - Segmentation (C, Zc, K, F)
     - ``getCBSInfo`` and ``nrCodeBlockSegmentLDPC`` on random sizes of both graphs
   * - CRC24A, CRC24B, CRC16
     - ``nrCRCEncode`` and ``nrCRCDecode``
   * - Scrambling sequence
     - ``nrPRBS``
   * - LDPC encoder
     - ``nrLDPCEncode`` for BG1 and for BG2 with K_b = 10
   * - Rate matching (transmitter)
     - ``nrRateMatchLDPC``, one layer, Ncb = N, every Qm and RV
   * - Rate recovery
     - ``nrRateRecoverLDPC``, one layer, Ncb = N, no saturation
   * - Decoder
     - Noiseless codewords decode in one iteration with SYN_OK, and noisy BG1
       blocks at high SNR give the same hard bits as ``nrLDPCDecode``
   * - Downlink job
     - The coded bits of whole jobs built from ``nrCRCEncode``,
       ``nrCodeBlockSegmentLDPC``, ``nrLDPCEncode`` and the per-block rate
       matcher of ``nrRateMatchLDPC``: every Qm, both graphs, every RV,
       several layers, repetition, BG2 Zc 2 with filler and CRC type none,
       C = 1 with CRC16, C = 152 and odd E with Qm 1

Some parts cannot be checked against py3gpp:

* ``nrRateMatchLDPC`` and ``nrRateRecoverLDPC`` fix Ncb to N and the matcher
  accepts one layer only. Several layers and limited-buffer rate matching are
  therefore checked only against the model's own transmitter, which uses the
  same position rule as the recovery.
* ``nrRateRecoverLDPC`` adds repeated values without saturation and fails when
  E is an exact multiple of the buffer length, so the comparison uses small
  LLRs and avoids those lengths. Saturation order is covered by directed tests
  of the model.
* ``nrLDPCEncode`` chooses the lifting set from K_b Zc, which is wrong for BG2
  with K_b below 10. For those sizes the model's encoder is checked by its
  syndrome.
* ``nrLDPCDecode`` is floating-point min-sum, so agreement is only expected on
  blocks that both decoders correct. The fixed-point behaviour (saturation of
  check inputs at 63, posteriors at 511, the offset) is defined by the
  specification and checked only by the model's own directed tests.
* HARQ images, policing, reports and completions have no counterpart in
  py3gpp.
* ``nrRateMatchLDPC`` asserts one layer, so the downlink checks compute E_r
  themselves and call its per-block routine. It also fixes Ncb to N, so
  limited-buffer rate matching of the downlink is checked against a direct
  transcription of the selection and interleaving loops of TS 38.212
  clauses 5.4.2.1 and 5.4.2.2 in the test file, which shares no code with
  the model.
* The default ``nrLDPCEncode`` algorithm fails on BG2 blocks with K_b below
  10 (B of 640 or less). The Zc 2 case uses its second algorithm
  (``thangaraj``), whose choice of the lifting set is right for Zc 2.
* ``nrCRCEncode`` needs minutes for the 1.28 Mbit transport block of the
  C = 152 case, so that case attaches its TB CRC with the model. Its CRC24A
  is checked against ``nrCRCEncode`` on shorter inputs.

Downlink model
--------------

``dl.run_job`` takes a downlink descriptor, the payload bytes and the events of
the job (``DlEvents``) and returns the coded bits of every block, the bytes
written at OUT_ADDR and the 32-byte completion record. ``dl.run`` models a
ring of jobs and applies DUP_TAG against the previous three jobs that were not
descriptor errors, which assumes they are still in the table.

The outcome of each event follows the downlink error table:

.. list-table::
   :header-rows: 1

   * - Event
     - Status
     - BLOCKS_WRITTEN
   * - ``desc_err``
     - DESC_ERR, TAG, C and COOKIE 0
     - 0
   * - Failed validation
     - The rule's code
     - 0
   * - ``payload_errors`` (beat indices from PAYLOAD_ADDR)
     - PAYLOAD_ERR
     - Blocks before the first block that has a bit on a failed beat
   * - ``out_error_addr`` inside the written bytes
     - OUTPUT_ERR
     - C
   * - ``abort_before`` n
     - ABORTED with ABORT_SEEN
     - n, or C when n is larger
   * - ``cmpl_write_error``
     - Unchanged, the record is written again after DL_RESTART
     - Unchanged

A block's payload bits are the TBS bits of the payload followed by the TB CRC,
split into blocks of K' - L_CB bits. The TB CRC is not read from memory, so a
block only touches the beats that hold its payload bits.

UCI model
---------

The polar UCI path is modelled in ``uci`` (code parameters, validation,
segmentation, the job encoder, stimulus, job decoding and payload packing),
``polar`` (construction, encoder, rate matching and rate recovery) and ``scl``
(the list decoders). The reliability sequence of TS 38.212 table 5.3.1.2-1 is
read at run time from the installed py3gpp package, and the sub-block
interleaver pattern is typed in.

``uci.validate`` gives the status of a descriptor in the contract's order and,
for an accepted one, the code (C, A', the filler bit, K, the CRC, n_PC,
n_PC^wm, E_r, N, the rate-matching mode and T). ``polar.construct`` gives the
kind of every index u_0 to u_(N-1). ``uci.encode_job`` produces the
rate-matched bits of a whole job, segment 1 directly after segment 0.
``uci.channel_bytes`` turns coded bits into memory bytes over BPSK and AWGN at
``uci.LLR_SCALE`` = 4 LSBs per natural LLR unit, the input scale of the
interface specification, and the vectors and the figures use that scale.

On the receive side ``polar.Recovery`` takes the E_r memory bytes of one block
and returns, per natural position, the full-width sum, the written bit and the
decoder input (saturated once, 0 or +127 when unwritten), with the magnitude
sum and the DTX decision for a threshold. ``scl.decode`` is the bit-exact
CA-SCL decoder with list 8. It returns the K bits of the chosen path, its CRC
result, the reported metric (the offset OFS plus the rank-0 final metric,
saturated at 4095), and for debugging the chosen slot, the number
of information bits at which the eighth and ninth candidates tied, and the
number of leaves at which a metric saturated. ``uci.decode_job`` runs a job's
blocks through recovery and decoding and forms the payload bits, the packed
bytes, the payload bits written and the status. An early end is given as the
first segment that is not decoded and its reason (LLR read error or abort).

The decoder keeps one LLR array per stage and path and copies the arrays of
every stage at each selection, which is slow but leaves no room for a stale
path pointer. A block of N = 1,024 takes about 0.1 to 0.25 s.

``scl.decode_float`` is the floating-point reference with the same tree, the
same candidate ranking, survivor placement and CRC rule, but the exact box-plus
f and the exact path metric ln(1 + exp(-(1 - 2u) L)). With the ``MinSum``
arithmetic and list 1 it is a min-sum SC decoder, which is how its tree is
compared with py3gpp.

UCI jobs
~~~~~~~~

``uci_job.run_job`` takes a UCI descriptor (``UciDescriptor``, or its 64 bytes
read with the ignored bits masked), the LLR bytes from LLR_ADDR on, the value
of UCI_DTX_THRESH and the events of the job (``UciEvents``). It returns the
32-byte completion record, the payload bits written (a_0 to a_(W-1)) and the
ceil(W/8) payload bytes, the UCI_IRQ_STATUS causes the job sets, its
increments of the rejection, block, CRC-failure and DTX counters, and the
number of LLR beats read (a shared beat once per segment). ``uci_job.run``
gives each job of a ring its ring index. There is no DUP_TAG rule, so the jobs
are independent.

.. list-table::
   :header-rows: 1

   * - Event
     - Status
     - W
   * - ``desc_err``
     - DESC_ERR, TAG, C and COOKIE 0
     - 0
   * - Failed validation
     - The rule's code, C 0 for UCI_SMALL_A and UCI_BAD_A
     - 0
   * - ``llr_error_beats`` (beat indices from LLR_ADDR)
     - UCI_LLR_ERR with LLR_ERR
     - Bits of the segments before the first segment that has a failed beat
   * - UCI_DTX_THRESH, or an all-zero segment
     - UCI_DTX with DTX_r
     - A, the DTX segment's bits as zeros
   * - A decoded segment that fails its CRC
     - UCI_CRC_FAIL with CRC_FAIL_r
     - A, the rank-0 path's bits
   * - ``out_error_beats`` (beat indices from PAYLOAD_ADDR) inside the written
       bytes
     - OUTPUT_ERR with OUT_ERR
     - Unchanged
   * - ``abort_before`` n
     - ABORTED with ABORT_SEEN
     - Bits of the segments before n, or A when n is C or more
   * - ``cmpl_write_error``
     - Unchanged, the record is written again after UCI_RESTART
     - Unchanged

Flags combine and the status follows the specification's precedence, so an
abort after a failed LLR beat reports ABORTED with LLR_ERR and ABORT_SEEN. An
abort before the segment with the failed beat ends the job first, and that
beat is never read. A rejected job with ``abort_before`` set reports
ABORT_SEEN, which the specification allows but does not require, so a test
that cannot place the abort before the completion starts must mask that bit.
After a failed LLR beat the number of beats read is an upper bound, because
the reads of the failed segment that were issued before the error response
depend on timing.

Readings
~~~~~~~~

These points are not settled by the contract and are modelled as follows:

* With C = 2 and an odd E_UCI, the last LLR of the job is not read
  (2 E_r = E_UCI - 1).
* An abort or LLR read error that falls after the last segment changes
  nothing. A job that ends early writes ceil(bits/8) bytes, and the bits of
  the last byte past the written segments are zero.
* DTX segments count as written payload bits.

Cross-checks
~~~~~~~~~~~~

py3gpp 0.6.0 has polar functions for the PBCH and PDCCH cases only:
``nrPolarEncode`` and ``generate_5g_ranking`` know neither parity-check bits
nor the indices frozen by puncturing or shortening, ``nrRateMatchPolar`` and
``nrRateRecoverPolar`` implement repetition without the triangular
interleaver, and ``nrPolarDecode`` is a min-sum SC decoder for N = 512 and
1,024. The rest is checked against a transcription of TS 38.212 sections
5.2.1, 5.3.1, 5.3.1.2, 5.4.1.1 to 5.4.1.3 and 6.3.2.2 to 6.3.2.4 in
``dv/model/tests/test_uci_transcription.py``, written with plain lists and
loops and sharing no code with the model.

.. list-table::
   :header-rows: 1

   * - Function
     - Checked against
     - Cases
   * - CRC6, CRC11
     - ``nrCRCEncode``, and long division in the unit tests
     - Lengths 1 to 853
   * - Reliability sequence
     - Its restriction to N = 32 typed from table 5.3.1.2-1
     - N = 32 only. Longer restrictions rest on py3gpp's table
   * - Construction
     - ``generate_5g_ranking``
     - Repetition codes with A of 20 or more, N = 32 to 1,024
   * - Construction
     - Transcription
     - Every mode, parity-check bits with and without n_PC^wm (both sides of
       E_r - K + 3 = 192), 24 directed and 150 random codes
   * - Polar transform
     - ``nrPolarEncode`` with K = N
     - Random u for N = 32 to 1,024
   * - Encoder
     - ``nrPolarEncode``
     - Repetition codes with A of 20 or more
   * - Job encoder
     - Transcription
     - Segmentation with filler, CRC, parity-check bits, encoding, the three
       bit selections and the triangular interleaver, 24 directed and 40
       random codes
   * - Sub-block interleaver, repetition
     - ``nrRateMatchPolar``
     - Every N with E = N, and repetition codes
   * - Rate recovery sums
     - ``nrRateRecoverPolar`` with repetitions kept
     - Repetition codes, values from sequence order mapped to memory order
       by the model's triangle
   * - Rate recovery
     - Transcription
     - Every mode: sums, written bits, saturation, defaults and the -128
       clamp, 54 codes
   * - SC tree
     - ``nrPolarDecode``, bit for bit
     - ``MinSum`` with list 1 at Eb/N0 of -2 to 1 dB, N = 512 and 1,024
   * - Floating-point CA-SCL
     - ``nrPolarDecode``
     - Clean blocks decode to the sent bits in both, and every noisy block
       (Eb/N0 1.5 and 2.5 dB) that SC decodes gets the same bits from the list
       decoder
   * - Bit-exact CA-SCL
     - A plain list decoder in the transcription file that recomputes each
       leaf from the channel for every path
     - N = 32 to 256, parity-check bits with n_PC^wm, CRC6 and CRC11, noisy,
       low-SNR, tie, noise-only and saturating inputs, and one N = 512 block of
       full-scale random signs. Every bit, the CRC result and the reported
       metric, which must also equal the rank-0 path's penalties summed
       without normalization and saturated once at 4095

What is not cross-checked:

* The bit-exact decoder is compared with the plain decoder only up to N = 256
  and on one N = 512 block, because the plain decoder's cost grows with N
  squared. N = 512 and 1,024
  rest on the shared tree code, which the SC comparison with py3gpp covers in
  floating point.
* The plain decoder and the model were written from the same contract, so a
  misreading of the contract would be shared. The unit tests check the tie
  rule, the CRC6 rule and the metric saturation directly.
* Validation, payload packing, DTX, the early end and the completion record
  have no counterpart in py3gpp and are checked by the model's own directed
  tests. ``test_uci_job.py`` reads every record back at the bit positions of
  the specification's table and works out the expected fields from the code
  parameters, one test per row of the UCI error table.
* py3gpp's reliability table is the source of both the model and the
  transcription.

Figures
~~~~~~~

``make fxp-uci``, which ``make fxp`` runs after the LDPC figures, measures the
UCI fixed-point loss and the DTX false-success rate with
``python3 -m wz_model.uci_fxp`` on ``FXP_UCI_JOBS`` processes (4 by default).
It exits nonzero when a figure misses its target or cannot be computed.

* Loss: AWGN with BPSK, the job's payload encoded by the model, bytes of
  ``--scale`` LSBs per unit of LLR (4 by default, the input scale). The
  bit-exact path decodes the bytes through rate recovery, the floating-point
  decoder the unquantized LLRs summed per position. A job is in error when
  any segment's bits differ or its CRC fails. The cases are A = 12 with
  E_UCI = 256, A = 64 with 2,048 and A = 400 with 4,096, with Eb/N0 taken
  over the A payload bits.
* A pilot of 200 blocks per point at six points 0.5 dB apart (from 0.5 dB for
  A = 12 and -0.5 dB for the others) estimates where each decoder crosses
  10 % BLER. The sweep then takes the two points of a 0.2 dB grid around each
  estimate at ``--blocks`` per point (2,000 by default), and adds a point
  beyond the edge of a curve that misses 10 %, up to three times. The crossing
  is interpolated as for the LDPC figures, from the sweep points only. A case
  fails when the loss is above 0.3 dB, when a sweep point is short of its
  blocks, or when a curve does not bracket 10 %.
* DTX: noise-only bytes with a standard deviation of one LLR unit (4 LSBs at
  the input scale, about the spread of received LLRs near BLER 0.1) through
  rate recovery and the bit-exact decoder with the magnitude test off, for two
  CRC6 cases (A = 12, E_UCI = 256 with n_PC^wm and A = 16, E_UCI = 100) and
  two CRC11 cases (A = 20, E_UCI = 1,024 and A = 400, E_UCI = 4,096), 2,000
  blocks each. A case passes when at least 2,000 blocks were decoded and the
  number of false passes lies in the central band of a binomial count at the
  CRC's rate, 0.15 % in each tail (about three standard deviations). The rate
  is 2^-6 for CRC6 and 1 - (1 - 2^-11)^8 for CRC11. A count above the band
  passes noise too often, and one below it points at a CRC check that rejects
  too much.

Every finished chunk of blocks is appended to ``build/fxp/uci_chunks.txt``
with its scale. ``FXP_UCI_FLAGS=--resume`` keeps the chunks already there, so
a run that was cut short continues where it stopped. The report is written to
``build/fxp/uci_result.txt``.

Results
~~~~~~~

The figures below were taken on commit 9cfe328 with the ``FXP_UCI_FLAGS``
variable of the next commit, on two processes at ``nice -n 10`` while a
layout, a synthesis and unit builds shared the eight cores.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - DTX false passes, 2,000 noise-only blocks per case
     - Near the CRC's rate, within the band
     - CRC6: 35 (A = 12) and 37 (A = 16), band 16 to 49, rate 0.0175 and
       0.0185 against 0.0156. CRC11: 8 (A = 20) and 12 (A = 400), band 1 to
       17, rate 0.0040 and 0.0060 against 0.0039. All pass, 441 s.
   * - Loss at 10 % BLER, pilot only (200 blocks per point, 0.5 dB apart)
     - At most 0.3 dB, over 2,000 blocks per point
     - Not measured at full size. The pilot crossings give -0.02 dB
       (A = 12, 2.14 against 2.15 dB), 0.17 dB (A = 64, 0.76 against
       0.58 dB) and 0.07 dB (A = 400, 0.64 against 0.58 dB), which are
       estimates and not the target figures.

The DTX row is ``nice -n 10 make fxp-uci FXP_UCI_JOBS=2
FXP_UCI_FLAGS="--configs= --resume"``. The pilot came from ``nice -n 10 make
fxp-uci FXP_UCI_JOBS=2``, stopped once its 18 points were done after 20
minutes, because the whole run was then estimated above 90 minutes. At the
load of the DTX run one sweep point of 2,000 blocks took about 2.5 minutes
for A = 12, 8 minutes for A = 64 and 15 minutes for A = 400 with both
decoders on two processes (from 50-block chunks timed at 7, 23 and 45 s).
From the pilot the sweep needs the equivalent of two points with both
decoders per case, about 50 minutes at that load, up to 25 minutes more if a
curve needs a point beyond its edge. The pilot itself ran about a third
slower than these chunk times predict, so a busier machine stretches the
sweep to well over an hour. ``nice -n 10 make fxp-uci FXP_UCI_JOBS=2
FXP_UCI_FLAGS=--resume`` runs the sweep from the kept pilot and DTX chunks.

The input scale was chosen from an earlier small run, one process, seed 11,
with 40 blocks per point. At 8 LSBs per unit the loss was 0.17 dB (A = 12),
0.06 dB (A = 64) and 0.60 dB (A = 400), and at 4 LSBs per unit the A = 400
loss was 0.00 dB. On the same 40 A = 400 jobs at Eb/N0 = 1 dB the bit-exact
decoder failed 10 at 8 LSBs per unit and 2 at 4, and the floating-point
decoder 2. At N = 1,024 the 8-bit LLRs of the upper stages saturate at the
finer scale, and g of two saturated values loses their difference.

Stimulus
--------

The transmitter draws random transport block bits, attaches the CRCs,
segments, encodes, rate matches and scrambles, and then forms BPSK-equivalent
LLRs as round(clip(A (1 - 2b) + n)) in 8 bits with amplitude A and Gaussian
noise n. Note that the check-node inputs saturate at 63, so amplitudes above
about 16 converge more slowly, and an offset above a quarter of A starves the
check messages. The generators keep most cases in the range that converges.

Deadline scheduling
-------------------

The scheduler model (``sched``) follows the job queue of deadline mode at the
transaction level. It holds the registers of the four cell pages and the
global ones, fetches descriptors round robin over the cells into staging
entries, validates them (today's rules, then BAD_CELL and BAD_DEADLINE, with
DUP_TAG over the job table and every staged job) and moves staged heads into
the job table by the order rule. It issues the requests and cancels of
``m_llr_req``, models the source that answers them, and tracks lateness,
software aborts, the completion-write halt, MODE_ERR, the per-cell counters and
the MISS causes. The data of each job comes from the top-level model, which
decodes the job alone on the memory left by the jobs before it in sequence, so
a HARQ base shared by two cells follows the job sequence.

Every change runs to rest before the next one. Fetches and moves come first,
then the source sends its streams, then jobs finish their blocks and complete.
A stream therefore always begins with every posted descriptor staged. The
generator makes the testbench match this with held streams, waits on fetches
and streams that last longer than the staging bound, and failed completion
writes that hold a completion while TIME is written.

TIME does not tick in the model. The directed tests set TIME_DIV to 0xFFFF
(65,536 cycles a tick), move TIME by writes and keep every deadline and key
at least 64 ticks from the value TIME has when it matters. The slot tests run
at TIME_DIV 0 and expect every job that is not of class ``any`` to meet its
deadline, which is their target.

Outcomes that depend on timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Question
     - How it is settled
   * - Order of requests
     - Certain by construction in the directed tests (``requests.txt``),
       otherwise left to the order checker
   * - Where a deadline cuts a stream
     - Certain. The stream is held at a beat, and TIME is written 1,000 cycles
       later, once the beats in the input buffer have been taken
   * - Whether a block with all its LLRs finished before the abort reached its
       engine
     - Both forms are accepted (decoded bit-exactly, or ABORTED with zero hard
       bits and ITERATIONS masked)
   * - DEADLINE or the job's own status with LATE, when every block had its
       LLRs
     - Both records are accepted unless a block is DTX, which gives DEADLINE. The completion of the job ahead fails, so
       the record is certainly written after the TIME write
   * - An ABORT write meeting the deadline
     - ABORTED and DEADLINE are both accepted, because the write cannot be
       placed in the cycle of the tick from the bus
   * - A deadline during HARQ prefill of a combine job
     - Whether the held beat was taken is open, so the job is of class ``any``
   * - Jobs of an overloaded slot
     - Class ``any``, with ABORT_SEEN and LATE left open
   * - Jobs of the next slot that are due before the carried-over work ends
     - Class ``any``. The overloaded slot's work runs until its deadline
       aborts (1.5 slots after that slot starts), and the next slot's own work
       follows it, so a job due before both have drained may miss

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Where the specification leaves a choice, the model takes these readings, and
the hand-worked tests in ``tests/test_sched.py`` check them:

* The key of a job without a deadline uses the SLACK of its cell when it is
  staged.
* LATE is set on any status but DEADLINE, so a rejected or software-aborted
  job whose deadline has passed carries it and counts in CNT_MISS. A
  descriptor error has no deadline and never carries LATE.
* Every deadline abort sets ABORT_SEEN. That includes a job that is late at
  entry and a job whose blocks have all ended but whose completion write has
  not started when it becomes late. The latter keeps its own status and takes
  LATE as well.
* A preempted job with a DTX block always takes DEADLINE, because a DTX block
  counts as not decoded.
* A record written again after RESTART keeps the LATE decision of the first
  attempt.
* A software abort after the deadline abort gives ABORTED, as the status
  precedence orders them. The vectors accept DEADLINE as well, as the
  interface specification allows.
* One or two staging entries per cell give the same result in every test,
  and the model runs with two.
