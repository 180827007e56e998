Results and known issues
========================

The README gives every measured figure with its commit and the command that
measured it. This note holds the conditions of those runs and the detail of
the known issues. Targets are the requirements' figures.

Release 1.0 is commit 0dddcaa. Every layout of the default units is routed
clean on its RTL (``make pnr-release RELEASE_COMMIT=0dddcaa``), and no RTL
has changed after its layout rows. ``.ci/run`` passed on a clean clone of
04d3b64 with an empty HOME, pinned to two cores beside three layouts. Its RTL
and scripts are the release's, and the commits after it add layout record
lines and documents.

The slot rows come from one run of ``make slot`` at 100-cycle memory latency
on 6c06f49. The RTL of 6c06f49 and e430129 differs from the tree's only in an
elaboration check of ``wz_engine``, which now also accepts 16 lanes. Top-level
verification describes most of these runs and lists the unit throughput
figures under Unit benches.

Conditions
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Result
     - Conditions
   * - Uplink slot
     - BG1 Zc 384, C = 141, 8 iterations, ET off, worst of RV0 to RV3, each
       RV in the worse of its two HARQ modes (combine with the RV0 image, or
       flush as a first transmission without a prior). The run on 6c06f49
       timed the combine cases only.
   * - Low-rate slot
     - BG1 Zc 384, QPSK, rate 0.1, C = 4, E about 3.2 times the buffer, flush
   * - Downlink slot
     - BG1 MCS 27, TBS 1,179,864, C = 141, G = 1,257,984, RV0, from the first
       descriptor read to the last completion
   * - Downlink slot beside the uplink RV2 slot
     - The downlink and uplink RV2 slots together, each timed as when alone,
       in the worse of the two HARQ modes of the uplink slot. The run on
       6c06f49 had the uplink slot in combine mode only.
   * - UCI slot
     - 24 jobs for eight UEs (HARQ-ACK, CSI parts 1 and 2) beside the uplink
       RV2 slot and the downlink slot, in the worse of the two HARQ modes of
       the uplink slot. The run on 6c06f49 had the uplink slot in combine mode
       only.
   * - UCI job alone
     - From the first descriptor read to the completion response. HARQ-ACK
       with A = 20 and E_UCI 1,024, the largest job with A = 1,706 and E_UCI
       16,384. The HARQ-ACK figures come from ``make slot`` and ``make
       uci-latency`` on the same commit.
   * - Fault handling
     - 2,000 jobs with one injected fault each (1,600 uplink, 400 UCI). A job
       passes with the model's status within the specified completion bound.
       Every UCI job stays within its bound, and no neighbour differs. The two
       misses are listed under Known issues.
   * - Fixed-point loss
     - 10 % BLER against the best py3gpp option (normalized min-sum), 2,000
       blocks per point. Not rerun on this tree. The decoder model files are
       unchanged since.
   * - UCI fixed-point loss
     - 10 % BLER against the model's floating-point CA-SCL list 8, for A = 12
       with E = 256, A = 64 with E = 2,048 and A = 400 with E = 4,096, at 4
       LSBs per LLR unit. The run on 369df3e resumed 180 chunks (the DTX cases and
       part of the pilot) of a run on 9cfe328 with the same decoding model.
       The decoder model files are unchanged since.
   * - UCI DTX false successes
     - Noise-only blocks, 2,000 per case, magnitude test off. Each count lies
       inside the binomial band at the CRC's rate (1 in 64 for CRC6, about 1
       in 256 for CRC11 over eight paths).
   * - Top-level suite
     - Instrumented runs
   * - Unit benches and model
     - 20 bench scripts. One HARQ rate case is listed as a known failure. The
       job queue bench runs at eight and four slots and the engine bench at
       384 and 16 lanes, every bench from random flop values. The model runs
       its py3gpp cross-checks.
   * - Lint and elaboration
     - No unwaived warning, no latch, loop, undriven or multiply driven net
   * - Coverage
     - Line and branch coverage of ``rtl/`` and the test plan cover points,
       on the data of the test run, with anchored exclusions that each give
       a reason
   * - Formal proofs
     - Buffer ownership is bounded at depth 20 with two engines and unbounded
       with one. The whole survivor selection at four paths is bounded at its
       pipeline depth. The other proofs are unbounded. The dispatch cover run
       and the random simulations run with them.
   * - Mutants
     - Deliberate test bugs, 16 rows from the UCI units and 12 from the
       shared write and ring modules. Target 30 faults, survivors killed or
       proved equivalent, at most two waived.
   * - CI time
     - ``.ci/run`` pinned to two cores beside three layouts on the other six,
       steps partly side by side. Target inside two hours on two cores, with
       about half an hour wanted. The earlier two-core runs were not all on
       the same machine or load.
   * - Synthesis
     - Slow corner at full size, 2,604 ps, before placement. ``wz_top``
       gives the same figures on e58a5a1. ``wz_ingress`` was run on ef3bc3e.
       Details are in Sign-off.
   * - Layout
     - ASAP7, slow and fast corners. ``wz_engine`` (``wz_ldpc_dp`` whole at
       16 lanes, ``wz_engine_rest`` at 32 lanes), ``wz_rr`` (``wz_rr_rows``
       at queue depth 32, port budgets on both sides of its cuts),
       ``wz_harq``, ``wz_rm``, ``wz_out`` (32 lanes, one engine) and
       ``wz_pol_dec`` (``wz_pol_llr`` at list size 2) are laid out by
       sub-unit, ``wz_dispatch`` at 32 lanes, ``wz_jobq`` at four job slots,
       and the other units whole. Each layout is recorded at its first
       complete run (Sign-off, Layout status).
   * - Gate level
     - 32 lanes. Every control output must be known after reset from X, and
       the top-level tests must pass on the netlist.

Known issues
------------

Layout and timing
~~~~~~~~~~~~~~~~~

* The layouts of release 1.0 ran with a 5 % minimum delay on every input and
  no driving cell or load, and the RTL of ``wz_ingress``, the engine,
  ``wz_sys_arb``, the job queue and the output unit has changed since. On
  the tree's layout round with the new constraints (Sign-off, Layouts of the
  tree) 34 of the 36 layouts are routed clean and ``wz_pol_llr_st`` and
  ``wz_jobq`` are misses after two attempts each (below), so ``make
  pnr-release`` fails and no release is named on the tree.
* ``wz_rr_rows`` routes only with a timing exception. Laid out on its own at
  queue depth 32 under the default 30 % port budgets, it failed setup by
  -390.7 ps at global routing, on paths from its inputs through the row pick
  and word gather, because in ``wz_rr`` those paths have a whole cycle from
  registers to registers. Its ports on those paths take 10 % budgets, and the
  ports on the other side, in ``wz_rr_rest`` and ``wz_rr_rmw``, take 90 %
  (``syn/port_budgets.txt``). The word bus crosses ``wz_rr_rest`` as a bare
  wire, which that layout times as a feedthrough under the default budgets.
  ``wz_rr`` itself is not laid out whole (about 76,700 cells at queue depth
  32).
* ``wz_ldpc_dp`` is laid out at 16 lanes, not at the 384 of the product, and
  with a clock-tree option of its own (one tree for flops and RAM macros,
  Sign-off, Hold buffers of the decoder datapath). Its fast-corner hold after
  routing, +11.5 ps at release 1.0 and +3.8 ps on the tree, is positive but
  under the 20 ps repair margin. The engine's remaining top is laid out at 32
  lanes.
* ``wz_pol_llr_st``, the 23 store-bank macros of the polar LLR unit, is a
  miss on the tree after two attempts (Sign-off, Layouts of the tree). At
  release 1.0 it routed with the hold repair allowed the whole buffer share
  the tool takes (3,244 hold buffers). With input minimum delay 0 the first
  run stopped in clock-tree synthesis at the buffer cap with -87.8 ps hold
  left, and the second, with clock-tree options and a 16 ps margin of its
  own, routed with -5.9 ps fast-corner hold (8,065 hold buffers). The macros
  are the only clock sinks of the layout and their clocks differ by up to
  290 ps. The whole polar LLR unit at list size 2 has 63,083 cells with its
  banks, past the layout budget, so its banks are laid out apart from it.
* ``wz_jobq`` is a miss on the tree after two attempts, both stopped at the
  layout flow's size check: at four job slots it has 133,550 cells, and its
  deadline-scheduling staging (``wz_jobq_stage``, eight entries of a whole
  descriptor and its segmentation result in flops) alone has 106,416, past
  the 40,000-cell budget (Sign-off, Layouts of the tree).
* The rate matcher's write FIFO (32 beats of 144 bits) is in flops, past the
  4,096 bits the layout flow takes for one array, so ``syn/run_pnr.sh``
  raises the check to 4,608 bits for ``wz_rm``, which would otherwise stop
  ``wz_rm_wr``.
* The engine keeps its four banks of finished check-node records in flops (4
  x 6,912 bits at 384 lanes), also past 4,096 bits.
* Synthesis timing is before placement, with the RAM wrappers and the engines
  boxed as timing arcs. The 1,472-deep sign RAM has no matching macro and is
  timed as a register-to-register bound with the same arcs.
* ``wz_dispatch``, ``wz_harq`` and ``wz_rr`` drive their context slot, and
  ``wz_out`` its completion start, combinationally from inputs, a
  port-to-port path in each layout (``make synth`` leaves +556.4 ps on that
  of ``wz_dispatch``).
* The gate-level run is at 32 lanes, where only tests with lifting sizes up
  to 32 apply, and the cell models carry no timing.
* The budgets of the assembled top (Sign-off, Budgets of the assembled top)
  are stated, not timed by any run. They cover the paths that cross a cut
  between two units and the reset release from the synchronizer to every
  unit's ``rst_ni``, and no run assembles the unit layouts or extracts the
  wires, the clock tree and the reset net between them.

Verification
~~~~~~~~~~~~

* The tail guard of the stream closes a job after 2^20 dropped or discarded
  beats. No run reaches that count. The ingress bench sets the limit to 256
  through a parameter, and a guard that closes a rejected job has no output
  there, so only the assertions check it.
* The top-level memory model accepts write data ahead of its address only in
  ``uci_sys_aw_slow`` (``sys_w_before_aw``), so the write-data monitor of the
  testbench can fire only in that run, and never on the HARQ port. The HARQ
  master was checked for the same order in its own bench with AWREADY at
  15 %, in a run that is not part of the suite.
* ``wz_jobq`` accepts 2, 4 or 8 job slots, because the shared descriptor
  fetch takes the slot from the low bits of the ring index. Its bench runs at
  8 and 4 slots only, because its older cases need four jobs in flight.
* ``.ci/run`` on two cores took between 26 min 35 s and about 57 min (7065eb7)
  over the earlier runs, and 67 min 53 s on 7c7140a, pinned to two cores while three
  layouts on the other six cores swapped. The cause of that spread was not
  investigated, so the half hour wanted is neither met nor assured on a
  two-core machine. Every run was inside the two-hour limit.
* The fault campaign's completion bound leaves out the wait of a foreign beat
  held at the input during validation, which is specified. A ``foreign_tag``
  job misses it (batch 43, seed 1043, job 4, 2,184 cycles against 1,789).
* The uplink completion bound leaves out UCI traffic on the system port. A
  ``lost_stream`` job misses it by 34 cycles (batch 13, seed 1013, job 15,
  2,777 cycles against 2,743). Both misses have the right status and bytes.
* Mutant M20 is waived as unreachable for accepted jobs (bounded check of 36
  cycles, the unbounded proof did not finish in 40 minutes). M31, waived by
  reading, left the table with its line, the ingress discard state.
* Mutants M65 and M67 are killed only by assertions on outputs that the
  uplink queue leaves unconnected, and M66 and M72 only by the free-slot
  assertions of ``wz_ring_slot``. No bench output would show those four
  faults. The downlink and UCI queues build ``wz_ring_jobs`` with ``ISSUE``
  set, so no bench elaborates the lines of M65 and M67 and checks their
  outputs.
* Verilator 5.052 never counts the ``return`` arms of ``row_of`` and
  ``elem_of`` in ``wz_rm`` as hit, so they stay open in the coverage report,
  unexcluded.
* ``uci_pusch_demux`` places HARQ-ACK on the PUSCH, but not CSI part 1 or 2.
* The polar decoder bench runs list sizes 8, 4 and 2, the top only 8. The
  whole selection property is proved at four paths (3-bit metrics, at the
  pipeline's depth). At eight paths the solvers did not finish it, so there
  it is proved for each slot's rank only and simulated in full.
* An aborted downlink job writes n or n + 1 of the n blocks handed to rate
  matching, and an aborted UCI job n or n + 1 of the n segments whose reads
  had started, as specified. The tests check the window.
* A downlink job aborted in the cycle its payload reader starts it can still
  read one burst, because it then counts as started, which the specification
  allows. No test aims at that cycle.

Throughput
~~~~~~~~~~

* The worst slot case is the uplink at RV2 in flush mode beside the downlink
  and UCI slots, 170,453 of 172,800 cycles (``make slot``), a margin of
  1.4 %. Its blocks are not decodable at RV2 alone, which does not change the
  time with early termination off.
* HARQ case ``stream_zc64_24`` keeps the R channel busy 87.3 % of cycles.
  Each header holds one of the 32 read slots for a round trip, and with
  15-column priors the four prefill contexts allow about 73 % (by hand, not
  measured).
* Rate recovery runs at up to 16 LLRs per cycle. A row writes one bank word,
  never across a column, every second cycle, so lifting sizes that are not
  multiples of 32 run slower, most of all with Qm 1, where one row takes the
  whole stream. The ``full_rate`` run of the rate-recovery bench (``make
  test-unit``, seed 1) gives 9.1 and 9.2 LLRs per cycle at Zc 36 and 7.9 and
  8.0 at Zc 15 with Qm 1, and 1.5 at Zc 2 and 1.8 at Zc 3 with Qm 1 and
  repetition. With repetition and Qm 2, two interleaver rows that walk the
  same circular-buffer positions 0 or 1 elements apart share one two-cycle
  slot, which gives 12.0 at Zc 36 and 10.1 at Zc 15. Every Zc 384 case runs
  at 15.7 or more, so the requirement's slot is not affected. The cases of
  seed 1 put the closest rows 0, 1, 2, 22, 24, 32, 40, 64 and 65 elements
  apart, and the other distances up to 64 are covered by an assertion and by
  the reasoning in the unit note, not by stimulus.
* Downlink rate matching runs at most Zc bits per cycle under Zc 16 (7.7 at
  Zc 8, under 2 at Zc 2, from the ``measure`` run of the rate-matcher bench
  in ``make test-unit``). At Zc 36 with Qm 1, where each column is read as
  32 bits and then 4 into the job's single row, it also runs below 16 bits
  per cycle. No bench case covers Zc 36, so no figure is given.
  Block boundaries and job setup (about 30 cycles, four sequential
  divisions) cost cycles, so short jobs run below the steady rate.
* The downlink payload reader takes a job only after the previous job's reads
  have drained, which costs about one memory latency per job.
* ``wz_seg`` takes 361 cycles per job, one job at a time, by round robin
  between the queues, so a downlink validation can delay an uplink one by one
  job.
* A block offered to an idle engine waits two cycles for its context (offer
  to load done 72 cycles at Zc 384, 70 before the context ports). Blocks
  queued behind a busy engine are not delayed.
* ``wz_pol_cons`` walks the whole reliability sequence for every block, so a
  block with N below 128 can wait up to about 130 cycles for its masks.

Features not yet available
~~~~~~~~~~~~~~~~~~~~~~~~~~

* Deadline scheduling across four cells (Interface specification, Deadline
  scheduling) is in the RTL of the job queue, ingress, engine and output, and
  ``m_llr_req`` is driven in deadline mode. Most ``sched_`` runs fail and are
  listed in the known failures of the top-level suite with their first wrong
  output (Verification, Deadline scheduling). The order checker finds
  requests that do not name the earliest key, because the staged heads are
  validated one after another through the shared segmentation unit, about
  360 cycles each, so with several cells posting at once a later head
  becomes eligible past the 400-cycle staging bound. Blocks of a job that
  was already late when they reached an engine take up to 81 cycles to leave
  it, against the 40-cycle stop. An ABORT write that meets the deadline in
  ``sched_abort_tie`` reads ABORT_STATUS 2. ``sched_reset`` stalls before the
  first completion of cell 0. The cover points that only these runs reach are
  listed as known unhit in the coverage check. The changed units were
  synthesized (``wz_top``, ``wz_engine`` and ``wz_jobq``, all with positive
  slack). ``wz_jobq``, which holds the staging and the scheduler, is not
  laid out on the tree (a miss, Sign-off, Layouts of the tree), and no
  scheduling test runs at gate level. In-order mode, the reset value of MODE, behaves as
  before and passes every earlier test.
* The late scans of the job queue visit each staged job and each slot once
  every 8 cycles, so a ``TIME`` written past a deadline and back again within
  8 cycles can go unseen.
