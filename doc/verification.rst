Top-level verification
======================

The top-level testbench drives ``wz_top`` at its ports only. It is written
from the interface specification and reads the vector files that the
reference model writes (see *Vector files*). Every expected value comes from
the model. The testbench never looks inside the design, except that it pulses
the synchronized reset once at time zero (see Reset).

Testbench
---------

The testbench is module-based SystemVerilog with tasks and runs on Verilator
with ``--timing --assert``. It is built once into ``build/top/obj`` from
``rtl/wz.f`` and the files below.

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
#. The stream is enabled and DESC_TAIL is written with the job count.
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
as the model assumes for HARQ lines.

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
   * - Memory equal to ``expect.txt`` byte by byte, no byte written on both
       ports, no written byte outside ``expect.txt``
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
   * - Run finished within ``max_cycles``
     - ``wz_tb`` watchdog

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
if its reset input starts low and never falls. The testbench therefore forces
``u_dut.rst_sync_n`` high and then low before the first edge, and releases it.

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

Every run prints three ``cover:`` lines. We look at them when a test is added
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

A run that cannot generate its vectors, build or finish is a failure.

Status
------

We ran the suite (40 runs) and, from the same testbench, every generator test
at seeds 2 to 8, at seeds 11 to 13 with ``+axi_ready_pct=25`` and at seeds 14
and 15 with ``+cmpl_fault``, the 16 tests with complete streams at seeds 20 to
23 with ``+incremental``, and ``reset_mid_traffic`` at seeds 1 to 24 and 31 to
34. All runs start from random initial state. Every run passes except
``late_beats``, which fails at every seed. ABORT is not exercised, because the
model has no abort test yet.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - First wrong output
   * - ``late_beats``
     - fails
     - CNT_DROPPED reads 0. The model drops 4 beats of closed jobs by policing
       rule 3, which says such beats are counted. The register table
       describes CNT_DROPPED as beats whose tag matched no job, so the
       specification must settle which reading holds.
