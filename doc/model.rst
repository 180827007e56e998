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
  timing (a stream that has ended for good). Rule 2 looks at every later job
  up to seven past the first accepted job at or after the current one. That
  job cannot leave the table before its stream closes, while a rejected job
  can, so a run of rejected jobs lets the table reach further than seven
  jobs past the current one.
* Clamping and descrambling with the TS 38.211 Gold sequence, SAT_CNT,
  MAG_SUM and DTX.
* Rate recovery in stream order with saturation after every addition,
  including repetition, filler and limited-buffer rate matching.
* The fixed-point layered offset min-sum decoder with active rows, convergence,
  the three ET modes, the check-only pass, the CRC rule with its all-zero and
  NO_DATA cases, and blocks that are not decoded.
* HARQ flush and combine, the integrity and write-error paths, and the header
  and line layouts with their CRC-32.
* Hard-bit packing, the TB check, reports, completion records and the job
  status and flags.
* Job aborts at a stream position or after a number of the job's HARQ
  bursts, with the iteration count of a block stopped in an engine left open.
* The downlink encoder (``dl``): payload bits, TB and code-block CRCs,
  segmentation and filler, LDPC encoding, bit selection with repetition and
  limited-buffer rate matching, bit interleaving, the packed coded bits of a
  job and its completion record.
* Every outcome of the downlink error table: descriptor read error, each
  validation code, an error on a given payload beat, a coded-bit write error,
  a completion write error with its restart, and an abort before block n.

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

Stimulus
--------

The transmitter draws random transport block bits, attaches the CRCs,
segments, encodes, rate matches and scrambles, and then forms BPSK-equivalent
LLRs as round(clip(A (1 - 2b) + n)) in 8 bits with amplitude A and Gaussian
noise n. Note that the check-node inputs saturate at 63, so amplitudes above
about 16 converge more slowly, and an offset above a quarter of A starves the
check messages. The generators keep most cases in the range that converges.
