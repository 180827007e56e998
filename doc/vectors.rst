Vector files
============

The reference model (``dv/model``) writes text files that the SystemVerilog
testbenches read with ``$fscanf``. Every file is plain ASCII, one record per
line, fields separated by single spaces. Numbers are hexadecimal without a
prefix unless a field says decimal. Wide vectors are printed most significant
digit first, so lane 0 (or byte 0) is at the right-hand end of the string.
Lines starting with ``#`` are comments and are skipped by readers.

Engine vectors
--------------

Written by ``python3 -m wz_model.gen_engine --seed S --count N --out DIR``.
Each case is one code block handed to an engine, as the soft buffer holds it.

``DIR/engine_cases.txt``, one line per case, decimal fields:

``case bg2 zc ils kp k f c cb_crc_sel max_iter et_mode offset``

where ``cb_crc_sel`` uses the ``crc_sel_e`` encoding of ``wz_pkg`` (0 CRC24A,
1 CRC24B, 2 CRC16) or 3 when the job has CRC type none.

``DIR/engine_sb.txt``, for each case in order: one line ``has_data`` with the
66-bit column mask (bit j for circular-buffer column j), then 66 lines, one per
circular-buffer column j = 0 to 65, each 768 hex digits: the 384 lanes of 8-bit
soft values, lane 0 in the least significant byte. Lanes at or above Zc and
positions at or above Ncb are 0. Invalid bank words are already 0.

``DIR/engine_exp.txt``, for each case in order: one line
``iterations syn_ok crc_ok no_data`` (decimal), then 22 lines of 96 hex digits,
the hard bits of systematic columns 0 to 21 in natural lane order, lane 0 in bit
0. Lanes at or above Zc and columns at or above K/Zc are 0.

Rate-recovery vectors
---------------------

Written by ``python3 -m wz_model.gen_rr --seed S --count N --out DIR``. Each
case is one code block.

``DIR/rr_cases.txt``, one line per case, decimal fields:

``case bg2 zc kp k f ncb k0 qm e prior_present``

``DIR/rr_llr.txt``, for each case: E lines, each one descrambled 8-bit LLR in
stream order as two hex digits.

``DIR/rr_prior.txt`` and ``DIR/rr_exp.txt``, for each case: 66 lines per case
in the engine_sb column format. The prior is all zero when ``prior_present`` is
0. ``rr_exp.txt`` is followed, per case, by one line with the 66-bit touched
column mask.

Top-level vectors
-----------------

Written by ``python3 -m wz_model.gen_top --test NAME --seed S --out DIR``. A
directory holds one test run of one or more jobs.

``DIR/config.txt``, lines ``key value`` (decimal unless noted):

.. list-table::
   :header-rows: 1

   * - Key
     - Meaning
   * - ``desc_base``, ``cmpl_base``
     - Ring bases (hex)
   * - ``ring_log2``
     - Ring size
   * - ``dtx_thresh``, ``timeout``
     - Register values
   * - ``jobs``
     - Number of descriptors written to the ring
   * - ``max_cycles``
     - Watchdog bound for the whole run
   * - ``sys_lat_min``, ``sys_lat_max``, ``harq_lat_min``, ``harq_lat_max``
     - Memory latency range in cycles for each AXI port
   * - ``gap_pct``
     - Percentage of stream cycles with TVALID low
   * - ``engine_balance``
     - Optional. 1 adds the engine balance check of the ``engine_balance`` test
   * - ``meet``
     - Optional, ``meet FIRST SECOND OFFSET`` (signed OFFSET), one line per
       pair in ring order. The write response of job FIRST's completion and
       the last read beat of job SECOND's descriptor are held until both are
       due, then the response is given OFFSET cycles after that beat. A pair
       that is never due together fails the run.
   * - ``flag_meet``
     - Optional, ``flag_meet JOB BEAT OFFSET`` (signed OFFSET). The stream
       stops before beat BEAT, an extra beat of the overrun job JOB, and the
       write responses of JOB's hard bits and reports are held from its first
       one. Once both are due and 100 more cycles have passed, the beat is
       released and the responses OFFSET cycles later. The run fails unless
       the beat was taken before JOB's last write response.
   * - ``harq_before_cmpl``
     - Optional, ``harq_before_cmpl JOB OTHER``. The first HARQ read inside
       JOB's images must be issued before the write address of OTHER's
       completion record.

``DIR/mem_init.txt``, lines ``addr bytes``: the memory model is preloaded with
``bytes`` (hex, first byte leftmost) starting at ``addr``. Descriptors and HARQ
prior images are given this way. Memory not preloaded reads as zero.

``DIR/stream.txt``, one beat per line: ``tuser tlast tdata`` with TDATA as 32
hex digits, lane 0 in the least significant byte.

``DIR/expect.txt``, lines ``addr bytes``: after the run the memory must hold
exactly these bytes at these addresses (hard bits, reports, completion
records, HARQ headers and lines).

``DIR/harq_allowed.txt``, lines ``base end`` (hex, end exclusive): every HARQ
write must fall inside one of these ranges.

``DIR/faults.txt`` (optional), lines ``kind args``: ``slverr_sys ADDR`` or
``slverr_harq ADDR`` makes the memory model answer the burst containing
``ADDR`` with SLVERR the first time it is accessed.

``DIR/expect_mask.txt`` (optional), lines ``addr bytes`` in the ``expect.txt``
format: for each listed byte only the bits set in the mask are compared. The
model masks ITERATIONS (bits [5:0] of report byte 0 and of completion byte 6)
of a block that an abort stopped in an engine, because the number of
iterations it completed depends on timing.

``DIR/aborts.txt`` (optional) holds ABORT register writes, one per line, issued
in file order while the job set runs, and the stream hold they work with:

.. list-table::
   :header-rows: 1

   * - Line
     - Meaning
   * - ``hold N``
     - The stream source stops before beat N (0-based, over the whole of
       ``stream.txt``) and resumes after the last abort has been written
   * - ``fetched J``
     - The hold also lasts until job J has been fetched
   * - ``delay N``
     - The hold lasts N cycles beyond that
   * - ``abort TAG beats N STATUS``
     - Written once N beats have been taken and, when TAG belongs to a job of
       the run, that job's descriptor has been fetched
   * - ``abort TAG harq_reads N STATUS``
     - Written once N HARQ read bursts inside the HARQ images of TAG's job have
       been requested
   * - ``abort TAG harq_writes N STATUS``
     - Written once N HARQ write bursts inside those images have been answered

TAG and STATUS are hexadecimal. Every abort also waits for a held stream to
reach its hold position. STATUS is the ABORT_STATUS value expected right after
the write (1 when the job is found, 2 when the request is ignored). The model
computes its expectation from the same positions, so the outcome does not
depend on when exactly the write lands within its window.

Downlink vectors
----------------

Written by ``python3 -m wz_model.gen_dl --test NAME --seed S --out DIR``. The
directory holds the top-level files above for the uplink jobs of the run (there
may be none), and the downlink lines are added to them.

``DIR/config.txt`` gets these keys:

.. list-table::
   :header-rows: 1

   * - Key
     - Meaning
   * - ``dl_desc_base``, ``dl_cmpl_base``
     - Downlink ring bases (hex)
   * - ``dl_ring_log2``, ``dl_jobs``
     - Downlink ring size and number of downlink descriptors
   * - ``dl_max_cycles``
     - Added to the watchdog bound
   * - ``dl_restarts``
     - Optional. Number of DL_RESTART writes the run must need
   * - ``dl_reset_writes``
     - Optional. With ``+reset_mid_traffic``, the reset follows this many
       coded-bit beats, and DL_ID is the first access after it
   * - ``axi_ready_pct``
     - Optional. Ready percentage of both memories, unless given as a plusarg
   * - ``sys_w_ready_pct``
     - Optional. A second WREADY draw of the system memory, in percent
   * - ``dl_error_before_request JOB F L``
     - Optional. Payload beat F of downlink job JOB fails, and its error
       response must come before beat L is requested
   * - ``dl_loopback DOWN UP A``
     - Optional, one line per pair. Uplink job UP takes the coded bits of
       downlink job DOWN as LLRs of magnitude A, built by the testbench

``mem_init.txt`` also holds the downlink descriptors and payloads.
``expect.txt`` holds every downlink completion record and the coded bytes of
every job whose BLOCKS_WRITTEN does not depend on timing. For the other jobs
(aborts) ``expect_mask.txt`` masks byte 4 of the record, and byte 2 as well
when more than one status is legal. Their coded bits are compared by the
downlink checker. ``faults.txt`` can hold
``slverr_beat ADDR``, which answers the one read beat that holds ``ADDR`` with
SLVERR while the rest of its burst returns OKAY. Coded-bit and completion
write errors use ``slverr_sys``.

``DIR/dl_jobs.txt`` lists every downlink job and the end of each of its blocks:

.. list-table::
   :header-rows: 1

   * - Line
     - Meaning
   * - ``job N TAG STATUS PAYLOAD_ADDR BEATS OUT_ADDR G LO HI WINDOW READS``
     - Job N with its expected status, payload beats read when it runs to the
       end, and BLOCKS_WRITTEN between LO and HI. WINDOW is 1 when
       BLOCKS_WRITTEN and the status are taken from the record written by the
       block. READS is the most payload beats the job may request
   * - ``outcome N BLOCKS STATUS``
     - One per legal pair of BLOCKS_WRITTEN and status of WINDOW job N
   * - ``end N R BITS``
     - Job N has BITS coded bits up to the end of block R (decimal)

TAG, STATUS and the addresses are hexadecimal, the rest decimal.
``DIR/dl_coded.txt`` holds the coded bytes of every block of the WINDOW jobs in
the ``mem_init.txt`` format. The prefix of BLOCKS_WRITTEN blocks must be written
with a zero tail in its last byte, and no byte of the buffer after it.

``DIR/dl_aborts.txt`` (optional) has one line ``dl_abort TAG BEATS QUIET`` per
DL_ABORT write. The payload reads of the job stop after BEATS beats. Once the
job has been fetched and coded-bit traffic has been quiet for QUIET cycles,
DL_ABORT is written, DL_ABORT_STATUS must read 1, and the reads resume. A line
``dl_abort_queued TAG AHEAD BEATS`` aborts job TAG while the payload reads of
job AHEAD are held open after at least BEATS beats, once the descriptor of job
TAG has returned. The lines are written in job order.

Downlink tests
~~~~~~~~~~~~~~

Run with ``dv/tb/run_top.sh NAME SEED``. The downlink runs are listed in
``dv/tests/cases/top_suite.txt`` with the uplink ones, and ``dv/tb/run_slot.sh``
runs the downlink slot alone (``dl``) and beside the uplink RV2 case
(``dl_rv2``), each timed from the first downlink descriptor read against the
same 172,800 cycles.

``dv/unit/dl_bfm/run.sh`` checks the testbench's own parts on model vectors:
the single-beat fault, the read hold and the ID ranges of the memory model, the
downlink checker on a correct and on a damaged coded-bit prefix, and the
loopback beats against the model's uplink stream.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``dl_basic``
     - Every Qm, both graphs, every RV, several layers, LBRM and a rejected job
   * - ``dl_repeat``
     - E above the number of non-filler positions, with and without LBRM
   * - ``dl_zc2``
     - BG2 Zc 2 with filler and CRC type none
   * - ``dl_crc16``
     - Single-block jobs with CRC16
   * - ``dl_c152``
     - The largest transport block, 152 blocks
   * - ``dl_e_odd``
     - Qm 1 and one layer with odd E
   * - ``dl_mixed``
     - Uplink and downlink jobs together, latency 5 to 120 cycles, 60 % ready
   * - ``dl_payload_straddle``
     - SLVERR on the beat that holds the end of block 1 and the start of
       block 2, so one block is written
   * - ``dl_payload_err_held``
     - SLVERR on the second beat of block 5 while slow coded-bit writes
       hold the payload reader back
   * - ``dl_out_err``
     - A failed coded-bit write, then a descriptor read error
   * - ``dl_cmpl_err``
     - A failed completion write, the halt and the rewritten record
   * - ``dl_abort``
     - Aborts before the first payload beat and in the middle of block 2
   * - ``dl_abort_queued``
     - Abort of a job whose payload reader has not taken it
   * - ``dl_abort_payload_err``
     - Abort near the end of block 1 with a failed beat in block 2
   * - ``dl_abort_payload_err_drop``
     - Abort in block 0 with a failed beat in block 2, which must be dropped
   * - ``dl_abort_payload_err_same_block``
     - Abort in block 1 with a failed beat later in block 1
   * - ``dl_reset``
     - Reset during coded-bit writes, DL_ID read in the first cycle after it
   * - ``dl_loopback``
     - The coded bits of two downlink jobs decoded on the uplink

UCI unit vectors
----------------

Written by ``python3 -m wz_model.uci_vectors --out DIR --seed S [--cases N]
[--units params,cons,src,dec]``. Every unit gets the directed cases below and
N random ones (20 by default), and each unit draws from its own stream, so a
subset of units gives the same files. Code fields follow ``wz_pol_code_t``:
``rm`` is 0 repetition, 1 puncturing, 2 shortening, and bit kinds are 0 frozen,
1 information, 2 parity check (``pol_bit_e``).

The directed codes are A = 12 to 1706 at every rate-matching mode with N from
32 to 1,024, puncturing on both sides of E_r = 3N/4, K + n_PC = E_r, both
values of n_PC^wm, one and two segments on both sides of E_UCI = 1,088, the
filler bit, and E_r = 8,192 with 32 repetitions.

``DIR/params.txt``, one line per descriptor (decimal unless noted):

``case a e_uci llr_addr payload_addr status c a_prime filler k l n_pc n_pc_wm e_r log_n rm t``

with the addresses and the status in hex. The list ends with descriptors at
and past each validation rule (A below 12 and above 1706, E_UCI zero, E_r of
8,192 and 8,193, K + n_PC equal to and above E_r, unaligned addresses and
rules that meet in one descriptor). ``c`` follows the segmentation rule for
every line. The fields after it are given for accepted descriptors only and
are 0 otherwise.

``DIR/cons_cases.txt``, one line per accepted code:

``case a e_uci c a_prime filler k l n_pc n_pc_wm e_r log_n rm t``

``DIR/cons_kinds.txt``, for each case N/32 lines of 16 hex digits, the
``wz_pol_mask_word_t`` of mask word w: the kind of u_(32w+j) in bits
[2j+1:2j].

``DIR/src_cases.txt``, one line per block, preceded by a comment naming the
code and the stimulus:

``case log_n k crc11 pc pc_wm rm e t dtx_thresh mag_sum dtx``

``DIR/src_llr.txt``, for each case E_r lines of two hex digits, the memory
bytes of the block in memory order (0x80 appears and must be clamped).

``DIR/src_exp.txt``, for each case N lines ``acc written llr`` for positions
d_0 to d_(N-1): the full-width sum as 4 hex digits (16-bit two's complement),
the written bit, and the decoder input as 2 hex digits (saturated to
[-127, +127], 0 or +127 when unwritten). ``mag_sum`` and ``dtx`` in the case
line hold for the case's ``dtx_thresh``.

The rate-recovery stimulus uses values of 90 to 128 in magnitude with both
signs for repetition codes, so that sums pass 127 and their order matters if
saturated early, uniform bytes for the other modes, the review's sequence-order
example (y_38 of A = 20, E_UCI = 1,024 gets -100, +100, +100, 0 in sequence
order), all-zero blocks, and one block with the threshold just below and just
above its mean magnitude. Cases follow each other with different N, so a bench
that runs them through one buffer also checks the written bits are cleared.

``DIR/dec_cases.txt``, one line per block, preceded by a comment naming the
code, the segment and the stimulus:

``case log_n k crc11 pc pc_wm rm e t crc_ok metric path boundary_ties``

``crc_ok`` and ``metric`` are the block's result. ``metric`` is the reported
metric min(OFS + PM_0, 4095), the completion's METRIC field, where OFS sums
the rank-0 survivor metrics subtracted at the selections (saturated at 4095)
and PM_0 is the rank-0 path's final metric. It is 0 on clean blocks, and
reaches 4095 on the uniform block and on noise-only blocks at N = 1,024. ``path`` (the slot of the chosen path) and
``boundary_ties`` (information bits at which the eighth and ninth candidates
had equal metrics) are for debugging and are not outputs.

``DIR/dec_llr.txt``, for each case N/16 lines of 32 hex digits, the decoder
input as ``wz_pol_chword_t`` words, natural position d_(16w+j) in byte j (byte 0
at the right-hand end).

``DIR/dec_kinds.txt``, the bit kinds of each case in the ``cons_kinds.txt``
format.

``DIR/dec_exp.txt``, for each case ceil(K/32) lines of 8 hex digits, the output
words of the chosen path: c_(32w+j) in bit j, bits at or above K zero.

The decoder cases are, per directed code, a clean block and noisy blocks at
Eb/N0 of -1, 1 and 3 dB (over the segment's K bits, BPSK, 4 LSBs per unit of
LLR, the input scale). Five codes add two blocks at -3 dB, an all-zero block and noise-only
blocks of standard deviation 20 and 3 LSBs. Repetition codes with saturating
values, and tie cases, whose input has magnitude 1 and a sixth of the signs
wrong, complete the list. The generator prints how many blocks had a tie at
the survivor boundary.
