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
  timing (a stream that has ended for good).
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

Stimulus
--------

The transmitter draws random transport block bits, attaches the CRCs,
segments, encodes, rate matches and scrambles, and then forms BPSK-equivalent
LLRs as round(clip(A (1 - 2b) + n)) in 8 bits with amplitude A and Gaussian
noise n. Note that the check-node inputs saturate at 63, so amplitudes above
about 16 converge more slowly, and an offset above a quarter of A starves the
check messages. The generators keep most cases in the range that converges.
