wz_seg
======

wz_seg turns the segmentation fields of one descriptor into the code-block
parameters that the rest of the block reads from the job table. It follows the
Segmentation section of the interface specification and TS 38.212 clauses 5.2.2
and 5.4.2. The unit takes one request at a time and runs a fixed sequence of
steps, most of them a division on one shared sequential divider
(``wz_seg_div``). There is no divide or modulo operator on a signal anywhere in
the unit.

Every request takes exactly 361 cycles from the edge that accepts it to the
first cycle with ``rsp_valid_o`` high. The count does not depend on the
request, because every division runs for a fixed number of quotient bits.
Jobs last thousands of cycles, so we did not try to overlap requests.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``req_i`` / ``req_valid_i`` / ``req_ready_o``
     - in / in / out
     - Request (``wz_seg_req_t``), ready only while idle and out of reset
   * - ``rsp_o`` / ``rsp_valid_o`` / ``rsp_ready_i``
     - out / out / in
     - Response (``wz_seg_rsp_t``), held until accepted

Steps
-----

The sequencer holds the request and builds the response in place. Each
division costs its quotient bits plus three cycles. The operands are
registered for one cycle before the divider starts, so that the adds that form
them stay off the divider's own path.

.. list-table::
   :header-rows: 1

   * - Step
     - Work
     - Quotient bits
   * - C
     - C = ceil(B / (K_cb - 24)), used only when B > K_cb
     - 11
   * - K'
     - K' = ceil(B / C) + L_CB, which equals ceil((B + L_CB C) / C)
     - 14
   * - Lifting size
     - Parallel compare of K_b Z against K' for all 51 sizes, then the lowest hit
     -
   * - Sizes
     - K, N, F, filler start K' - 2 Zc
     -
   * - Filler position
     - K' / Zc gives the column and lane of codeword position K'
     - 5
   * - G'
     - G / (LAYERS QM)
     - 24
   * - E split
     - G' / C gives floor(G'/C) and G' mod C, then E0, E1 and N_E0
     - 24
   * - Alignment
     - (TBS + 24) mod 8 C
     - 18
   * - k0
     - floor(a Ncb / N), then times Zc
     - 6
   * - Row steps
     - (E / QM) mod L for E0 and for E1
     - 24
   * - Row positions
     - Position / Zc for 8 rows and both E values
     - 7

Products by a small constant or a short operand (LAYERS QM, E = LAYERS QM
floor(G'/C), a Ncb) are one registered multiply each, and none is wider than
24 by 7 bits.

Divider
-------

``wz_seg_div`` is a restoring divider with a 24-bit dividend and a 16-bit
divisor. The caller gives the number of quotient bits, and the dividend is
pre-shifted so that only those bits are produced. Each cycle does one 17-bit
compare and subtract. The caller must guarantee dividend >> bits < divisor.
Every call in the sequence meets this for requests that the job queue can
accept. For other requests the result is wrong but the time is the same, so
a bad descriptor can never stall the unit.

Lifting size
------------

The 51 lifting sizes of TS 38.212 table 5.3.2-1 sit in a constant table in
increasing order, with the set index beside each size. All 51 products
K_b Z are compared with K' in one cycle and registered. The hit vector is
monotonic, so the lowest set bit is the smallest fitting size. ``seg_ok`` is
low only when no size fits.

Row start points
----------------

For row i, rate-matched element j = i E / QM is the position reached from k0
after j steps over non-filler positions, with the wrap at Ncb. We work in
ranks, which number the non-filler positions of [0, Ncb) in order.

* F_in filler positions lie inside [0, Ncb), so a full turn has L = Ncb - F_in
  elements.
* The rank of element 0 is that of the first non-filler position at or after
  k0. A k0 inside the filler therefore starts at the end of the filler.
* Consecutive rows are E / QM elements apart. The divider gives
  (E / QM) mod L once per E value, and each row adds it to the previous rank
  with one conditional subtract of L.
* A rank below the filler start is the position itself, any other rank is
  offset by F_in. The divider then splits the position into codeword column
  (2 + position / Zc) and lane.

All eight rows are computed for both E values. Rows at or above QM follow the
same formula, but they carry no meaning and the testbench does not check them.

Choices
-------

* K' is rounded up when B + L_CB C is not a multiple of C. Such a job fails
  BAD_SEG_ALIGN, but BAD_ZC is checked before it and needs a defined Zc.
* A CRC type of 3 is given the CRC24A length, because the job is rejected
  anyway.
* ``n_e0`` keeps the low 8 bits of C - (G' mod C), and ``c`` is 10 bits wide,
  which shows every C that a 21-bit TBS can give.

Assertions
----------

* Request valid held and stable until ready, response held and stable until
  ready.
* No second request accepted while busy, request and response phases never
  overlap.
* The divider is started only while idle and reports only requested results.
* The C field is wide enough for ``CFG.max_cb``.

Verification
------------

``dv/unit/seg/run.sh`` generates the cases, builds the testbench with
Verilator into ``build/seg/`` and runs it. ``gen_cases.py`` draws 400 cases
from a fixed seed. They cover every lifting size on both base graphs, every RV,
LBRM on and off, QM 1, 2, 4, 6 and 8, one to four layers, CRC24A, CRC16 and no
CRC (BG2 with Zc 2 and TBS 8 included), TBS values that break the code-block
alignment, and very large C. Some small lifting sizes on BG2 can only be
reached with a TBS that is not a whole number of bytes, and those cases use
one.

Expected values come from py3gpp. ``getCBSInfo`` gives C, K', Zc, F and L_CB,
and ``nrRateMatchLDPC`` run on codewords that carry their own positions gives
k0 and the E split. py3gpp has no limited-buffer rate matching, so with LBRM
on the generator takes Ncb and k0 from the TS 38.212 formulas, and this part is
not cross-checked against py3gpp. Row start points come from a plain walk of the
circular buffer from k0 with the filler skipped. The testbench drives random
gaps on both handshakes, compares every field (rows below QM only) and fails
when a request takes longer than 361 cycles.

.. list-table::
   :header-rows: 1

   * - Run
     - Cases
     - Result
   * - ``dv/unit/seg/run.sh`` (seed 1)
     - 400
     - 400 passed, 0 failed, latency 361 cycles on every case
