Top-level verification
======================

The top-level testbench drives ``wz_top`` at its ports only. It is written
from the interface specification and reads the vector files that the
reference model writes (see *Vector files*). Every expected value comes from
the model. The testbench never looks inside the design, except that the
engine balance check watches the engine start and result handshakes (see
Engine balance).

Testbench
---------

The testbench is module-based SystemVerilog with tasks and runs on Verilator
with ``--timing --assert``. It is built into ``build/top/obj`` from
``rtl/wz.f`` and the files below. A second build in ``build/top/obj_engines1``
sets the testbench parameter ``ENGINES`` to 1, which gives ``wz_top`` a
configuration with ``CFG.engines`` = 1. Runs with ``+engines=1`` use it.

.. list-table::
   :header-rows: 1

   * - Module
     - File
     - Role
   * - ``wz_tb``
     - ``dv/tb/wz_tb.sv``
     - Top: ``wz_top`` with the default configuration, the models, the reset
       sequences, register programming, completion polling and the watchdog
   * - ``wz_apb_master``
     - ``dv/bfm/wz_apb_master.sv``
     - ``apb_read`` and ``apb_write`` tasks
   * - ``wz_llr_source``
     - ``dv/bfm/wz_llr_source.sv``
     - Replays ``stream.txt`` on ``s_llr``
   * - ``wz_axi_mem``
     - ``dv/bfm/wz_axi_mem.sv``
     - AXI4 slave memory, one for the system port (128 bits) and one for the
       HARQ port (256 bits)
   * - ``wz_cmpl_checker``
     - ``dv/bfm/wz_cmpl_checker.sv``
     - End-of-run memory comparison and completion order
   * - ``wz_sva_top``
     - ``dv/tb/wz_sva_top.sv``
     - Concurrent assertions on the ``wz_top`` ports, bound into the design
   * - ``wz_tb_pkg``
     - ``dv/tb/wz_tb_pkg.sv``
     - Shared types and file readers

A run proceeds as follows:

#. ``config.txt`` is read, both memories are preloaded from ``mem_init.txt``,
   and the faults, the HARQ ranges and the stream are loaded. A missing or
   malformed file fails the run.
#. Reset is applied for eight cycles and released. ID is read in the first
   cycle after the synchronized release, then CTRL.
#. ID, an unmapped offset (0x0FC) and STATUS are read. The ring bases,
   RING_LOG2, DTX_THRESH and TIMEOUT are written, then CTRL with RING_EN and
   CMPL_IE. RING_LOG2 and TIMEOUT are read back.
#. The stream is enabled and DESC_TAIL is written with the job count. When
   the vectors hold ABORT writes, a second thread issues them during the
   polling below (see Job aborts).
#. The testbench waits for ``irq_o`` or 200 cycles, reads CMPL_HEAD and
   STATUS, and repeats until CMPL_HEAD equals the job count. A HALTED ring is
   restarted by clearing IRQ_STATUS.FATAL and writing RESTART.
#. CMPL_TAIL is written, and ``irq_o`` must be low four cycles later.
   IRQ_STATUS.CMPL, DESC_HEAD, CNT_DONE and STATUS are checked.
#. Both memories must go idle within 2,000 cycles. The counters and
   IRQ_STATUS are compared with the values implied by the expected
   completions. With every cause enabled ``irq_o`` must follow IRQ_STATUS,
   and it must drop after the causes are cleared.
#. The completion order, the descriptor reads, the write order and the
   memory contents are checked.

The run prints one ``PASS`` or ``FAIL`` line. A failing run exits through
``$fatal``, so its exit status is nonzero.

Models
~~~~~~

The LLR source offers a beat in a cycle with probability ``100 - gap_pct``
percent and holds it while TREADY is low. Idle cycles carry random TDATA,
TUSER and TLAST. Beats that are never taken are reported as a note and are
not an error, because the specification lets a beat with no job wait forever.

Each AXI memory accepts up to 16 bursts per direction (48 on the HARQ port)
and answers them in order. Every burst draws a latency from
``[lat_min, lat_max]`` of its port. AWREADY, WREADY, ARREADY and RVALID are
each high with probability ``axi_ready_pct`` (80 by default). WREADY is held
low until the burst's address has been accepted. A burst that holds a
``faults.txt`` address is answered with SLVERR on its first access only. An
errored read returns random data, and an errored write still stores its data,
as the model assumes for HARQ lines. With ``sys_write_hold N`` in
``config.txt`` the system memory holds AWREADY and WREADY low and raises no
write response for N cycles, counted from the first write address the block
offers.

Memory is a sparse byte array. Every burst is recorded with its address, beat
and byte counts, response and the cycles of its address handshake and, for
writes, of its response.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - Outputs low while ``rst_n`` is low and for the two synchronizer cycles
       (TREADY, PREADY, ``irq_o``, every AXI VALID and READY)
     - ``wz_tb`` and ``wz_sva_top``
   * - ID reads 0x575A0100 in the first cycle after release, and CTRL reads 0
     - ``wz_tb``
   * - PREADY high in the first access cycle, PSLVERR never set
     - ``wz_apb_master`` and ``wz_sva_top``
   * - Stream beat held stable while TREADY is low
     - ``wz_llr_source`` and ``wz_sva_top``
   * - AR, AW and W held stable until READY
     - ``wz_axi_mem`` and ``wz_sva_top``
   * - INCR bursts of full width, no 4 KB crossing, aligned address, zero
       AxLOCK, AxCACHE, AxPROT and AxQOS, read ID 0 and write ID 1
     - ``wz_axi_mem`` and ``wz_sva_top``
   * - WLAST on the last beat and only there
     - ``wz_axi_mem``
   * - Partial strobes only on the last beat of a system write, full strobes
       on HARQ writes
     - ``wz_sva_top``
   * - BREADY high with a response pending on both ports, HARQ RREADY high
       with read data pending, system RREADY low for one cycle at most
     - ``wz_sva_top``
   * - Every HARQ write inside a range of ``harq_allowed.txt``
     - ``wz_axi_mem``
   * - CMPL_HEAD never decreases, never passes the completions written with
       OKAY, and ``irq_o`` is high once it passes CMPL_TAIL
     - ``wz_tb``
   * - Completion entries filled with OKAY in ring order, exactly 32 bytes
       each, none beyond the job count
     - ``wz_cmpl_checker``
   * - Memory equal to ``expect.txt`` byte by byte (only the bits of
       ``expect_mask.txt`` where a byte is listed there), no byte written on
       both ports, no written byte outside ``expect.txt``
     - ``wz_cmpl_checker``
   * - System reads only inside the descriptor ring, every descriptor up to
       the job count read exactly once
     - ``wz_cmpl_checker``
   * - Hard-bit, report and HARQ write responses of an accepted job before its
       completion address is issued (ranges shared by two accepted jobs are
       skipped)
     - ``wz_cmpl_checker``
   * - CNT_DONE, CNT_REJECTED, CNT_BLK_FAIL and CNT_HARQ_ERR equal to the
       counts in the expected completions and reports, CNT_DROPPED equal to
       the beats the model drops by policing rules 3 and 4
     - ``wz_tb``
   * - IRQ_STATUS causes DESC_ERR, STRAY, HARQ_ERR, OUT_ERR and REJECT set
       exactly when the expected completions call for them, FATAL clear
       after a restart
     - ``wz_tb``
   * - ``irq_o`` equal to the OR of the set causes with IRQ_ENABLE at 0x7E,
       and low after write-one-to-clear
     - ``wz_tb``
   * - ABORT_STATUS 0 before the first abort, and 1 (found) or 2 (ignored)
       as expected after every ABORT write
     - ``wz_tb``
   * - Both engines start one block of a two-block job, and the job completes
       within the bound of Engine balance
     - ``wz_tb``, ``engine_balance`` only
   * - Run finished within ``max_cycles``
     - ``wz_tb`` watchdog
   * - Every completion address within the completion-time bound of its job,
       in runs that keep to the conditions of the bound
     - ``run_top.sh`` with ``python3 -m wz_model.faults bound``

A mismatch names the first ten wrong bytes with their address, the expected
and actual value, the port that wrote the byte and the record it belongs to.
The record is found from the descriptors in the preloaded ring: completion
entry and field, hard-bit byte and code block, report word, HARQ header word,
line lane or meta word. The model leaves hard-bit and report ranges out of
``expect.txt`` when one of their writes was faulted, so a system write inside
a job's hard-bit or report range is not reported as unexpected.

The dropped beat counts are taken from the model's ``# dropped beats`` comment
in ``expect.txt``. CNT_DROPPED and STRAY are skipped when that line is missing
or the stream was not fully taken. OUT_ERR is skipped when a job was aborted,
because ABORTED takes precedence over OUTPUT_ERR in the status. CNT_HARQ_ERR is
skipped when a report of an accepted job is left out of ``expect.txt``.

Reset test
----------

With ``+reset_mid_traffic`` the testbench picks a beat number at random on the
seed and asserts ``rst_n`` a few cycles after that beat is taken. Reset is
held for 3 to 20 cycles while the outputs are checked. After release, ID and
CTRL are read in the first cycle after the synchronized release. The memories
and the stream are then reloaded from the vector files and the whole job set
is run again and checked as above. The seed also selects the job set under the
reset (``back_to_back``, ``dr2_flush_then_retx``, ``multi_block`` or
``combine``).

Verilator starts every flop from a random value (``+verilator+rand+reset+2``).
A flop with an asynchronous reset keeps that value until the first clock edge
if its reset input starts low and never falls. The testbench therefore turns
assertions off at time zero and back on after two clock edges of reset, and
its own output check during reset also starts at the third edge.

Job aborts
----------

The effect of an abort depends on where the job is when the write lands, so
every abort is tied to observable events and the model predicts the outcome
for the whole window. The stream source can be held at a beat position
(``hold`` in ``aborts.txt``). An abort is then written once the held stream
has reached that position and its own trigger holds: a number of beats taken,
a number of HARQ read requests in the job's images, or a number of HARQ write
responses in them. For a ``beats`` trigger the testbench also waits until
DESC_HEAD has passed the job and the slowest descriptor read could have
returned, because an abort only finds a fetched job. After the write
ABORT_STATUS is read back, and once every abort is written the stream is
released. Beats of the aborted job that follow are dropped by the block.

Where the outcome depends on timing that the model cannot know, only those
bits are masked. This is the ITERATIONS field of a block stopped in an engine
and the job's largest ITERATIONS in its completion. SYN_OK, CRC_OK, flags,
hard bits, statistics and HARQ images are compared in full. The readings the
model takes where the specification is silent are listed in the model notes.
Each abort test ends with a clean job whose outputs are compared byte for
byte, and a model test checks that this job is predicted exactly as in a run
without the abort.

Engine balance
--------------

The ``engine_balance`` test decodes one job of two BG1 blocks at Zc 384 with
32 iterations and ET off. With ``engine_balance 1`` in ``config.txt`` the
testbench counts the start handshakes (``start_valid_i`` and
``start_ready_o``) of ``u_dut.g_engine[0].u_engine`` and
``u_dut.g_engine[1].u_engine`` and times each block from its start to its
result handshake. Each engine must start exactly one block. The job's
completion address handshake must come less than T_stream + 1.5 T_block
cycles after its first beat, where T_stream runs from the first to the last
beat taken and T_block is the longer of the two block times. Both blocks on
one engine would need about T_stream / 2 + 2 T_block.

Tests
-----

Every test of ``python3 -m wz_model.gen_top --list`` runs at seed 1, and
``dv/tests/cases/top_suite.txt`` adds further seeds, back-pressure settings
and the reset test.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``smoke``
     - One single-block job
   * - ``qm_layers_rv``
     - Every QM with several layer counts and RVs
   * - ``multi_block``
     - One job of several code blocks with CRC early termination
   * - ``back_to_back``
     - Six jobs of both base graphs and mixed sizes in a row
   * - ``small_zc``
     - CRC type none, lifting sizes down to 2, filler
   * - ``repetition``
     - E above the circular buffer, saturating accumulation order
   * - ``lbrm_rv3``
     - Limited-buffer rate matching with RV3 and a combine retransmission
   * - ``crc16_single``
     - CRC16 transport blocks with CRC early termination
   * - ``reject``
     - One job per validation code, DUP_TAG, rejected jobs between good ones
   * - ``combine``, ``dr1_combine_load``, ``qm_change_retx``
     - HARQ combine against a prior, under HARQ latency and with a QM change
   * - ``dr2_flush_then_retx``, ``dr6_dtx_flush``
     - Flush followed by its retransmission, DTX flush invalidating an image
   * - ``trunc``, ``overrun``, ``foreign_tag``, ``late_beats``,
       ``lost_streams``, ``timeout``
     - Stream policing: early TLAST, overrun, foreign and late tags, jobs
       without beats, inactivity timeout
   * - ``dtx``
     - DTX detection with a threshold
   * - ``slverr_harq``, ``slverr_out``, ``desc_err``
     - SLVERR on HARQ, output and descriptor accesses
   * - ``random``
     - Random job mix
   * - ``abort_before_stream``
     - Three-block flush job aborted once fetched and before its first beat,
       behind a clean job: every block an empty marker
   * - ``abort_mid_block``
     - Three-block flush job aborted twice half way through block 0: zero fill
       and write-back of block 0, markers for blocks 1 and 2
   * - ``abort_mid_prefill``
     - Combine job against a valid prior, HARQ latency 300 to 500, aborted
       after its third HARQ read with its stream held after 4 beats
   * - ``abort_mid_decode``
     - Single-block flush job at Zc 384 with 32 iterations and ET off, aborted
       once all its HARQ writes are answered, so during decoding
   * - ``abort_unknown_tag``
     - ABORT of a tag that no job holds, half way through a job: ignored and
       nothing changes
   * - ``r2_4_same_base_flush``
     - Two single-block flush jobs on one HARQ base and HARQ_ID, the second
       DTX, HARQ write latency 100, then a combine retransmission of the
       second that must report PRIOR_ABSENT
   * - ``dr14_retx_same_cycle``
     - Three rounds of a flush job and its combine retransmission on one HARQ
       base, six fillers and a flush job on another base in the freed slot 0.
       The flush job's completion response is released 358 to 375 cycles
       after the retransmission's last descriptor beat (config ``meet``), one
       offset per round, so seeds 1 to 6 take each offset once. The
       retransmission's next stream beat follows that descriptor beat by 371
       cycles, a few cycles after its validation, so the window holds the
       validation cycle.
   * - ``dr15_flush_abort_behind_combine``
     - Three-block combine job against a valid prior, HARQ latency 300 to
       500, a flush job on the same base aborted before any completion, then
       a combine retransmission that must report PRIOR_ABSENT on every block.
       Odd seeds hold the stream at the flush job's first beat, even seeds at
       the combine job's fourth beat, so that the abort comes about 100
       cycles after the flush job's fetch.
   * - ``engine_balance``
     - Two-block job split over both engines, completion time bound
   * - ``harq_wr_err_line``, ``harq_wr_err_header``
     - Three-block flush job with SLVERR on a line write or on the first header
       write of block 1, so block 1 reports HARQ_WR_ERR and ends with an
       invalid header. A combine retransmission then finds no prior for
       block 1 (PRIOR_ABSENT) and combines blocks 0 and 2.
   * - ``combine_dtx``
     - Three-block combine job against a valid prior whose block 1 is DTX. The
       block is not decoded and its image is kept, and a second retransmission
       combines with that image.
   * - ``rob_full``
     - Twelve-block job with the system write channel held for 30,000 cycles
       from its first address, so finished blocks take every reorder entry
       before any output leaves. Order and content are checked after release.
   * - ``abort_mid_writeback``
     - Single-block flush job at 32 iterations aborted once its first header
       write is answered, with its line writes in flight. A combine job on the
       same HARQ base follows and must find the image complete.
   * - ``abort_rejected``
     - A job rejected with BAD_QM, aborted after 3 of its 10 beats while the
       job before it decodes. It keeps its status, gets ABORT_SEEN, and its
       remaining beats are dropped without counting.
   * - ``readout_overlap`` (also with ``+engines=1``)
     - An 8,192-bit job at Zc 384 followed by a 1,000-bit BG2 job at Zc 104 on
       one engine, so the second block loads while the first block's readout
       still drains (on the one-engine build, and on the default build when
       both jobs land on one engine). Hard bits, CRC_OK and the block counters are checked.
   * - ``+engines=1`` on ``smoke``, ``dr1_combine_load`` and ``abort_mid_block``
     - The one-engine build: a single block, a three-block combine job under
       HARQ latency and an abort in mid-block
   * - ``reset_mid_traffic``
     - Reset during traffic, then a clean replay
   * - ``+incremental`` on tests with complete streams
     - Doorbell rung one to three jobs at a time, CMPL_TAIL written as
       completions arrive, beats waiting for a job that is not yet fetched
   * - any test with ``+cmpl_fault=N``
     - SLVERR on the first write of completion N: HALTED, FATAL and
       FATAL_INDEX, RESTART, and the same completion written again

Cover points
~~~~~~~~~~~~

Every run prints at least three ``cover:`` lines. We look at them when a test is added
or a model setting changes, to see that the traffic reaches the case it is
meant for.

.. list-table::
   :header-rows: 1

   * - Counter
     - Meaning
   * - stream gaps
     - Cycles without a beat while beats remain
   * - TREADY stalls
     - Cycles with a beat offered and TREADY low
   * - reads open, writes open
     - Most bursts outstanding at once, per port and direction
   * - SLVERR
     - Faults injected, per port
   * - R stalls
     - Cycles with RVALID high and RREADY low on the system port
   * - restarts
     - RESTART writes after a halted ring
   * - reset at cycle
     - Cycle of the injected reset, or -1
   * - block results taken while held
     - Engine results handed over while the system write channel is held,
       printed only by runs with ``sys_write_hold``

Running
-------

``make test-top`` runs ``dv/tb/run_suite.sh``, which builds the testbench,
runs the list in parallel and ends with the line ``N passed, N failed``.
A single test runs as::

   dv/tb/run_top.sh TEST SEED [plusargs]

It writes the vectors to ``build/top/TEST_SEED`` through
``python3 -m wz_model.gen_top`` and leaves ``run.log`` beside them.

.. list-table::
   :header-rows: 1

   * - Setting
     - Default
     - Effect
   * - ``SEED``
     - 1
     - Seed of the generator tests in ``run_suite.sh``
   * - ``JOBS``
     - ``nproc``
     - Parallel runs in ``run_suite.sh``
   * - ``RAND_RESET``
     - 2
     - ``+verilator+rand+reset`` value (0 starts from zero)
   * - ``RESET_BASE_TEST``
     - by seed
     - Job set under ``reset_mid_traffic``
   * - ``TOP_TIMEOUT``
     - 3600
     - Wall-clock limit of one run in seconds
   * - ``+axi_ready_pct=N``
     - 80
     - Ready and RVALID probability of both memories
   * - ``+reset_mid_traffic``
     - off
     - Reset test mode
   * - ``+incremental``
     - off
     - Rings the doorbell and consumes completions during the run. Tests that
       drop or truncate streams are not valid in this mode, because a beat
       whose job is not yet fetched is dropped as stray while another job is
       current.
   * - ``+cmpl_fault=N``
     - off
     - Adds a fault on completion entry N to the system memory. The expected
       memory is unchanged, because the completion is written again after
       RESTART. Exactly one restart is required.
   * - ``+engines=1``
     - off
     - Selects the one-engine build. A binary of the other build stops at once
       when given this setting.
   * - ``+timing_log=FILE``
     - off
     - Writes ``beat N CYCLE`` for every accepted stream beat and ``cmpl N
       CYCLE`` for the address handshake of every completion write

A run that cannot generate its vectors, build or finish is a failure.

The generator also writes ``jobs.txt`` when a test keeps to the conditions of
the completion-time bound (memory latencies of at most 100 cycles, no abort
and no held system writes). It holds the beat that closes each job at the
stream and the job's allowance. ``run_top.sh`` then adds ``+timing_log`` and,
after a passing run, checks every completion against the bound with
``python3 -m wz_model.faults bound``. A job above its bound fails the run. Runs
with ``+axi_ready_pct``, ``+cmpl_fault``, ``+incremental`` or
``+reset_mid_traffic`` leave those conditions and are not checked.

Status
------

``dv/tb/run_suite.sh`` runs every generator test at seed 1 plus the runs of
``dv/tests/cases/top_suite.txt`` (71 runs, four of them on the one-engine
build). We ran it with ``JOBS=3`` from random initial state, and all 71
passed. Runs that are expected to fail are listed in
``dv/tests/cases/known_failures.txt``, which is empty.

``wz_dispatch`` indexes its buffer arrays at their own width, so the
one-engine build uses the default warnings. Assertions in that build check
that every buffer index it receives is below its buffer count.

Earlier, wider campaigns from the same testbench covered every generator test
at seeds 2 to 8, seeds 11 to 13 with ``+axi_ready_pct=25``, seeds 14 and 15
with ``+cmpl_fault``, the tests with complete streams at seeds 20 to 23 with
``+incremental``, and ``reset_mid_traffic`` at seeds 1 to 24 and 31 to 34.
Those campaigns found the difference over CNT_DROPPED (the specification now
says that rule-3 drops are not counted) and the failure of
``abort_before_stream``, whose cause was in the HARQ write-back line issuer
and is fixed. They were not repeated after the last RTL changes.

Formal proofs
-------------

Four blocks are proved with SymbiYosys on small harnesses in ``dv/formal``.
Each harness instantiates the unmodified RTL and drives it from free inputs,
which it turns into legal traffic by construction (for example, an offer that
was not taken is repeated unchanged). No proof rests on an ``assume``. The RTL
is read with ``SYNTHESIS`` defined, because the formal front end accepts only
properties of one boolean expression and the RTL assertions use implications.
Each harness therefore states every property twice, once as a single
expression for the solver and once as an implication for Verilator.

.. list-table::
   :header-rows: 1

   * - Block
     - Size
     - Properties
     - Engine
     - Result
   * - ``wz_fifo``
     - DEPTH 3, 4-bit data
     - A tagged push comes out exactly once, unchanged, and after every entry
       pushed before it. The count equals pushes minus pops and never passes
       DEPTH, and the handshakes follow the count.
     - ``abc pdr``, unbounded
     - proved, under 1 s
   * - ``wz_bitpack``
     - IN_W 4, OUT_W 2, messages up to 31 bits
     - A tracked input bit leaves at its own stream position with its value.
       No more bits leave than entered and at most BUF_W are held. The last
       word brings the output count to the input count exactly, and only the
       last word is partial. A word is offered whenever a whole word is held
       or the last chunk has been taken.
     - ``abc pdr``, unbounded
     - proved, 5 s
   * - ``wz_seg_div``
     - 6-bit dividend, 4-bit divisor
     - For every start with ``dividend >> qbits < divisor``, quotient times
       divisor plus remainder equals the dividend and the remainder is below
       the divisor. ``done_o`` rises exactly ``qbits`` cycles after the start,
       with ``busy_o`` high until then.
     - ``abc pdr``, unbounded
     - proved, 6 s
   * - ``wz_dispatch``
     - two engines, 32 lanes
     - A soft buffer is allocated only after both the engine load done and the
       write-back read done of its previous block. Reorder entries are
       allocated in ring order, together with the prefill request for the same
       buffer. Rate recovery is offered only an owned, prefilled buffer, an
       engine is started only on an owned, prefilled buffer of its own pair,
       and write-back is requested only for an owned buffer. At most eight
       reorder entries are in use.
     - ``abc bmc3``, bounded, depth 20
     - passes, 30 s
   * - ``wz_dispatch``
     - one engine, 32 lanes
     - The same properties
     - ``abc pdr``, unbounded
     - proved, 2 min

The dispatch harness replaces ``wz_sb_buf`` with a stand-in without storage
(``wz_sb_buf_stub.sv``), because the buffer contents never reach the
allocation logic. The job table is built from free busy, ready, accepted and
block-count bits per slot, and a slot flagged as current carries the ring
index the walk waits for. Prefill, rate recovery and write-back answer only
for a buffer that was handed to them, and each engine holds at most two
started buffers and decodes one block at a time. The data ports are idle.

With two engines ``abc pdr`` did not converge within ten minutes, so that
configuration is proved to a bound only. A cover run (``dispatch_cover.sby``)
checks that a buffer can be allocated again within the bound. It is first
reached at step 12, so depth 20 takes every buffer through one full lifetime
into its reuse. The one-engine proof has no bound, but it never exercises the
choice between engines.

We checked that each proof can fail by running it on mutated copies of the
RTL: a FIFO pointer wrapping one entry late, ready stuck high and corrupted
storage, a bit packer ready limit one too high, a chunk mask one bit too wide
and ``out_last_o`` missing when a message ends on a word boundary (found only
by the progress property), a divider done one cycle early and a strict
comparison in the subtract step, and a dispatch release after the load done
alone (found at step 12 with one engine and with two). Every mutant failed.

Random simulation
~~~~~~~~~~~~~~~~~

The same harnesses run together in ``wz_formal_tb`` on Verilator with
``--assert``, so the RTL assertions are checked as well. A run lasts 20,000
cycles with random stimulus, random initial state and one reset halfway. It
fails unless it sees at least 100 of each of these events: tracked FIFO
tokens leaving, tracked bits leaving, divisions with more than two quotient
bits, buffer allocations and buffer releases.

Running
~~~~~~~

``dv/formal/run.sh`` runs every proof with ``sby -f`` into
``build/formal/<block>``, then builds the testbench and runs it at seeds 1 to
3. It ends with the line ``N passed, N failed``. A proof that fails, errors
or times out counts as failed.

.. list-table::
   :header-rows: 1

   * - Setting
     - Default
     - Effect
   * - ``FORMAL_TIMEOUT``
     - 900
     - Wall-clock limit of one proof in seconds
   * - ``FORMAL_SEEDS``
     - ``1 2 3``
     - Seeds of the random simulation

The current result is ``9 passed, 0 failed`` in about three minutes.

Coverage
--------

Coverage is measured on Verilator's own line and branch points. The top
testbench and the unit benches are built a second time with
``--coverage-line --coverage-user`` into ``build/cov``, and every run writes its
own ``coverage.dat``. ``WZ_COVERAGE=1`` selects this build in
``dv/tb/run_top.sh``, ``dv/tb/run_suite.sh`` and the unit ``run.sh`` scripts,
and ``BUILD_DIR`` moves a unit bench out of its usual folder. Without the
variable the scripts behave as before.

``dv/cov/run.sh`` runs the top suite, then the eight unit benches side by side,
merges the data with ``verilator_coverage`` and writes ``build/cov/summary.txt``
(per-file table, cover point counts, exclusions), ``build/cov/uncovered.txt``
and an annotated source tree in ``build/cov/annotated``. ``make coverage``
runs it. The whole run takes about eight minutes on eight cores.

We count only files under ``rtl/``. A point is summed over every instance and
every run, so a line of ``wz_fifo`` is covered when any of its instances
reaches it. Lines are the source lines of Verilator's line points (statement
blocks). Branches are the if/else and ``?:`` points and the case arms.
Continuous assignments carry no point in Verilator.

The run fails when lines or branches are below 90 %, when a run wrote no
coverage data (build failure, crash, timeout or an assertion stop), or when an
exclusion matches no point. A test that completes with a mismatch is listed
as a note and is left to ``make test``.

Exclusions
~~~~~~~~~~

``dv/cov/exclusions.txt`` holds one exclusion per line as file, line or line
range, and reason. Lines and branch points inside the range are removed from
both counts. The summary prints the first source line of every range, so a
range that moved with an RTL edit is easy to spot. The current entries fall
in four groups:

- constant functions that build CRC and Gold sequence tables while the design
  is elaborated (``wz_crc``, ``wz_harq_crc32``, ``wz_ingress_gold``)
- functions whose arms end in ``return`` (``clamp_lanes`` in ``wz_ldpc_dp``,
  ``row_wrap`` in ``wz_rr``). Verilator 5.052 never counts such an arm, which
  a small function of the same shape confirms.
- default arms of case statements that list every state of their enum
- tracking logic under ``ifndef SYNTHESIS`` that only feeds assertions

Cover points
~~~~~~~~~~~~

``dv/cov/wz_cov_top.sv`` is bound into ``wz_top`` in the coverage build only.
Its ``cover property`` statements watch the ports and a few internal
handshakes. Job properties are sampled when the completion of an accepted job
starts, and the status when any completion starts. A point is hit when its
count in the merged data is above zero.

.. list-table::
   :header-rows: 1

   * - Group
     - Points
   * - Modulation and layers
     - Every QM (1, 2, 4, 6, 8), every layer count, every RV
   * - Code
     - BG1, BG2, CRC none, CRC16, CRC24A, several code blocks, filler,
       limited-buffer rate matching with Ncb below N, two E values in one job
   * - Early termination
     - Each ET mode, a block that stops before its iteration limit
   * - Job status
     - Every status code the specification can produce (BAD_BG and BAD_RV
       are never produced, because both fields are fully legal)
   * - HARQ
     - Flush with touched columns, flush with nothing to write (DTX, ABORTED
       or no column), combine with a usable prior, PRIOR_ABSENT,
       HARQ_INTEGRITY, HARQ_WR_ERR, combine block flagged DTX or ABORTED
   * - Stream
     - TREADY low with a beat offered, truncation, overrun, timeout, stray
       beat
   * - AXI back-pressure
     - VALID high with READY low on AR, AW and W of both ports
   * - Engines and queues
     - A start on engine 0 and on engine 1, both engines busy, every reorder
       entry allocated, every job slot busy, ring halted, interrupt raised

The block never holds off R or B itself (BREADY and HARQ RREADY stay high, and
the job queue asserts system RREADY whenever read data can arrive), so those
channels have no back-pressure point.

Results
~~~~~~~

We ran ``make coverage`` with ``JOBS=3``. It gave ``82 passed, 0 failed``,
with the top suite at 69 runs (three on the one-engine build) and every unit
bench passing. Totals over ``rtl/`` are 99.9 % of line points (1,369 of
1,371) and 98.4 % of branch points (1,111 of 1,129).

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - common
     - 5 / 5
     - 18 / 18
   * - crc
     - 19 / 19
     - 30 / 30
   * - dispatch
     - 77 / 77
     - 62 / 62
   * - engine
     - 274 / 274
     - 202 / 205
   * - harq
     - 164 / 164
     - 179 / 179
   * - ingress
     - 190 / 192
     - 143 / 150
   * - jobq
     - 196 / 196
     - 131 / 132
   * - out
     - 144 / 144
     - 162 / 165
   * - rr
     - 143 / 143
     - 84 / 87
   * - seg
     - 152 / 152
     - 100 / 101
   * - top
     - 5 / 5
     - none

All 70 cover points are hit. ``harq_wr_err_line`` and ``harq_wr_err_header``
reach ``cover_harq_wr_err``, ``combine_dtx`` reaches
``cover_harq_combine_dtx``, and ``rob_full`` holds every reorder entry
allocated (``cover_rob_full``). The one-engine runs record no points for the
second engine, so ``cover_engine_1`` and ``cover_engines_together`` come from
the default build.

The branches left open at the top and in the unit benches are:

- ``wz_ingress``: a beat of a later job while the current job streams
  (lines 293 and 298), a beat of a closed job in JOB_FILL and JOB_ABORT, a
  job that vanishes before it is ready, and the abort of a rejected job
- ``wz_rr`` and ``wz_seg``: a rate-recovery start position inside the filler
  (``wz_rr`` line 263, ``wz_seg`` line 463), and DONE held by the dispatcher
- ``wz_ldpc_ctl``: a job aborted while its block's readout drains (line
  699), the end of the iteration bound reached on a converged iteration (line
  815), and a final readout start held for a cycle (line 831)
- single wait arms in ``wz_jobq`` (segmentation not ready), ``wz_out`` (a
  start or summary that waits) and
  ``wz_out_cmpl`` (rings still running in CMPL_HALTED), and a run-length
  limit in ``wz_rr_row``

Fault campaign
--------------

The fault campaign runs 2,000 small jobs through the top-level testbench, each
with exactly one input fault. A job passes when its completion and every byte
the model expects for it are written, and when it completes within the time
bound below.

Batches
~~~~~~~

``python3 -m wz_model.faults generate`` writes 100 vector directories of 20
jobs each, and batch *b* uses seed 1000 + *b*. Job parameters and faults are
drawn from the batch seed. Every job is one code block with CRC16 (TBS 64 to
1,512 bits) of either base graph, with QM 2, 4 or 6, one or two layers,
MAX_ITER 2 to 10 and any ET mode, at an LLR amplitude of 24. The first job of a
batch is longer (TBS 800 to 1,432 at rate 0.3 to 0.4), so the descriptors
behind it are fetched before its stream ends. Jobs with a HARQ fault combine
against a prior, and so do about one in five of the others (invalid
descriptors excepted), against a good one. Every batch runs with a
ring of 32 entries, DTX_THRESH 8 and TIMEOUT 4,000.

Each job draws its data from its own generator, so a fault never changes the
data of another job.

.. list-table::
   :header-rows: 1

   * - Fault
     - Injection
   * - ``early_tlast``
     - The stream is cut at a random beat, which carries TLAST
   * - ``overrun``
     - One to three extra beats with the job's tag after its G LLRs, TLAST on
       the last one in 70 % of the jobs
   * - ``foreign_tag``
     - One to three beats with tag 0x7F00 + job index, inserted into the
       stream or replacing its tail
   * - ``lost_stream``
     - The job has no beats
   * - ``dtx``
     - Every LLR is 0, or in -2 to 2
   * - ``stale_harq_id``
     - Combine against a prior whose header names HARQ_ID XOR 0x100 with a
       valid CRC
   * - ``stale_header_crc``
     - Combine against a prior with one bit flipped in header bytes 4 to 27
   * - ``stale_line_crc``
     - Combine against a prior with one bit flipped in the data or meta word of
       a line in the bitmap
   * - ``slverr_harq_read``
     - SLVERR on the header read or on a line read of a combine job
   * - ``slverr_hard_bits``
     - SLVERR on the hard-bit write
   * - ``bad_field``
     - One of 21 invalid descriptors covering every validation rule that can
       fail, DUP_TAG included (a copy of the previous descriptor)
   * - ``desc_slverr``
     - SLVERR on the descriptor read, and no beats

A lost stream or a foreign-tag tail leaves the job open until the first beat
of a later job closes it by policing rule 2. The model assumes that the later
job is already in the job table, which holds only among the first eight
descriptors of a batch. These faults are therefore placed on jobs 3 to 6,
followed by a job with its own beats, or on the last job, which the timeout
closes after the stream has ended.

Checks
~~~~~~

The testbench checks a batch against the faulted model expectation as in any
other test, so the status, flags, reports, hard bits and HARQ writes of every
job are compared byte for byte, and so are the counters. In a failing batch a
``MISMATCH`` line is charged to the job whose completion entry, output, report
or HARQ region holds the address. Any other error (a design assertion, the
watchdog, a crash or the wall-clock limit) fails every job of the batch.

For the completion time the testbench runs with ``+timing_log``. The
generator replays the model's policing on prefixes of the stream to find the
beat that closes each job at the stream. A job closed by the timeout is given
the last accepted beat plus TIMEOUT, and a DESC_ERR or DUP_TAG job the closing
beat of the job before it. Because completions are written in order, the
bound is taken from the later of that beat and the previous completion:

.. code-block:: text

   T_cmpl(j) - max(T_close(j), T_cmpl(j - 1)) <= T_job(j)

T_job is the completion-time bound of the interface specification (section
*Completion time*). The generator computes it per job with
``top.job_allowance``, which takes the active rows of every block from the
model, and writes the allowance without the fixed drain of 1,000 cycles to
``jobs.txt``. The testbench memories stay inside the conditions of the bound,
with latencies of 10 to 40 cycles on the system port and 20 to 100 on the
HARQ port and READY or RVALID in 80 % of cycles.

The neighbour property is checked in the model. Each batch is built once
without faults and twice with faults on the even or on the odd jobs only.
Every job without a fault must give the same status, flags, C, reports, hard
bits, HARQ writes and memory bytes as in the clean batch. The comparison
reports every job when a faulted batch is compared as if it were clean, so it
can fail.

Running
~~~~~~~

``dv/tb/run_faults.sh`` builds the testbench and copies the binary into
``build/faults``, so a rebuild started elsewhere cannot replace it during the
campaign. It then generates the batches, runs them in parallel and calls
``python3 -m wz_model.faults check``. The check writes
``build/faults/summary.txt`` with the counts per fault, the neighbour
differences and every miss with its batch, seed, job and reason. The last line
is ``N passed, N failed`` over jobs. The script exits nonzero when fewer than
99 % of the jobs pass, when a neighbour differs or when fewer than
BATCHES x 20 jobs are checked.

.. list-table::
   :header-rows: 1

   * - Setting
     - Default
     - Effect
   * - ``BATCHES``
     - 100
     - Batches of 20 jobs
   * - ``FAULT_SEED``
     - 1000
     - Seed of the first batch
   * - ``JOBS``
     - ``nproc``
     - Parallel generators and simulations
   * - ``TOP_TIMEOUT``
     - 600
     - Wall-clock limit of one batch in seconds

Result
~~~~~~

We ran ``make faults`` (``dv/tb/run_faults.sh`` with ``JOBS=3``) at the
defaults. It ends with ``2000 passed, 0 failed`` (100 %). Every job completed
with the model's status and bytes within its bound T_job. The latency column
is the largest completion time minus the allowance, that is the part of the
fixed drain of 1,000 cycles that a job used, so a negative value means the job
finished inside its allowance alone. The closest job used 67 % of its bound
(an ``early_tlast`` job of batch 64, 1,883 of 2,811 cycles), and the longest
tail beyond the allowance was 127 cycles, on a DESC_ERR job. The model shows no
neighbour difference.

The same run on the design as it now stands (``JOBS=2``) ends with
``1999 passed, 1 failed`` (99.95 %), still above the 99 % target. The miss is
job 4 of batch 43 (seed 1043), a ``foreign_tag`` fault of the ``tail``
variant. Its status and bytes match the model, but its completion came 2,207
cycles after its input against a bound of 1,789. The foreign beat at the head
of the input buffer waits, as the Stream section of the interface
specification requires, while any fetched job is not yet validated. Validation
takes 367 cycles a job, one job at a time, and four more descriptors were
fetched during the wait, so it lasted 2,199 cycles. The beat that closes job 4
had already been taken into the two-beat input buffer, and the campaign
measures the close at that handshake, so the wait falls inside the measured
time although the bound does not allow for it. Measured from the cycle the
block took a beat again, job 4 completed in 431 cycles. Before the registered
TREADY the same wait held the closing beat at the port, so the run passed. We
left the bound and the campaign's measure unchanged. The table below is from
the earlier run.

.. list-table::
   :header-rows: 1

   * - Fault
     - Jobs
     - Passed
     - Latency
   * - ``bad_field``
     - 185
     - 185
     - 49
   * - ``desc_slverr``
     - 188
     - 188
     - 127
   * - ``dtx``
     - 164
     - 164
     - -549
   * - ``early_tlast``
     - 171
     - 171
     - 72
   * - ``foreign_tag``
     - 184
     - 184
     - -353
   * - ``lost_stream``
     - 36
     - 36
     - -556
   * - ``overrun``
     - 194
     - 194
     - -460
   * - ``slverr_hard_bits``
     - 175
     - 175
     - -434
   * - ``slverr_harq_read``
     - 149
     - 149
     - -629
   * - ``stale_harq_id``
     - 175
     - 175
     - -703
   * - ``stale_header_crc``
     - 181
     - 181
     - -644
   * - ``stale_line_crc``
     - 198
     - 198
     - -612

Before the fix of the HARQ line issuer after a context ring wrap, the same
batches stopped at design assertions in 18 of 100 batches (``wz_dispatch``:
"write-back reads the buffer in rate recovery" and "write-back done for a
free buffer", ``wz_harq_wb``: "line written before the header invalid
response"). They needed several faulted jobs in flight, for example the
faults of jobs 0, 2, 4, 5, 6 and 7 of batch seed 1003. These batches are the
ones to rerun first after a change in dispatch or HARQ write-back.

Fixed-point loss
----------------

``python3 -m wz_model.fxp`` compares the bit-exact decoder of the model with
the floating-point decoder of py3gpp on AWGN. Both decode the same noisy
blocks with 8 iterations and no early termination.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Base graph
     - TBS
     - Zc
     - E per transmission
     - RV
     - Rate
   * - ``bg1_r13``
     - 1
     - 1,376
     - 64
     - 4,176
     - 0
     - 0.330
   * - ``bg2_r15``
     - 2
     - 1,000
     - 104
     - 5,080
     - 0
     - 0.197
   * - ``bg1_rv0_rv2``
     - 1
     - 1,376
     - 64
     - 2,088 + 2,088
     - 0, then 2
     - 0.330 combined

Each block is one code block with CRC16. The transmitter uses py3gpp
(``nrCRCEncode``, ``nrLDPCEncode`` and ``nrRateMatchLDPC``), maps the bits to
QPSK as in TS 38.211 and adds complex Gaussian noise at the given Es/N0. The
LLR of each bit is 2√2 y / N0 in floating point.

* The floating-point receiver adds the LLRs into the circular buffer at the
  positions that ``nrRateMatchLDPC`` gives for an index vector, sets filler
  positions to +1,000 and calls ``nrLDPCDecode`` once for each of its three
  algorithm options on the same blocks.
* The model receives each LLR multiplied by 8, rounded and clipped to ±127,
  so one LSB is 1/8 in LLR units. Rate recovery (``rm.recover``) saturates as
  in the design and adds RV2 onto the RV0 buffer. ``ldpc.decode`` runs with
  OFFSET 2 (0.25 in LLR units) and ET off.
* A block is in error when any of its K' bits (TBS and CRC) is wrong.

The three options of ``nrLDPCDecode`` in py3gpp 0.6.0 differ less than their
names suggest. We read the installed source to see what each computes:

* the default (``Layered belief propagation``) is layered min-sum without
  scaling or offset;
* ``Normalized min-sum`` is the same layered min-sum with both minima
  multiplied by ``ScalingFactor`` (0.75 by default);
* ``Offset min-sum`` accepts an ``Offset`` argument but never applies it, so it
  computes exactly the default.

The model is therefore judged against the best of the three per configuration,
which is the normalized decoder.

A pilot of 100 blocks per point at five points 0.5 dB apart estimates where
each decoder crosses 10 % BLER. The sweep then takes the two points of the
0.2 dB grid around each estimate and adds a point beyond the edge of any curve
that does not reach 10 %. The SNR at 10 % BLER is interpolated on log BLER
between the two points around it, and linearly in BLER next to a point
without errors. The loss is the model's SNR minus the reference's. The script
prints the crossing of every decoder and configuration, the loss against each
reference, the best reference and the margin to 0.3 dB. It exits nonzero when
a loss against the best reference is above 0.3 dB or a figure is missing.

py3gpp takes about 0.5 s per block at 8 iterations whatever the lifting size,
because it loops over circulants in Python. The script uses at most four
processes. Every finished chunk of blocks is appended to
``build/fxp/chunks.txt``, so ``--resume`` continues a run that was cut short
and ``--from-chunks`` reports from the chunks alone.

Result
~~~~~~

With ``make fxp`` at 2,000 blocks per point the model is within the 0.3 dB
target of the best reference, the normalized decoder, in every configuration.
The default and offset options decode every block identically and need about
0.9 dB more SNR than the model.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Model Es/N0 (dB)
     - Default (dB)
     - Normalized (dB)
     - Offset (dB)
     - Loss to the best (dB)
   * - ``bg1_r13``
     - -0.26
     - 0.65
     - -0.34
     - 0.65
     - 0.08
   * - ``bg2_r15``
     - -2.75
     - -1.86
     - -2.77
     - -1.86
     - 0.02
   * - ``bg1_rv0_rv2``
     - -0.27
     - 0.64
     - -0.36
     - 0.64
     - 0.08

The points of every curve are listed in ``build/fxp/result.txt``, or in
``build/fxp/partial.txt`` when the report is made with ``--from-chunks``.
