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

With ``--et-cases`` the cases end with the filler blocks, built from
``dv/tests/cases/engine_filler_blocks.txt``. Each line there is the recipe of
one block, decimal fields:

``seed bg2 tbs qm e offset amplitude ebn0_db max_iter``

The block is an RV0 transmission of a CRC16 transport block of TBS bits with
E = ``e``, LLRs of the given amplitude and Eb/N0, ET CRC and the given OFFSET
and MAX_ITER. Its bits and noise are drawn from ``seed``. Text after ``#`` is
a comment.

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
   * - ``sys_aw_ready_pct``
     - Optional. AWREADY percentage of the system memory in place of the
       ready percentage
   * - ``sys_w_before_aw``
     - Optional. 1 lets the system memory take W beats while no write
       address is open and apply them to the next addresses in order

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
   * - ``ring N``
     - The first doorbell covers jobs 0 to N - 1. The rest are rung when
       the delay has passed, and the hold lasts until the last job has been
       fetched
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
runs the downlink slot alone (``dl``) and beside the uplink RV2 case in each
HARQ mode (``dl_rv2``, ``dl_rv2_flush``), each timed from the first downlink
descriptor read against the same 172,800 cycles.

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

Deadline scheduling vectors
---------------------------

Written by ``python3 -m wz_model.gen_sched --test NAME --seed S --out DIR``
for the ``sched_*`` tests. A directory holds one run of up to four cells. The
testbench drives the block from a command script, serves the LLR streams in
the order that ``m_llr_req`` asks for them, and compares the memory at the end.
The files ``mem_init.txt``, ``expect.txt``, ``expect_mask.txt``,
``harq_allowed.txt`` and ``faults.txt`` keep their top-level format and cover
every cell. ``stream.txt``, ``aborts.txt`` and ``jobs.txt`` are not written.

Every register write, doorbell included, is in the command script, so the
block starts from reset with every cell disabled and in-order mode.

``DIR/config.txt`` holds the top-level keys ``dtx_thresh``, ``timeout``,
``max_cycles``, the four latency keys and ``gap_pct``, and these:

.. list-table::
   :header-rows: 1

   * - Key
     - Meaning
   * - ``cells``
     - Number of cells with a ring in the run
   * - ``cell K DESC_BASE CMPL_BASE RING_LOG2 JOBS``
     - One line per cell K, bases in hex. JOBS is the number of descriptors
       posted to the cell's ring after the last reset of the run
   * - ``source_lat_min``, ``source_lat_max``
     - Cycles from a request to the first beat of its stream, drawn per stream
   * - ``cancel_beats_max``
     - Most beats the source sends of a stream after its cancel before the
       beat with TLAST, drawn per cancel from 0 to this value (at most 63)

``DIR/commands.txt`` is the command script. One process of the testbench
executes it line by line, starting in the cycle after ``rst_n`` is released.
A wait blocks the lines after it. Offsets and data are hexadecimal, counts and
cycles decimal.

.. list-table::
   :header-rows: 1

   * - Line
     - Meaning
   * - ``wr ADDR DATA``
     - APB write of DATA at offset ADDR
   * - ``rd ADDR DATA MASK``
     - APB read at ADDR, PRDATA AND MASK must equal DATA
   * - ``irq V``
     - ``irq_o`` must be V (0 or 1) now
   * - ``at N``
     - Wait until cycle N of the script (no wait when it has passed)
   * - ``delay N``
     - Wait N cycles
   * - ``wait_fetched K INDEX``
     - Wait for the last read beat of descriptor INDEX of cell K
   * - ``wait_requested K TAG``
     - Wait until a request (TUSER 0) for TAG has been transferred
   * - ``wait_cancelled K TAG``
     - Wait until a cancel (TUSER 1) for TAG has been transferred
   * - ``wait_beats TAG N``
     - Wait until the source has sent N beats of TAG's stream
   * - ``wait_written ADDR``
     - Wait for the write response of the burst that holds ADDR
   * - ``wait_harq_reads TAG N``
     - Wait until N HARQ read bursts inside the images of TAG's job have
       been requested
   * - ``wait_harq_writes TAG N``
     - Wait until N HARQ write bursts inside those images have been answered
   * - ``wait_cmpl K COUNT``
     - Wait until COUNT completion records of cell K have been written with
       an OKAY response since the last reset
   * - ``wait_rd ADDR DATA MASK``
     - Read ADDR until PRDATA AND MASK equals DATA
   * - ``wait_idle``
     - Read MODE until its IDLE bit is 1
   * - ``release TAG``
     - The source resumes TAG's stream, held by ``source.txt``
   * - ``reset N``
     - Hold ``rst_n`` low for N cycles. The next line is issued in the first
       cycle after its release, and the cycle count of ``at`` restarts there.
       The source drops every stream it has queued or begun

The run ends when the script has run to its end and every cell has written
the JOBS completion records of its ``cell`` line. Writes and read-back made
before the last ``reset`` are not compared, except that HARQ writes must fall
inside ``harq_allowed.txt``. The script reads the per-cell counters and
IRQ_STATUS with ``rd`` lines where their values are certain.

``DIR/streams.txt`` holds the LLR stream of every job the source may be asked
for. Each stream is a header line ``stream K TAG BEATS ORDER`` followed by
BEATS lines in the ``stream.txt`` beat format. ORDER is ``req`` for a stream
sent when requested, or ``ring`` for a stream sent without a request in
in-order mode. The source keeps one queue. The ``ring`` streams enter it in
file order at the start, and each request (TDATA tag, TDEST cell) appends its
stream. Streams leave the queue in order, each after the latency above, and
never interleave. A request for a tag without a ``req`` stream fails the run.

On a cancel, a stream that has not begun is replaced by one beat with the tag
and TLAST whose data is zero. A stream that has begun ends with TLAST after at
most ``cancel_beats_max`` more of its beats. The source ends every requested
stream with exactly one TLAST. A cancel of a stream that has ended changes
nothing.

``DIR/source.txt`` (optional) has lines ``hold TAG N``. The source stops
before beat N of TAG's stream (0 holds it before the first beat) until the
script's ``release TAG`` or a cancel of TAG. The answer to a cancel of a held
stream is its TLAST beat, sent at once.

``DIR/requests.txt`` (optional) lists the transfers that ``m_llr_req`` must
make, in order, one per line as ``K TAG CANCEL``. It is written when the order
is certain by construction, and is then compared exactly. Without it the
order checker alone judges the requests.

``DIR/sched_jobs.txt`` has one line per job of the run after its last reset,
in ring order per cell:

``K INDEX TAG CLASS STATUS FLAGS DEADLINE_VALID DEADLINE``

with STATUS and FLAGS as the model predicts them (for a job of class
``preempt`` or ``any``, the values when every block is cut off). CLASS says
how the job is checked:

.. list-table::
   :header-rows: 1

   * - Class
     - Check
   * - ``exact``
     - Completion record, hard bits, reports and HARQ images are in
       ``expect.txt``
   * - ``preempt``
     - The job's deadline passes while it runs at a point the generator fixes.
       Its HARQ images are in ``expect.txt``, its record, hard bits and
       reports in ``outcomes.txt``
   * - ``any``
     - The job may meet its deadline, be late, be preempted at any point or
       be late at entry (overload). Its record, hard bits and reports are in
       ``outcomes.txt``, its HARQ images are not compared

``DIR/outcomes.txt`` gives the legal results of the ``preempt`` and ``any``
jobs, block by block. A block is in form ``a`` (aborted) when its report has
the ABORTED block flag, and otherwise in form ``d`` (decoded). A block in
form ``d`` must match its decoded line bit-exactly, and a block in form ``a``
has all-zero hard bits and must match its aborted line. A form without a line
is illegal for that block.

.. list-table::
   :header-rows: 1

   * - Line
     - Meaning
   * - ``job K INDEX TAG CLASS C``
     - Starts the lines of one job
   * - ``hard K INDEX R ADDR BYTES``
     - The hard bits of block R in form ``d`` (in form ``a`` the same range
       holds zeros)
   * - ``report K INDEX R FORM PASS ADDR BYTES MASK``
     - The report of block R in form FORM, compared under MASK. PASS is 1
       when the block passes in that form
   * - ``record K INDEX FORM ADDR BYTES MASK``
     - The completion record when every block is in form ``d`` (FORM
       ``all``) or when at least one is in form ``a`` (FORM ``some``)

A form can have more than one record line, and the record must then match one
of them (an ABORT write that meets the deadline allows ABORTED and DEADLINE).
In a ``some`` record byte 8 (blocks that did not pass) is masked, and it must
equal the number of blocks in form ``a`` plus the blocks in form ``d`` with
PASS 0. The aborted lines of an ``any`` job compare only the ABORTED and
NOT_DECODED flags, the block index and E_r, because SAT_CNT, MAG_SUM and the
zero fill depend on where the stream was cut.

Deadline scheduling tests
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``sched_order``
     - Four cells with staged heads competing for every slot, random deadlines
       and the order fixed in ``requests.txt``
   * - ``sched_slack``
     - Jobs without a deadline ordered by staging time plus SLACK, and a
       descriptor error and a deadline-free job at the heads of a loaded cell
   * - ``sched_no_stream``
     - Late-at-entry, rejected and descriptor-error jobs between two
       requested jobs, TIMEOUT 0
   * - ``sched_late_flush_retx``
     - A flush job late at entry on a valid image, then a combine
       retransmission on that base that finds no prior
   * - ``sched_cancel``
     - Cancels before the stream begins, after its first beat and in
       mid-stream
   * - ``sched_preempt``
     - Deadlines passing in load, mid-row, in the check-only pass and under CRC
       early termination, while a failed completion write of the job ahead
       holds the preempted job's completion
   * - ``sched_late_stages``
     - Deadlines passing in HARQ prefill, in write-back and while the
       completion waits
   * - ``sched_abort_tie``
     - An ABORT write and a deadline in the same TIME write, and an abort of a
       staged job
   * - ``sched_time``
     - TIME written forward and back, TIME wrapping, a deadline outside the
       window and a tag of the wrong cell
   * - ``sched_mode``
     - A mode change while idle and one while busy
   * - ``sched_cmpl_fault``
     - A failed completion write in one cell, the halt of every cell and the
       rewrite on restart
   * - ``sched_shared_base``
     - One HARQ base used by two cells
   * - ``sched_reset``
     - A reset in four-cell traffic, an APB read in the first cycle after it
       and a clean run after. Each cell's held second job is posted only once
       every first job has its request, because a held stream requested ahead
       of a first job would stop it.
   * - ``sched_random``
     - Random four-cell traffic with random deadlines and faults
   * - ``sched_mixed``
     - Four cells of 0.5 ms slots at about 90 % load, deadline mode
   * - ``sched_mixed_inorder``
     - The same traffic in in-order mode, cell 3's jobs in cell 0's ring
   * - ``sched_overload``
     - One slot at about 150 % load, then a slot at about 70 %

The slot tests count load in BG1 Zc 384 blocks of 8 iterations at 1,225
cycles each, the rate of the uplink RV2 slot case. Cells 0 to 2 get one RV2
flush job per slot (43 blocks at 90 % load) with its deadline 1.5 slots after
the slot starts. Cell 3 gets small BG2 jobs posted at random times, each due
one slot after it is posted. The jobs of the overloaded slot are of class
``any``. In the slot after it, a job is ``any`` when its deadline comes before
the overloaded slot's deadline aborts plus the load of its own slot, and every
other job is ``exact``. The slot tests do not
compare HARQ images, and ``max_cycles`` is three slots past the last post.
