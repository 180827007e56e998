Sign-off
========

A release passes ``make synth``, ``make pnr`` and ``make gl``, which run
outside CI. Every unit is synthesized and timed at full size, every unit is
laid out with the stock OpenROAD flow on ASAP7, whole or by sub-unit, and the
synthesized top is simulated at gate level at 32 lanes. Each figure below
names the commit it was measured on. Release 1.0 is commit 0dddcaa, whose
layouts are all routed clean and recorded on its RTL. The tree has changed
since, in RTL and in the port constraints of the layouts. Its own layout
round has 34 of its 36 layouts routed clean and two misses, so no release is
named on it (see Layouts of the tree).

Synthesis
---------

``make synth`` synthesizes each unit on its own at full size with Yosys and
times it with OpenSTA at the ASAP7 RVT slow corner, 2,604 ps, before
placement. The RAM wrappers are black boxes that carry the macro arcs. In the
top row both engines are boxed with arcs from their own port slacks. Port bits
count every port of the unit.

The rows of ``wz_engine`` and ``wz_top`` are of commit e58a5a1, whose RTL is
the tree's. ``wz_top`` with the UCI path took 24 minutes of synthesis and 4.2
GB, and ``wz_engine`` 9 minutes and 4.3 GB, on a machine with nothing else
large running. ``wz_engine`` gave the same figures as on 9ff14ad. Both were
synthesized again on 9042e4c, after an elaboration check of ``wz_engine``
changed, with the same cells, port bits and slacks. The row of
``wz_jobq`` is of commit 61cfbbf, whose RTL is the tree's apart from an elaboration check of ``wz_engine``, after the job queue
took its slot count from ``wz_cfg_t``. The rows of ``wz_rm``, ``wz_out``,
``wz_enc_src``, ``wz_dlq``, ``wz_ucq`` and ``wz_pol_out`` are of commit
9ff14ad, whose RTL is the tree's apart from that check. These are the units that the changes since
483f98e touch. The other rows are of 483f98e, except ``wz_ingress``, which
was synthesized again on ef3bc3e. Their RTL has changed since only in the
configuration struct, which lost the polar decoder's ``pol_pe`` field, and in
an elaboration check of ``wz_pol_dec`` on that field.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Port bits
     - Worst setup slack
     - Worst path
   * - ``wz_engine`` (384 lanes)
     - 601,806
     - 4,046
     - +569.6 ps
     - ``wr_bank_q`` to the column rotation register
   * - ``wz_top`` (engines boxed)
     - 769,223
     - 1,410
     - +434.3 ps
     - rate matcher context register to a row queue
   * - ``wz_dispatch``
     - 134,072
     - 8,417
     - +556.4 ps
     - context port to the context slot (port to port)
   * - ``wz_rr``
     - 88,174
     - 1,438
     - +530.5 ps
     - context port to the repetition flag
   * - ``wz_jobq``
     - 54,711
     - 2,664
     - +680.1 ps
     - completion done to the done counter
   * - ``wz_rm``
     - 62,387
     - 1,322
     - +585.2 ps
     - row phase to a row queue
   * - ``wz_out``
     - 60,595
     - 2,016
     - +698.0 ps
     - registers to completion start (port to port)
   * - ``wz_harq``
     - 59,082
     - 1,776
     - +970.2 ps
     - prefill request to the context slot (port to port)
   * - ``wz_enc``
     - 36,570
     - 950
     - +1,092.8 ps
     - context port to the parity span register
   * - ``wz_enc_src``
     - 32,777
     - 1,025
     - +834.0 ps
     - system port response to the transport-block CRC word
   * - ``wz_ingress``
     - 29,732
     - 1,040
     - +840.3 ps
     - register port to the DTX threshold product
   * - ``wz_dlq``
     - 25,652
     - 1,869
     - +606.7 ps
     - write response to the ring done counter
   * - ``wz_seg``
     - 9,791
     - 577
     - +1,086.6 ps
     - request to the B register
   * - ``wz_sys_arb`` (eight requesters)
     - 9,511
     - 4,052
     - +468.6 ps
     - requester request to requester response (port to port)
   * - ``wz_pol_dec``
     - 143,971
     - 595
     - +1,150.9 ps
     - stage-1 LLR pointer to a path metric
   * - ``wz_ucq``
     - 14,291
     - 824
     - +946.1 ps
     - write response to the ring done counter
   * - ``wz_pol_out``
     - 13,489
     - 778
     - +1,248.5 ps
     - done queue read pointer to ``done_o``
   * - ``wz_pol_src``
     - 12,006
     - 886
     - +769.2 ps
     - DTX threshold port to its product with E_r
   * - ``wz_pol_cons``
     - 11,033
     - 120
     - +996.0 ps
     - code length to the puncturing limit register
   * - ``wz_pol_chbuf``
     - 7,775
     - 183
     - +900.5 ps
     - buffer select to the bank write data

The port bits include the data buses: the soft-buffer words and engine load
data of ``wz_dispatch`` (two 3,072-bit engine ports), the engine's load and
readout words, the AXI structs of ``wz_jobq``, ``wz_out``, ``wz_harq``,
``wz_dlq``, ``wz_enc_src``, ``wz_rm`` and ``wz_sys_arb`` (five requester
ports), and the LLR beats of ``wz_ingress`` and ``wz_rr``. Apart from these
buses (LLR beats, soft-buffer words, engine load and readout, the AXI and APB
structs), no consumer of the job context carries more than about 1,000 port
bits. ``wz_jobq`` carries the sum of the context ports of every consumer.

Layout conditions
-----------------

``syn/run_pnr.sh`` runs the stock OpenROAD flow on ASAP7 at 2,604 ps with one
configuration (``syn/config.mk``) and one SDC (``syn/constraints.sdc``) for
every layout. Setup and hold are reported at the slow corner (WC) and the fast
corner (BC). Every port has a maximum delay of 30 % of the period, except the
ports of ``wz_rr_rows``, ``wz_rr_rmw`` and the remaining top of ``wz_rr``
listed under Port delays. Inputs have a minimum delay of 0 and outputs one of
5 %, so hold at a cut between two units is repaired on the receiving side
only. Every input is driven by a ``BUFx2_ASAP7_75t_R`` and every output
drives 3.898 fF, the platform's synthesis load. A unit's reset input
``rst_ni`` is untimed in synthesis and takes the input delays of the data
inputs from the floorplan on (``syn/time_reset.tcl``). The layouts under
Layout results ran with the earlier constraints, which had a 5 % minimum
delay on the inputs too and set no driving cell or load. Core utilization is
40 %, except 30 % for ``wz_ldpc_ctl`` and 20 % for ``wz_pol_chbuf``,
``wz_ldpc_dp``, ``wz_harq_rest`` and ``wz_pol_llr_st``, and lower where the
port bits need a longer die edge (22 % for ``wz_sys_arb``). The hold repair
may insert buffers up to 20 % of a layout's instances, except in
``wz_pol_llr_st``, which takes 100 % (see Hold). Clock-tree synthesis runs
with the flow's options (``-sink_clustering_enable -repair_clock_nets``),
except in ``wz_ldpc_dp``, which adds ``-no_insertion_delay
-distance_between_buffers 30`` so that flops and macros share one tree (see
Hold buffers of the decoder datapath). None of these settings changes a
clock, a port delay or a macro model.

Port delays
~~~~~~~~~~~

The port delays are taken from the clock pins of the unit's own flops, which
stand for the neighbouring flops on the same tree, so the port clock carries
the unit's own insertion delay at each corner. Right after clock-tree
synthesis, before hold repair, ``syn/port_clock.tcl`` moves the inputs to the
earliest sink and the outputs to the latest, the worse side for hold at each,
and records both arrivals (``port_clock.txt`` in the layout's build folder,
shown by ``scripts/pnr_report.py``). Port setup is then optimistic by at most
the unit's own skew. The earliest sink at the fast corner and the latest at
the slow corner were:

.. list-table::
   :header-rows: 1

   * - Layout
     - Earliest sink, BC
     - Latest sink, WC
   * - ``wz_jobq_hmask``
     - 43.9 ps
     - 92.8 ps
   * - ``wz_out_cmpl``
     - 71.7 ps
     - 155.1 ps
   * - ``wz_rr_row``
     - 74.5 ps
     - 158.4 ps
   * - ``wz_rr_rmw``
     - 105.9 ps
     - 205.2 ps

One layout has smaller maximum delays on some ports, a timing exception
listed with its reason in ``syn/port_budgets.txt``. ``wz_rr_rows`` is cut out
of ``wz_rr``, where its allowance, beat and block parameter inputs come
straight from registers or from a decode of the state register, and its word
outputs go straight into the first stage registers of ``wz_rr_rmw``. The row
pick and word gather between them have a whole cycle in ``wz_rr``, but only
40 % of the period between two 30 % budgets. Those ports take 10 % of the
period, which covers a register's clock-to-output or setup time, a gate of
decode and a wire across ``wz_rr``. The start points (behind the start
position multiplier of ``wz_rr``), the counts and the pops keep 30 %, and
the minimum delays are the default ones. ``syn/time_reset.tcl`` applies the
table after the floorplan and ``syn/port_clock.tcl`` again after clock-tree
synthesis, which records each budget in ``port_clock.txt``. The floorplan's
own timing repair still sees the 30 % budgets. Layouts without a line in the
table are constrained as before.

The same table closes the other side of each cut. The outputs of the remaining
top of ``wz_rr`` that drive those row-stream inputs take 90 % output delays,
and the word inputs of ``wz_rr_rmw`` (``in_addr_i``, ``in_llr_i`` and
``in_mask_i``) take 90 % input delays. Every path cut out of ``wz_rr`` is
therefore timed on both sides against budgets that add up to one period. The
word bus runs from the row streams to ``wz_rr_rmw`` through the remaining top
as a bare wire, which that layout times as a feedthrough with the default
budgets on its two ends. ``wz_rr`` itself is not laid out whole, because at
queue depth 32 its three parts add up to about 76,700 cells.

Two earlier forms appear in the layout table. The first was an ideal latency
on a virtual clock, which the flow drops when it propagates the clock. The
second was a fixed 350 ps source latency on the virtual clock.

Budgets of the assembled top
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each layout is timed against neighbours that its port delays stand for, so
the assembled top must meet the budgets below on every path that crosses a
cut between two units and on the reset release. T is the period (2,604 ps),
and clock arrivals are those of the assembled clock tree.

For setup, each layout of a cut assumes that 0.30 T of the path lies on the
far side of the cut, and may itself take up to 0.70 T less the 50 ps setup
uncertainty. The two sides together may therefore take 1.40 T less twice the
uncertainty, where the whole path has one period less the uncertainty, and a
path that crosses the cut closes only when the port slacks of the two
layouts cover the difference. The path meets setup in the top when the
driving layout's slack on its output and the receiving layout's slack on its
input add up to at least 0.40 T less 50 ps (991.6 ps), plus the delay of the
wire and any logic between the two pins, plus the clock offset, the time by which the clock at the driving unit's latest sink
arrives after the clock at the receiving unit's earliest sink. A sufficient
form is the receiving layout's own assumption: the data reach the receiving
pin within 0.30 T (781.2 ps) of the clock edge at the receiving unit's
earliest sink. The row-stream cuts of ``wz_rr`` have budgets that add up to
one period (Port delays), so there the two slacks need only cover the wire,
the logic and that clock offset, less 50 ps.

For hold, the receiving layout has repaired its input paths against data
that change at the clock edge of its earliest sink (minimum input delay 0),
and the driving layout's 5 % minimum output delay asks nothing of the top.
The top must therefore keep the skew from a driving flop's clock to the
receiving unit's earliest sink below that flop's clock-to-output delay plus
its output path delay and the wire, all at the fast corner.

The reset release comes from the synchronizer register in ``wz_top``, whose
one net reaches the ``rst_ni`` input of every unit. Each layout times
``rst_ni`` from the floorplan on with a maximum input delay of 0.30 T and a
minimum of 0, against its earliest sink. The release must therefore reach
every unit's ``rst_ni`` within 0.30 T of the clock edge at that unit's
earliest sink (slow corner), and not before that edge (fast corner). The
unit's own layout covers the hold of its flops from there.

.. list-table::
   :header-rows: 1

   * - Path in the assembled top
     - Setup, slow corner
     - Hold, fast corner
   * - Across a cut, default budgets
     - Output slack plus input slack at least 991.6 ps plus wire, logic and
       clock offset, or arrival at the receiving pin within 781.2 ps of the
       receiving unit's earliest sink
     - Skew from the driving flop to the receiving unit's earliest sink below
       clock-to-output, output path and wire
   * - Across a row-stream cut of ``wz_rr``
     - Output slack plus input slack at least wire, logic and clock offset
       less 50 ps
     - As above
   * - Reset release to each ``rst_ni``
     - Within 781.2 ps of the clock edge at the unit's earliest sink
     - Not before that edge

No run times these budgets. The units are laid out apart and the top is not
assembled, so the wires between units, the assembled clock tree and the
reset net are not extracted anywhere (Results and known issues, Known
issues).

Hold
~~~~

Hold is repaired to 20 ps (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``). The
flow's hold repair has no corner setting and works at the worst corner, the
fast one. With the port delays from the unit's own sinks, routing took 3.2 to
4.1 ps of hold slack from the global-routing estimate (``wz_jobq_hmask``
+48.9 to +44.8 ps, ``wz_out_cmpl`` +41.0 to +37.8 ps, ``wz_rr_row`` +42.5 to
+39.0 ps), which the 20 ps margin covers. On paths into register-file
macros it can take far more. In ``wz_out_rest`` routing took about 25 ps from
the reorder buffer's write paths, so that layout is repaired to 40 ps (a
table in ``syn/run_pnr.sh``).

The repair also stops once it has inserted buffers numbering 20 % of the
layout's instances (RSZ-0060). ``wz_pol_llr_st`` is two RAM wrappers of
register-file macros with their write pins wired to the input ports, and
almost no cells of its own, so at that share its repair stopped with -36.6 ps
left. Its layout passes ``-max_buffer_percent 100`` to the repair, the most
the tool takes, through ``syn/port_clock.tcl``. The cap is a limit of the
tool, not a constraint, so the clock, the port delays and the macro models
are unchanged.
With that share, on 9042e4c the repair after clock-tree synthesis inserted
2,546 buffers for 570 endpoints, 3,244 in all, and the layout routed with no
DRC: 11,387 cells, +77.3 ps hold at the slow corner and +32.7 ps at the fast
corner, in 24 minutes.

Hold buffers of the decoder datapath
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``wz_ldpc_dp_rest``, the earlier cut of the datapath without its check-node
unit at 32 lanes, took 6,900 hold buffers after clock-tree synthesis and 10
more after global routing, against none to a few hundred in the other
layouts. ``make pnr-hold LAYOUT=wz_ldpc_dp_rest`` rebuilds the clock tree on
the placed layout, reports the hold paths before repair (``hold_paths.rpt``)
and counts which worst paths run through the buffers of the repaired tree
(``hold_buffers.rpt``). On the build folder of 51d10b7 it gave:

.. list-table::
   :header-rows: 1

   * - Corner
     - Worst hold before repair
     - Endpoints under 20 ps
     - Under 0 ps
     - Under 0 ps without the macro hold time
     - Buffers on a worst path
   * - WC
     - -53.7 ps
     - 651
     - 647
     - 37
     - 5,631 of 6,900
   * - BC
     - -119.9 ps
     - 1,348
     - 1,196
     - 408
     - 6,350 of 6,900

At the fast corner 3,613 of the buffers sit on paths from the input ports
that stand for the check-node unit's accumulator outputs to the write data of
the nine record RAM tiles, 2,429 on paths from the unit's own flops to RAM
write data, 105 on RAM addresses and enables, and 66 only on paths between
the unit's own flops. No output port needs a buffer. The buffers therefore
repair macro input pins, for three reasons:

* The clock tree reaches the 64 macro clock pins through a net of their own
  with long sink wires (386.5 um on average against 120.8 um for the flops),
  so the macro clocks arrive up to about 140 ps (BC) and 160 ps (WC) after
  the launching flops' clocks. This is the larger part, and it comes from
  the flow's clock-tree synthesis, not from the design.
* The platform's placeholder macro models have a flat 50 ps hold time on
  every input at both corners. Without it, 408 instead of 1,196 endpoints
  would fail before repair at the fast corner.
* The input ports of that build took a minimum delay of 5 % (130.2 ps) from
  the earliest flop sink, which is 150 to 163 ps ahead of the latest macro
  clock. These 588
  endpoints stand for real paths in the whole datapath, where the
  accumulator registers of ``wz_ldpc_cnu`` drive the record RAM directly.

None of the three is a fault of the RTL, and we changed neither the
constraints nor the macro models, because the repair met hold (+20.1 ps
after global routing) and the layout failed on memory in detailed routing,
not on timing.

The late macro clocks come from the way TritonCTS builds its trees. We read
its source and the platform files, and measured on the placement of the whole
datapath at 16 lanes (commit 0e5595d), by running the flow's clock-tree step
again on a copy with other options:

* Every clock pin of a block instance (LEF ``CLASS BLOCK``, which the
  platform's RAM macros are) goes into a macro tree of its own, and the flops
  into a register tree. Only ``-no_insertion_delay`` builds one tree for all
  sinks. The macro Liberty files have no insertion delay
  (``max_clock_tree_path``), so the macros are treated as plain sinks.
* The macro tree clusters up to four macros per leaf buffer. A macro clock pin
  is 25 fF, about 50 times a flop's, so one macro leaf stage took 175 ps at
  the fast corner against about 28 ps for a flop leaf stage. The macro clocks
  arrived between 280 and 417 ps at that corner, the flops between 288 and 340
  ps.
* The latency balancer compares only the average arrivals of the two trees
  (485.4 against 487.5 ps), so it inserted no delay buffers and did not see
  the spread inside the macro tree.

On the flop-to-macro paths that failed hold at the fast corner, the macro
clock arrived 87 ps after the launching flop's clock on average. With the
flow's options (``-sink_clustering_enable -repair_clock_nets``) the repair
inserted 3,167 hold buffers. The options below, each added to those two, were
run on the same placement, with the hold repair of the clock-tree step:

.. list-table::
   :header-rows: 1

   * - Added options
     - Skew on failing flop-to-macro paths, BC
     - Endpoints under 0 ps before repair, BC
     - Hold buffers
   * - none (the flow's step)
     - 87.3 ps
     - 489
     - 3,167
   * - ``-balance_levels``
     - 87.3 ps
     - 489
     - 3,167
   * - ``-macro_clustering_size 2 -macro_clustering_max_diameter 20``
     - 53.3 ps
     - 410
     - 2,113
   * - ``-no_insertion_delay``
     - 31.7 ps
     - 229
     - 924
   * - ``-no_insertion_delay -distance_between_buffers 30``
     - 33.4 ps
     - 169
     - 783

Every option set met hold after repair, and the worst slow-corner setup slack
stayed above +680 ps. ``-macro_clustering_size 1`` crashed OpenROAD. One
tree for all sinks lets the flops that write a macro share branches with it,
which removes most of the skew on those paths, although the latest macro pin
in the layout is then about 179 ps after the earliest flop. These figures are
on placement-estimated parasitics, from one placement, and were not taken
through routing.

The layout of ``wz_ldpc_dp`` therefore runs with the last of these option sets
(``syn/run_pnr.sh``). On 9042e4c its clock-tree step inserted 783 hold
buffers for 398 endpoints, global routing 83 more, and the layout routed with
no DRC: 36,901 cells, 866 hold buffers, +668.0 ps setup and +36.1 ps hold at
the slow corner, +976.0 ps and +11.5 ps at the fast corner. Routing took 8.5
ps of fast-corner hold from the global-routing estimate (+20.0 ps), so the
routed slack is under the 20 ps margin but positive. Detailed routing took 32
minutes on four threads and peaked at 17.7 GB, the layout 48 minutes in all,
with one small layout and a synthesis beside it.

Cell budget
~~~~~~~~~~~

Detailed routing takes about 180 MB per thousand placed cells (``wz_jobq``
held 14.7 GB with 79,327 cells a fifth of the way through its first pass), and
placement adds a quarter to a half to the synthesized count.
``syn/run_pnr.sh`` therefore places no layout of more than 40,000 synthesized
cells, which routes in about 11 GB and leaves room for other work on the 24 GB
machine.

Layouts with RAM macros need more. Detailed routing of ``wz_ldpc_dp`` at 16
lanes, 36,901 cells with 23 macros on a die at 20 % utilization, peaked at
17.7 GB, about 480 MB per thousand cells, and that of the 23 store-bank
macros of ``wz_pol_llr_st`` with 11,387 cells, mostly hold buffers, at 5.6 GB.

At full size ``wz_engine``, ``wz_dispatch``, ``wz_rr``, ``wz_jobq``,
``wz_rm``, ``wz_out``, ``wz_harq`` and ``wz_pol_dec`` are past that budget.
``wz_dispatch`` is laid out whole at 32 lanes (24,298 cells in the flow's
synthesis), because at full size its control alone, without the soft
buffers, has 107,961 cells. ``wz_jobq`` is laid out whole at four job slots
(``syn/wz_jobq_pnr_top.sv``, 32,819 cells in the flow's synthesis). The
others are laid out by sub-unit, ``wz_out`` too, which has 42,177 cells at 32
lanes. ``wz_pol_dec`` (143,971 cells) has
its LLR unit ``wz_pol_llr`` laid out at list size 2, because at list size 8 it
alone has 153,903 cells and at list size 4 still 40,051 without its banks. Its
datapath would need a split by lanes to be laid out at list size 8.

Sub-units
~~~~~~~~~

The sub-units are listed in ``syn/pnr_split.txt``. Each is laid out from its
unit's file list with the same configuration and SDC. A child module is laid
out as its own top with the parameters it has in the unit. The decoder
datapath ``wz_ldpc_dp`` is laid out whole, with its check-node unit inside, at
16 lanes (23,467 cells and 344 port bits in the flow's synthesis, with 23
register-file macros). Cut into the check-node unit and the rest at 32 lanes,
the paths from the unit's accumulators to the record RAM became port paths,
and the rest ran out of memory in detailed routing (see Hold buffers of the
decoder datapath). The engine bench runs at 16 lanes beside its full-size
run, so the laid-out configuration is simulated. The engine's remaining top
(``syn/wz_engine_pnr_top.sv``) runs at 32 lanes. The others run at full
size, apart from three reduced layouts below. The instances of a sub-unit in
its unit share one layout.

The remaining top of a unit is the unit with the listed children cut out.
``syn/cut_children.tcl`` runs in the flow's canonicalize step and turns each
instance of those children into ports of the top, so the children's ports
take the same port delays as the unit's own. A child with children of its own
is laid out like a unit, with those children cut out. Cutting out the table
entries and the row queues turns their outputs into ports, so a remaining
top can end up with many port bits for its cells, a die sized by the pins and
register-to-register paths timed as port-to-port paths against two port
budgets. We therefore lay four such parents out whole at a reduced size
instead, set in the flow's synthesis (``PNR_SYNTH_ONLY=1``):

* ``wz_rr_rows`` whole at half its row queue depth (``QUEUE_DEPTH=32``),
  34,277 cells and 1,788 port bits, in place of ``wz_rr_row`` and
  ``wz_rr_rows_rest`` (8,052 port bits).
* ``wz_rm`` without ``wz_rm_wr`` at 32 lanes (``syn/wz_rm_pnr_top.sv``),
  30,230 cells and 1,520 port bits, in place of ``wz_rm_row`` and the full
  remaining top (4,288 port bits).
* ``wz_out`` without ``wz_out_cmpl`` at 32 lanes and one engine
  (``syn/wz_out_pnr_top.sv``), 38,581 cells and 2,156 port bits, in place of
  ``wz_out_rob``, ``wz_out_wr`` and the full remaining top (5,495 port bits).
  Whole at 32 lanes and one engine it has 40,240 cells, just past the budget.
* ``wz_jobq`` whole at four job slots (``JOB_SLOTS=4``,
  ``syn/wz_jobq_pnr_top.sv``), 32,819 cells and 2,664 port bits, in place of
  ``wz_jobq_regs``, ``wz_jobq_hmask``, ``wz_jobq_entry`` and the remaining
  tops of ``wz_jobq_table`` (15,547 port bits) and ``wz_jobq``. The unit
  takes its slot count from ``wz_cfg_t``, and its bench runs at four slots as
  well as at eight.

``wz_rr`` has no parameter that shrinks its remaining top.

The polar LLR unit ``wz_pol_llr`` at list size 2 has 63,083 cells with its
banks, past the budget, because its two channel banks of 128 by 32 bits sit
exactly at the 4,096-bit limit of the RAM wrapper and stay in flops. Its banks
are therefore laid out on their own, the channel banks as ``wz_pol_llr_ch``
and the store banks at list size 8 (1,024 by 31 bits, register-file macros) as
``wz_pol_llr_st``, and the unit without them as ``wz_pol_llr``.

``PNR_UNITS`` takes a unit, which runs all of its sub-units, or single
sub-units. ``make lint`` elaborates the top of every layout with its
parameters (``scripts/pnr_report.py --elaborate``), so a top that no longer
matches the ports of its unit fails before any layout starts. ``scripts/pnr_report.py`` prints the rows of the sub-units under
their unit, which counts as laid out only when every sub-unit is. A row is
stale, and fails, when one of the following differs between the row's commit
and the commit reported:

* a source file that the layout's top references (found by slang from the top
  and its parameters)
* ``syn/config.mk`` or ``syn/constraints.sdc``
* a flow hook, which is ``syn/run_pnr.sh`` or a Tcl file in ``syn`` that
  ``syn/run_pnr.sh``, ``syn/config.mk`` or another hook names. The option
  tables of ``syn/run_pnr.sh`` (utilization, hold margin, hold-buffer share and
  clock-tree options per layout) are the exception: an entry for another
  layout leaves this one fresh, so the script counts as changed only where its
  text outside those tables, comments and blank lines aside, or this layout's
  own entries differ
* the layout's line of ``syn/pnr_split.txt`` or its lines of
  ``syn/port_budgets.txt``

A row is also stale when the run had local changes under ``rtl`` or ``syn``,
or when its commit is not in the history.

``PNR_RESUME=1`` continues a stopped layout from the last stage result in its
build folder, on the commit it was started on, and notes each resumption in
``resumed.txt``. ``PNR_SYNTH_ONLY=1`` stops each layout after synthesis and the size check, and
``scripts/pnr_report.py --plan`` lists the synthesized size of every sub-unit,
and of every whole unit synthesized in the build folder, against the budget.

Layout results
--------------

Units were run several side by side, each from a worktree of the commit in its
row. The whole ``wz_jobq`` ran beside small unit benches and the small
sub-units only. A row whose commit reads *earlier* was run on a commit that is
not kept in this history, with the port delays from the unit's own sinks and,
where the row gives one, its own hold margin. Rows on 4ce9083 and 369df3e, and
the whole ``wz_jobq``, had the fixed 350 ps source latency. ``wz_dlq`` ran on
82c719b, the commit that brought that latency in. Where the commit reads
*again on*, the layout was run a second time on the later commit, with the
same cells, slacks, DRC count and hold buffers.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Commit
     - Stage reached
     - Cells
     - WC setup / hold
     - BC setup / hold
     - DRC
     - Hold buffers
   * - ``wz_crc``
     - full
     - 646c0f3
     - routed
     - 2,605
     - +1,226.8 / +61.2 ps
     - +1,523.9 / +28.4 ps
     - 0
     - 0
   * - ``wz_seg``
     - full
     - 646c0f3
     - routed
     - 11,697
     - +1,087.1 / +32.7 ps
     - +1,483.6 / +27.1 ps
     - 0
     - 192
   * - ``wz_sys_arb``
     - full
     - d3aad6b
     - routed
     - 9,557
     - +408.3 / +39.6 ps
     - +729.7 / +41.5 ps
     - 0
     - 129
   * - ``wz_jobq``
     - full
     - 57c8c2c
     - detailed route, stopped by hand in its second pass after 1 h 32 min with 18,132 violations, 21.6 GB peak
     - 68,961
     - +463.8 / +24.3 ps after global route
     -
     -
     - 0
   * - ``wz_jobq_regs`` (sub-unit)
     - full
     - 4ce9083
     - routed
     - 5,074
     - +676.7 / +72.3 ps
     - +850.9 / +2.6 ps
     - 0
     - 219
   * - ``wz_out_cmpl`` (sub-unit)
     - full
     - 4ce9083
     - routed, fast-corner hold missed
     - 4,897
     - +424.5 / +71.1 ps
     - +730.4 / -2.4 ps
     - 0
     - 213
   * - ``wz_out_cmpl`` (sub-unit)
     - full
     - *earlier*, hold margin 40 ps
     - routed
     - 3,614
     - +473.1 / +94.2 ps
     - +752.5 / +37.8 ps
     - 0
     - 155
   * - ``wz_rm_row`` (sub-unit, 8 instances)
     - full
     - 4ce9083
     - routed
     - 5,918
     - +551.5 / +73.1 ps
     - +1,022.8 / +3.6 ps
     - 0
     - 313
   * - ``wz_jobq_hmask`` (sub-unit)
     - full
     - 4ce9083
     - clock-tree hold repair stopped at the buffer limit, -52.3 ps left on its outputs
     - 618 after placement
     - +803.5 / +35.4 ps after placement
     -
     -
     - 132
   * - ``wz_jobq_hmask`` (sub-unit)
     - full
     - *earlier*, hold margin 40 ps
     - routed
     - 642
     - +804.7 / +106.3 ps
     - +905.8 / +44.8 ps
     - 0
     - 8
   * - ``wz_rr_row`` (sub-unit, 8 instances)
     - full
     - 4ce9083
     - clock-tree hold repair stopped at the buffer limit, -19.4 ps left on its outputs
     -
     -
     -
     -
     - 1,099
   * - ``wz_rr_row`` (sub-unit, 8 instances)
     - full
     - *earlier*, hold margin 40 ps
     - routed
     - 5,484
     - +508.0 / +93.9 ps
     - +1,194.7 / +39.0 ps
     - 0
     - 8
   * - ``wz_rr_rmw`` (sub-unit)
     - full
     - *earlier*, hold margin 40 ps
     - clock-tree hold repair to 40 ps stopped at the buffer limit, hold met (+39.6 ps)
     - 8,169 after placement
     - +1,097.6 / +24.8 ps after placement
     -
     -
     - 1,672
   * - ``wz_rr_rmw`` (sub-unit)
     - full
     - *earlier*, hold margin 20 ps
     - detailed route, stopped by hand for time at the start of its third pass with 122 violations
     - 8,382
     - +1,074.5 / +20.6 ps after global route, worst of both corners
     -
     -
     - 24
   * - ``wz_rr_rmw`` (sub-unit)
     - full
     - 1d15a28
     - routed
     - 8,382
     - +1,104.9 / +51.2 ps
     - +1,463.1 / +18.7 ps
     - 0
     - 24
   * - ``wz_rr_rows_rest`` (sub-unit)
     - full
     - 1d15a28
     - global placement, stopped by hand for time after 17 minutes
     - 16,916 after synthesis
     - -227.8 ps setup at floorplan, before placement, worst of both corners
     -
     -
     -
   * - ``wz_ldpc_ctl`` (sub-unit)
     - full, RO_DEPTH 24
     - 369df3e, fixed 350 ps port latency
     - detailed route, stopped unfinished in its third pass (5,318 violations after the second)
     - 39,725
     - +48.6 / +19.8 ps after global route, worst of both corners
     -
     -
     - 133
   * - ``wz_ldpc_ctl`` (sub-unit)
     - full, RO_DEPTH 24
     - 483f98e, 30 % utilization
     - routed
     - 39,029
     - +119.5 / +61.0 ps
     - +1,408.4 / +23.1 ps
     - 0
     - 4
   * - ``wz_ingress``
     - full
     - cff727b
     - routed
     - 32,973
     - +552.1 / +69.3 ps
     - +1,200.3 / +26.3 ps
     - 0
     - 0
   * - ``wz_harq_pf`` (sub-unit)
     - full
     - cff727b, again on 716e57f
     - routed
     - 19,954
     - +772.3 / +69.7 ps
     - +947.3 / +26.2 ps
     - 0
     - 0
   * - ``wz_ldpc_cnu`` (sub-unit)
     - 32 lanes
     - cff727b, again on 716e57f
     - routed
     - 25,138
     - +330.3 / +56.6 ps
     - +1,081.4 / +22.9 ps
     - 0
     - 1
   * - ``wz_ldpc_dp_rest`` (sub-unit, remaining top of ``wz_ldpc_dp``)
     - 32 lanes
     - cff727b
     - macro placement failed at 40 % (MPL-0040, the 32 bank macros with
       their halos took 24,691 of 29,991 um2)
     - 28,228 after floorplan
     -
     -
     -
     -
   * - ``wz_ldpc_dp_rest`` (sub-unit, remaining top of ``wz_ldpc_dp``)
     - 32 lanes
     - 8a09baa, 20 % utilization
     - detailed route, killed by the kernel for memory at 17.3 GB a third of
       the way through its first pass (1,948 violations)
     - 50,204 after global route
     - +522.8 / +20.1 ps after global route, worst of both corners
     -
     -
     - 6,910
   * - ``wz_pol_cons``
     - full
     - cff727b
     - routed
     - 33,988
     - +725.1 / +57.5 ps
     - +1,267.4 / +23.2 ps
     - 0
     - 0
   * - ``wz_crc``
     - full
     - 9ff14ad, again on 19509d7
     - routed
     - 2,603
     - +1,157.3 / +74.7 ps
     - +1,488.6 / +28.2 ps
     - 0
     - 0
   * - ``wz_seg``
     - full
     - 9ff14ad, again on 19509d7
     - routed
     - 11,499
     - +945.8 / +72.8 ps
     - +1,403.5 / +27.0 ps
     - 0
     - 0
   * - ``wz_ldpc_ctl`` (sub-unit)
     - full, RO_DEPTH 24
     - 9ff14ad, 30 % utilization
     - routed
     - 39,082
     - +214.1 / +65.3 ps
     - +1,420.6 / +24.3 ps
     - 0
     - 6
   * - ``wz_sys_arb``
     - full
     - 9ff14ad, 22 % utilization from its port bits, again on 716e57f
     - routed
     - 12,800
     - +296.5 / +94.0 ps
     - +690.7 / +36.7 ps
     - 0
     - 0
   * - ``wz_engine_rest`` (sub-unit, remaining top of ``wz_engine``)
     - 32 lanes
     - 9ff14ad, again on 19509d7
     - routed
     - 11,788
     - +871.6 / +54.7 ps
     - +964.0 / +20.0 ps
     - 0
     - 1
   * - ``wz_harq_rest`` (sub-unit, remaining top of ``wz_harq``)
     - full
     - 9ff14ad
     - global route failed (GRT-0183, heap underflow in the 3D maze
       routing of the port net ``pf_req_i[10]``)
     - 9,173 after clock-tree synthesis
     - +476.0 / +43.4 ps after clock-tree synthesis, worst of both corners
     -
     -
     - 0
   * - ``wz_out_cmpl`` (sub-unit)
     - full
     - 9ff14ad, again on 19509d7
     - routed
     - 3,459
     - +472.1 / +71.2 ps
     - +752.3 / +26.8 ps
     - 0
     - 0
   * - ``wz_jobq_regs`` (sub-unit)
     - full
     - 9ff14ad
     - routed
     - 3,127
     - +609.8 / +73.7 ps
     - +821.4 / +27.8 ps
     - 0
     - 0
   * - ``wz_jobq_hmask`` (sub-unit)
     - full
     - 9ff14ad
     - routed
     - 634
     - +806.7 / +85.2 ps
     - +906.5 / +34.1 ps
     - 0
     - 0
   * - ``wz_pol_src``
     - full
     - 9ff14ad, again on 716e57f
     - routed
     - 13,649
     - +707.2 / +73.9 ps
     - +1,290.1 / +22.4 ps
     - 0
     - 10
   * - ``wz_rr_rmw`` (sub-unit)
     - full
     - 9ff14ad, again on 19509d7
     - routed
     - 8,382
     - +1,104.9 / +51.2 ps
     - +1,463.1 / +18.7 ps
     - 0
     - 24
   * - ``wz_pol_ctl`` (sub-unit)
     - full
     - 9ff14ad, again on 19509d7
     - routed
     - 6,148
     - +732.3 / +55.0 ps
     - +877.8 / +18.6 ps
     - 0
     - 8
   * - ``wz_ucq``
     - full
     - 9ff14ad, again on 716e57f
     - routed
     - 16,919
     - +870.8 / +66.6 ps
     - +1,317.9 / +22.0 ps
     - 0
     - 0
   * - ``wz_pol_out``
     - full
     - 9ff14ad, again on 716e57f
     - routed
     - 14,893
     - +844.2 / +69.6 ps
     - +1,315.7 / +25.8 ps
     - 0
     - 0
   * - ``wz_pol_psum`` (sub-unit)
     - full
     - 9ff14ad
     - routed
     - 34,596
     - +788.0 / +51.7 ps
     - +1,296.1 / +19.9 ps
     - 0
     - 3
   * - ``wz_jobq_entry`` (sub-unit, 8 instances)
     - full
     - ca1b9af
     - routed
     - 6,376
     - +1,066.3 / +60.1 ps
     - +1,451.1 / +21.6 ps
     - 0
     - 0
   * - ``wz_pol_chbuf``
     - full
     - ca1b9af, 20 % utilization, again on 716e57f
     - routed
     - 16,877
     - +227.1 / +91.8 ps
     - +987.0 / +37.5 ps
     - 0
     - 691
   * - ``wz_pol_sel`` (sub-unit)
     - full
     - ca1b9af, again on 19509d7
     - routed
     - 9,955
     - +1,278.9 / +87.2 ps
     - +1,520.3 / +39.6 ps
     - 0
     - 0
   * - ``wz_pol_trace`` (sub-unit)
     - full
     - ca1b9af, again on 716e57f
     - routed
     - 10,651
     - +375.6 / +78.9 ps
     - +931.9 / +18.2 ps
     - 0
     - 427
   * - ``wz_pol_path`` (sub-unit)
     - full
     - ca1b9af, again on 19509d7
     - routed
     - 6,849
     - +268.4 / +57.2 ps
     - +665.8 / +20.5 ps
     - 0
     - 2
   * - ``wz_harq_wb`` (sub-unit)
     - full
     - ca1b9af
     - routed
     - 37,703
     - +877.7 / +54.0 ps
     - +1,336.4 / +18.1 ps
     - 0
     - 3
   * - ``wz_harq_rest`` (sub-unit, remaining top of ``wz_harq``)
     - full
     - ca1b9af, 20 % utilization, again on 19509d7
     - routed
     - 9,264
     - +435.3 / +80.9 ps
     - +698.2 / +41.5 ps
     - 0
     - 0
   * - ``wz_rr_rest`` (sub-unit, remaining top of ``wz_rr``)
     - full
     - a3609f6 (earlier 69a2d58, same figures)
     - routed
     - 36,866
     - +142.9 / +79.3 ps
     - +876.2 / +32.3 ps
     - 0
     - 0
   * - ``wz_ucq``
     - full
     - 1d15a28
     - routed
     - 18,840
     - +977.4 / +64.4 ps
     - +1,401.9 / +24.6 ps
     - 0
     - 0
   * - ``wz_pol_out``
     - full
     - 1d15a28
     - routed
     - 14,803
     - +804.0 / +70.4 ps
     - +1,278.1 / +26.4 ps
     - 0
     - 0
   * - ``wz_pol_src``
     - full
     - *earlier*
     - detailed route, first pass, stopped unfinished
     - 13,649
     - +670.3 / +31.8 ps after global route, worst of both corners
     -
     -
     - 10
   * - ``wz_pol_src``
     - full
     - 2cb4036
     - routed
     - 13,649
     - +707.2 / +73.9 ps
     - +1,290.1 / +22.4 ps
     - 0
     - 10
   * - ``wz_pol_chbuf``
     - full
     - *earlier*
     - macro placement failed (MPL-0065, the movable cells do not fit in the macro placement area)
     - 10,586 after floorplan
     -
     -
     -
     -
   * - ``wz_pol_chbuf``
     - full
     - 2cb4036, 20 % utilization
     - routed
     - 16,877
     - +227.1 / +91.8 ps
     - +987.0 / +37.5 ps
     - 0
     - 691
   * - ``wz_dlq``
     - full
     - 82c719b
     - detailed route, first pass, stopped unfinished
     - 36,939
     - +366.7 / +19.4 ps after global route
     -
     -
     - 645
   * - ``wz_enc_src``
     - full
     - d3aad6b
     - global route; detailed route killed for memory at 11.0 GB after an hour, with violations left
     - 39,457
     - +511.3 / +20.9 ps after global route
     -
     -
     - 5 after global route
   * - ``wz_enc_src``
     - full
     - a3609f6
     - routed
     - 37,352
     - +446.8 / +65.6 ps
     - +990.1 / +14.9 ps
     - 0
     - 59
   * - ``wz_enc``
     - full
     - a3609f6
     - routed
     - 40,855
     - +879.8 / +52.6 ps
     - +1,325.7 / +16.7 ps
     - 0
     - 8
   * - ``wz_rr_rows``
     - queue depth 32
     - a3609f6
     - detailed route, stopped by hand at the start of its second pass (5,622
       violations after the first), because setup had failed at global
       routing
     - 38,046
     - -390.7 / +27.6 ps after global route
     -
     -
     - 0
   * - ``wz_rr_rows``
     - queue depth 32, port budgets
     - 19509d7
     - routed
     - 36,100
     - +114.1 / +75.3 ps
     - +939.2 / +27.1 ps
     - 0
     - 0

   * - ``wz_ldpc_dp_rest`` (sub-unit, remaining top of ``wz_ldpc_dp``)
     - 32 lanes
     - 51d10b7, 20 % utilization, six threads
     - detailed route, killed by the kernel for memory at 23.2 GB peak early
       in its second pass (9,977 violations after the first); resumed from
       global routing on two threads and stopped by hand at 15.1 GB a fifth
       of the way through the first pass
     - 50,204 after global route
     - +522.8 / +20.1 ps after global route, worst of both corners
     -
     -
     - 6,910
   * - ``wz_pol_llr`` (sub-unit of ``wz_pol_dec``, without its banks)
     - list size 2
     - a3609f6
     - routed
     - 17,442
     - +110.5 / +90.4 ps
     - +598.8 / +37.2 ps
     - 0
     - 0
   * - ``wz_pol_dec_rest`` (sub-unit, remaining top of ``wz_pol_dec``)
     - full
     - a3609f6
     - routed
     - 13,840
     - +517.8 / +50.7 ps
     - +785.4 / +15.9 ps
     - 0
     - 1
   * - ``wz_pol_llr_ch`` (sub-unit, 2 instances)
     - WIDTH 128, DEPTH 32
     - 584b6f3
     - routed
     - 22,898
     - +711.0 / +93.9 ps
     - +1,243.4 / +41.5 ps
     - 0
     - 0
   * - ``wz_pol_llr_st`` (sub-unit, 2 instances)
     - WIDTH 1,024, DEPTH 31
     - 584b6f3
     - macro placement failed at 40 % (MPL-0065)
     - 25 after synthesis (23 macros)
     -
     -
     -
     -
   * - ``wz_pol_llr_st`` (sub-unit, 2 instances)
     - WIDTH 1,024, DEPTH 31
     - 584b6f3, 20 % utilization
     - clock-tree step stopped in hold repair (RSZ-0060, buffer limit), hold
       -36.6 ps at the stop
     - 7,940 after placement
     - +1,259.7 / +88.2 ps after placement, worst of both corners
     -
     -
     - 1,595 at the stop
   * - ``wz_rm_wr`` (sub-unit)
     - full
     - 584b6f3
     - routed
     - 29,114
     - +469.6 / +73.0 ps
     - +821.3 / +27.7 ps
     - 0
     - 0
   * - ``wz_jobq``
     - four job slots
     - e430129
     - routed
     - 37,150
     - +571.5 / +70.7 ps
     - +1,224.5 / +23.9 ps
     - 0
     - 0
   * - ``wz_dlq``
     - full
     - 584b6f3
     - routed
     - 31,659
     - +457.5 / +71.3 ps
     - +1,194.8 / +27.1 ps
     - 0
     - 0
   * - ``wz_rm_rest`` (sub-unit, remaining top of ``wz_rm``)
     - 32 lanes
     - 584b6f3
     - routed
     - 32,508
     - +44.1 / +57.3 ps
     - +1,012.8 / +20.2 ps
     - 0
     - 15
   * - ``wz_dispatch``
     - 32 lanes
     - 584b6f3, resumed from global routing
     - routed
     - 34,371
     - +385.3 / +57.3 ps
     - +726.7 / +20.7 ps
     - 0
     - 6
   * - ``wz_out_rest`` (sub-unit, remaining top of ``wz_out``)
     - 32 lanes, one engine
     - 584b6f3
     - routed, fast-corner hold negative
     - 40,669
     - +341.0 / +34.8 ps
     - +705.5 / -4.5 ps
     - 0
     - 56
   * - ``wz_out_rest`` (sub-unit, remaining top of ``wz_out``)
     - 32 lanes, one engine
     - 3054acd, 40 ps hold margin
     - routed
     - 40,906
     - +342.0 / +84.9 ps
     - +706.5 / +14.9 ps
     - 0
     - 293

Notes on the rows:

* ``wz_crc``, ``wz_seg``, ``wz_sys_arb`` and ``wz_enc_src`` ran with the
  first form of the port latency. The ``wz_sys_arb`` run predates the gating
  of its response READY in reset, and the ``wz_enc_src`` run the stop of
  payload reads after an error beat.
* The whole ``wz_jobq`` was laid out a second time on the context-port RTL
  (57c8c2c) and stopped by hand to free the machine for the gate-level run
  and CI. With two attempts on this RTL both stopped in detailed routing, it
  is recorded as a miss at those figures. With the first form of the port
  latency it had needed 8,599 hold buffers.
* ``wz_out_cmpl`` missed fast-corner hold on 4ce9083 because the fixed 350 ps
  stood against a tree of about 65 ps at that corner, so the outputs were held
  back by up to about 130 ps with chains of hold buffers, and the routed
  parasitics took 18 to 23 ps of fast-corner hold slack from the
  global-routing estimate on the three sub-units repaired to 20 ps there.
* ``wz_jobq_hmask``, ``wz_out_cmpl`` and ``wz_rr_row`` routed clean in the
  *earlier* rows at a hold margin of 40 ps and have not been rerun at 20 ps.
* ``wz_rr_rmw`` at 40 ps stopped at the hold repair's buffer limit after
  1,672 buffers on 1,147 paths between its own flops whose hold was already
  met (worst +14.6 ps before repair, +39.6 ps at the stop). At 20 ps, given
  on the command line (``PNR_FLOW_ARGS="HOLD_SLACK_MARGIN=20"``), it passed
  both hold repairs with 24 buffers and was stopped by hand in detailed
  routing for time. Run again on 1d15a28 with the same settings, it routed
  clean in 16 minutes, with BC hold +18.7 ps, under the 20 ps margin but
  positive.
* ``wz_jobq_regs`` and ``wz_rm_row`` routed clean on 4ce9083 with the fixed
  350 ps port latency and have not been rerun.
* ``wz_rr_rows_rest`` was stopped by hand in global placement for time. Its
  die is sized by its 8,052 port bits.
* ``wz_rr_rest`` routed at its first attempt in 103 minutes, alone on the
  machine apart from unit benches, top-level runs and single-thread
  synthesis. Run again on a3609f6, whose RTL is the tree's, it routed clean
  in 47 minutes on four threads beside ``wz_dispatch`` and then
  ``wz_out_rest``, with the same cells and slacks as on 69a2d58.
* ``wz_ldpc_ctl`` was first run with the fixed 350 ps port latency at 40 %
  utilization. The second run, with the port delays from its own sinks at
  30 %, routed clean. The decoder control then changed in one term of its
  result's ABORTED flag, and the third run, on 9ff14ad at 30 %, routed clean
  in 171 minutes on four threads beside a second layout and two syntheses.
* ``wz_ldpc_dp_rest`` failed macro placement at 40 %. At 20 % its 32 bank
  macros fit, and it passed global routing with 6,910 hold buffers, which
  were not traced to their paths. Its detailed
  routing was stopped by hand once and resumed from the global-routing result
  (``PNR_RESUME=1``), and the kernel then killed it for memory at 17.3 GB, a
  third of the way through the first pass, beside a second layout in detailed
  routing (6 GB) and two syntheses. With two attempts it is recorded as a
  miss. At 20 % the die is large for its cells, so the router holds far more
  than the 180 MB per thousand cells of the other layouts, and it would need
  the machine to itself.
* ``wz_rr_rmw`` on 9ff14ad was stopped by hand in detailed routing and
  resumed from its global-routing result (``PNR_RESUME=1``). The resumed part
  took 18 minutes. Its fast-corner hold slack, +18.7 ps, and that of
  ``wz_pol_ctl``, +18.6 ps, and of ``wz_pol_psum``, +19.9 ps, are positive
  but under the 20 ps margin of the hold repair, as on 1d15a28, and so are
  those of ``wz_pol_trace``, +18.2 ps, and ``wz_harq_wb``, +18.1 ps, on
  ca1b9af.
  ``wz_pol_psum`` has 34,596 cells and took 97 minutes beside a second layout.
* ``wz_harq_rest`` stopped at its first attempt in global routing, seven
  minutes after its start, on an internal error of the global router
  (GRT-0183) on one of the ports that stand for ``wz_harq_pf``. The cause was
  not investigated.
* ``wz_ucq`` routed at its first attempt in 38 minutes, and ``wz_pol_out`` in
  32 minutes. On 9ff14ad they took 46 and 31 minutes beside a second layout.
* The layouts on ca1b9af ran on three threads each, two side by side on an
  eight-core machine, beside the CI run on two other cores.
  ``wz_jobq_entry`` routed in 11 minutes, ``wz_pol_path`` in 9,
  ``wz_harq_rest`` in 13, ``wz_pol_trace`` in 16, ``wz_pol_sel`` in 21,
  ``wz_pol_chbuf`` in 28 and ``wz_harq_wb`` (37,703 cells) in 48.
* ``wz_harq_rest`` routed clean at its second attempt, at 20 % utilization,
  which ``syn/run_pnr.sh`` now sets for it; the first, at 24 %, had stopped in
  global routing (above).
* The first ``wz_pol_src`` run was stopped unfinished in detailed routing.
  The first ``wz_pol_chbuf`` run failed macro placement, because at 40 % its
  die left no room for its cells beside the RAM macros. It routed at 20 %.
* The third ``wz_ldpc_dp_rest`` run, on 51d10b7 at 20 %, was started first
  in the session with six threads, beside unit benches and, for part of the
  time, a whole-design elaboration of about 1.6 GB. It reached detailed
  routing 21 minutes after its start, held 10.5 GB a tenth of the way
  through the first pass and 21.6 GB at its end (9,977 violations, mostly
  M2 end-of-line keep-out, spacing and shorts), and the kernel killed it
  early in the second pass at 23.2 GB. Resumed from its global-routing
  result on two threads with ``MALLOC_ARENA_MAX=2``, it held 9.9 GB a tenth
  and 15.1 GB a fifth of the way through the first pass, the same as on six
  threads, so the thread count is not what fills the memory. It was stopped
  by hand there and is a miss after three attempts. Its global route uses
  8.6 % of the routing resources with no overflow, so the memory does not
  come from congestion. The cause was not found.
* ``wz_pol_llr_st``, two banks of 1,024-bit words built from 23
  ``fakeregfile_32x46`` macros, failed macro placement at 40 % (MPL-0065)
  and, at 20 %, stopped in the hold repair after clock-tree synthesis when the
  repair reached its buffer limit (RSZ-0060) with -36.6 ps left. Its input
  ports drive the macros' write pins directly, so each hold path is a port
  minimum delay against a macro's 50 ps hold time and the macro clock's
  insertion delay (see Hold buffers of the decoder datapath). It is a miss
  after two attempts. ``wz_pol_llr_ch``, the same wrapper at 128 bits,
  routed clean.
* ``wz_pol_llr_ch`` took 32 minutes and ``wz_rm_wr`` 40, side by side on
  three threads each. ``wz_jobq`` at four slots took 48 minutes on four
  threads beside ``wz_rm_wr`` and, for part of the time, ``wz_rm_rest``,
  which was stopped in detailed routing to keep the memory for ``wz_jobq``.
  Run again after it, ``wz_rm_rest`` routed in 43 minutes beside ``wz_dlq``
  (38 minutes), on four threads each. Its slow-corner setup slack, +44.1 ps,
  is the smallest of the routed layouts, and its fast-corner hold, +20.2 ps,
  is just over the repair margin.
* ``wz_out_rest`` routed without DRC in 49 minutes on four threads, but with
  -4.5 ps hold at the fast corner after routing, so it does not pass. Read
  from its routed result with the SPEF at the fast corner, the failing paths
  run from the reorder buffer's write address and data flops to its
  register-file macros: the flop's clock arrives at 152.2 ps and the macro's
  write clock at 157.3 ps, against 51.6 ps clock-to-output, 9.0 ps of wire,
  10 ps uncertainty and the macro model's 50 ps hold time. The repair after
  global routing had met the 20 ps margin on those paths, so routing took
  about 24.5 ps from them, mostly on the slower routed clock net to the
  macros. ``syn/run_pnr.sh`` therefore gives this layout a 40 ps margin.
  At its second attempt, on 3054acd with that margin, it routed clean in 43
  minutes on four threads beside ``wz_rr_rest`` and the gate-level run, with
  293 hold buffers. Routing again took about 25 ps from the repaired fast-corner
  hold, which ended at +14.9 ps.
* ``wz_enc_src`` routed clean on a3609f6 in 46 minutes on four threads beside
  ``wz_rr_rows`` and a CI run pinned to two cores. Its detailed routing
  peaked at about 11.3 GB. The fast-corner hold, +14.9 ps, is under the 20 ps
  repair margin but positive.
* ``wz_enc`` routed clean in 78 minutes on four threads beside
  ``wz_rr_rows`` and then the two polar layouts. Its detailed routing took 62
  minutes and peaked at 14.5 GB, the most of the layouts that routed, and
  needed four passes to fall under 200 violations (18,972, 4,820 and 4,086
  after the first three), although global routing used 21 % of the
  resources with no overflow.
* ``wz_pol_llr`` at list size 2 routed clean in 21 minutes on four threads
  beside ``wz_enc``, with no hold buffers. ``wz_pol_dec_rest`` (3,492 port
  bits in the flow's synthesis) routed clean after it in 28 minutes, also
  beside ``wz_enc``.
* ``wz_rr_rows`` at queue depth 32 left global routing with -390.7 ps setup
  at the slow corner, which the repair there could not fix (553 endpoints,
  -419.0 ps before it). The worst path runs from the allowance input
  (``allow_i``) through the row pick and the word gather to the word output
  (``word_llr_o``), port to port, with 1,402 ps of logic between the two port
  budgets of 781.2 ps each. In ``wz_rr`` that path runs from the allowance
  register to the first stage register of ``wz_rr_rmw``, a whole cycle, and
  the synthesis of ``wz_rr`` at full size leaves no path under +530.5 ps. A
  layout of the row streams alone therefore cannot meet it under the shared
  SDC. ``wz_rr`` cannot be laid out whole at a reduced size either. Its
  queue depth is a local parameter, it has no lane count to reduce, and even
  at queue depth 32 its three parts add up to about 76,700 cells in the flow's
  synthesis (34,277, 7,092 and 35,303). The first attempt was
  stopped by hand in detailed routing to free the machine for the polar
  layouts.
* ``wz_rr_rows`` at its second attempt, on 19509d7, had 10 % port budgets on
  the ports that face registers of ``wz_rr`` directly (Port delays), a timing
  exception, and routed clean in 31 minutes on six threads beside the
  synthesis of ``wz_top`` and a layout of ``wz_crc``, with no hold buffers.
  The RTL is that of the first attempt. Applied to the first attempt's
  global-routing result before its repair, the budgets alone turned -390.7 ps
  into +197.7 ps. Budgets on the allowance and word ports only left -309.4 ps,
  from the flush input through the row pick into the row position registers,
  so every input that comes straight from a register or a state decode of
  ``wz_rr`` takes one. With ``wz_rr_rmw`` and ``wz_rr_rest`` this completes
  ``wz_rr`` by sub-unit.
* ``wz_dispatch`` at 32 lanes had been stopped by hand half way through the
  first pass of detailed routing (10.3 GB, 5,462 violations) to keep the
  memory for ``wz_out_rest``. Resumed from its global-routing result
  (``PNR_RESUME=1``) on four threads beside ``wz_rr_rest``, it routed clean;
  the resumed part took 32 minutes and peaked at 11.3 GB.

Sub-unit sizes
--------------

The sub-units below were synthesized for layout with the flow's synthesis
step (``PNR_SYNTH_ONLY=1``, one or two at a time, on the RTL of commit
57c8c2c). The rows of ``wz_ldpc_cnu``, ``wz_ldpc_dp_rest``,
``wz_rr_rows_rest``, ``wz_rr_rest``, ``wz_jobq_entry``,
``wz_jobq_table_rest`` and ``wz_jobq_rest`` come from the split RTL,
synthesized one at a time on commit 483f98e. Cells and port bits are those of
the flow's synthesis report.

.. list-table::
   :header-rows: 1

   * - Unit
     - Sub-unit
     - Size
     - Instances
     - Cells
     - Port bits
     - Budget
   * - ``wz_engine``
     - ``wz_ldpc_ctl``
     - full
     - 1
     - 36,612
     - 772
     - fits
   * -
     - ``wz_ldpc_cnu``
     - 32 lanes
     - 1
     - 23,317
     - 1,559
     - fits
   * -
     - ``wz_ldpc_dp`` without ``wz_ldpc_cnu`` (``wz_ldpc_dp_rest``)
     - 32 lanes
     - 1
     - 25,624
     - 2,077
     - fits
   * -
     - ``wz_crc``
     - full
     - 1
     - 2,252
     - 159
     - fits
   * -
     - remaining top (``wz_engine_rest``)
     - 32 lanes
     - 1
     - 10,882
     - 2,675
     - fits
   * - ``wz_rr``
     - ``wz_rr_row``
     - full
     - 8
     - 4,479
     - 784
     - fits
   * -
     - ``wz_rr_rows`` without its rows (``wz_rr_rows_rest``)
     - full
     - 1
     - 16,914
     - 8,052
     - fits
   * -
     - ``wz_rr_rmw``
     - full
     - 1
     - 7,092
     - 839
     - fits
   * -
     - remaining top (``wz_rr_rest``)
     - full
     - 1
     - 35,303
     - 4,069
     - fits
   * - ``wz_harq``
     - ``wz_harq_pf``
     - full
     - 1
     - 17,723
     - 943
     - fits
   * -
     - ``wz_harq_wb``
     - full
     - 1
     - 33,925
     - 1,127
     - fits
   * -
     - remaining top (``wz_harq_rest``)
     - full
     - 1
     - 8,629
     - 3,842
     - fits
   * - ``wz_rm``
     - ``wz_rm_row``
     - full
     - 8
     - 3,714
     - 304
     - fits
   * -
     - ``wz_rm_wr``
     - full
     - 1
     - 28,481
     - 552
     - fits
   * -
     - remaining top (``wz_rm_rest``)
     - full
     - 1
     - 14,604
     - 4,288
     - fits
   * - ``wz_jobq``
     - ``wz_jobq_regs``
     - full
     - 1
     - 2,081
     - 347
     - fits
   * -
     - ``wz_jobq_hmask``
     - full
     - 1
     - 440
     - 126
     - fits
   * -
     - ``wz_jobq_entry``
     - full
     - 8
     - 4,259
     - 1,622
     - fits
   * -
     - ``wz_jobq_table`` without its entries (``wz_jobq_table_rest``)
     - full
     - 1
     - 34,165
     - 15,547
     - fits
   * -
     - remaining top (``wz_jobq_rest``)
     - full
     - 1
     - 7,362
     - 5,718
     - fits
   * - ``wz_out``
     - ``wz_out_rob``
     - full
     - 1
     - 10,812
     - 1,652
     - fits
   * -
     - ``wz_out_wr``
     - full
     - 1
     - 25,932
     - 1,166
     - fits
   * -
     - ``wz_out_cmpl``
     - full
     - 1
     - 2,592
     - 667
     - fits
   * -
     - remaining top (``wz_out_rest``)
     - full
     - 1
     - 28,738
     - 5,495
     - fits

The engine's ``wz_crc`` is the same layout as the unit ``wz_crc``. Three
sub-units were past the budget before the RTL was split further (on commit
369df3e): ``wz_ldpc_dp`` at 32 lanes with 47,226 cells, the remaining top of
``wz_rr`` with 51,528 and that of ``wz_jobq`` with 60,483. The check-node unit
of the datapath is now ``wz_ldpc_cnu``, the row streams and word selection of
rate recovery are ``wz_rr_rows``, and the job table is ``wz_jobq_table`` with
one ``wz_jobq_entry`` per slot.

Layout status
-------------

A release is named when ``make pnr-release RELEASE_COMMIT=<commit>`` passes.
It takes every layout of the default units from its build folder, or else
from its newest line in ``syn/layout_record.tsv``, and passes it only when it
routed with no DRC, no unrouted net and no negative slack at either corner,
and is not stale against that commit by the rule given under Sub-units.
``scripts/pnr_report.py`` writes a record line for every layout whose flow
has ended when it reads its build folder, and nothing is written into the
record by hand.

The record starts on 9042e4c, whose RTL is the tree's. The runs before it
(Layout results) had routed every layout of the earlier cuts except the two
misses below, but their build folders are gone, so none of them counts for
this tree, and each layout was laid out again. On 9042e4c all 36 layouts of
the default units routed clean and are recorded, each at its first complete
run, and ``make pnr-release`` passes on 0dddcaa, which names release 1.0:

.. list-table::
   :header-rows: 1

   * - Layout
     - Cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Hold buffers
   * - ``wz_ldpc_dp``
     - 36,901
     - +668.0 ps
     - +36.1 ps
     - +976.0 ps
     - +11.5 ps
     - 0
     - 866
   * - ``wz_crc``
     - 2,603
     - +1,157.3 ps
     - +74.7 ps
     - +1,488.6 ps
     - +28.2 ps
     - 0
     - 0
   * - ``wz_rr_rmw``
     - 8,377
     - +165.7 ps
     - +52.9 ps
     - +189.5 ps
     - +18.5 ps
     - 0
     - 24
   * - ``wz_pol_llr_st``
     - 11,387
     - +1,102.0 ps
     - +77.3 ps
     - +1,427.7 ps
     - +32.7 ps
     - 0
     - 3,244
   * - ``wz_engine_rest``
     - 11,788
     - +871.6 ps
     - +54.7 ps
     - +964.0 ps
     - +20.0 ps
     - 0
     - 1
   * - ``wz_rr_rest``
     - 36,878
     - +26.6 ps
     - +86.0 ps
     - +133.8 ps
     - +32.3 ps
     - 0
     - 0
   * - ``wz_harq_rest``
     - 9,264
     - +435.3 ps
     - +80.9 ps
     - +698.2 ps
     - +41.5 ps
     - 0
     - 0
   * - ``wz_pol_llr``
     - 17,442
     - +110.5 ps
     - +90.4 ps
     - +598.8 ps
     - +37.2 ps
     - 0
     - 0
   * - ``wz_ingress``
     - 32,973
     - +552.1 ps
     - +69.3 ps
     - +1,200.3 ps
     - +26.3 ps
     - 0
     - 0
   * - ``wz_pol_llr_ch``
     - 22,898
     - +711.0 ps
     - +93.9 ps
     - +1,243.4 ps
     - +41.5 ps
     - 0
     - 0
   * - ``wz_pol_cons``
     - 33,988
     - +725.1 ps
     - +57.5 ps
     - +1,267.4 ps
     - +23.2 ps
     - 0
     - 0
   * - ``wz_pol_sel``
     - 9,955
     - +1,278.9 ps
     - +87.2 ps
     - +1,520.3 ps
     - +39.6 ps
     - 0
     - 0
   * - ``wz_ldpc_ctl``
     - 39,082
     - +214.1 ps
     - +65.3 ps
     - +1,420.6 ps
     - +24.3 ps
     - 0
     - 6
   * - ``wz_pol_psum``
     - 34,596
     - +788.0 ps
     - +51.7 ps
     - +1,296.1 ps
     - +19.9 ps
     - 0
     - 3
   * - ``wz_pol_trace``
     - 10,651
     - +375.6 ps
     - +78.9 ps
     - +931.9 ps
     - +18.2 ps
     - 0
     - 427
   * - ``wz_pol_path``
     - 6,849
     - +268.4 ps
     - +57.2 ps
     - +665.8 ps
     - +20.5 ps
     - 0
     - 2
   * - ``wz_rr_rows``
     - 36,100
     - +114.1 ps
     - +75.3 ps
     - +939.2 ps
     - +27.1 ps
     - 0
     - 0
   * - ``wz_harq_wb``
     - 37,703
     - +877.7 ps
     - +54.0 ps
     - +1,336.4 ps
     - +18.1 ps
     - 0
     - 3
   * - ``wz_pol_dec_rest``
     - 13,840
     - +517.8 ps
     - +50.7 ps
     - +785.4 ps
     - +15.9 ps
     - 0
     - 1
   * - ``wz_out_rest``
     - 40,906
     - +342.0 ps
     - +84.9 ps
     - +706.5 ps
     - +14.9 ps
     - 0
     - 293
   * - ``wz_pol_out``
     - 14,893
     - +844.2 ps
     - +69.6 ps
     - +1,315.7 ps
     - +25.8 ps
     - 0
     - 0
   * - ``wz_enc``
     - 40,855
     - +879.8 ps
     - +52.6 ps
     - +1,325.7 ps
     - +16.7 ps
     - 0
     - 8
   * - ``wz_jobq``
     - 37,150
     - +571.5 ps
     - +70.7 ps
     - +1,224.5 ps
     - +23.9 ps
     - 0
     - 0
   * - ``wz_ucq``
     - 16,919
     - +870.8 ps
     - +66.6 ps
     - +1,317.9 ps
     - +22.0 ps
     - 0
     - 0
   * - ``wz_pol_ctl``
     - 6,148
     - +732.3 ps
     - +55.0 ps
     - +877.8 ps
     - +18.6 ps
     - 0
     - 8
   * - ``wz_out_cmpl``
     - 3,459
     - +472.1 ps
     - +71.2 ps
     - +752.3 ps
     - +26.8 ps
     - 0
     - 0
   * - ``wz_harq_pf``
     - 19,954
     - +772.3 ps
     - +69.7 ps
     - +947.3 ps
     - +26.2 ps
     - 0
     - 0
   * - ``wz_enc_src``
     - 37,352
     - +446.8 ps
     - +65.6 ps
     - +990.1 ps
     - +14.9 ps
     - 0
     - 59
   * - ``wz_pol_chbuf``
     - 16,877
     - +227.1 ps
     - +91.8 ps
     - +987.0 ps
     - +37.5 ps
     - 0
     - 691
   * - ``wz_pol_src``
     - 13,649
     - +707.2 ps
     - +73.9 ps
     - +1,290.1 ps
     - +22.4 ps
     - 0
     - 10
   * - ``wz_dispatch``
     - 34,371
     - +385.3 ps
     - +57.3 ps
     - +726.7 ps
     - +20.7 ps
     - 0
     - 6
   * - ``wz_sys_arb``
     - 12,800
     - +296.5 ps
     - +94.0 ps
     - +690.7 ps
     - +36.7 ps
     - 0
     - 0
   * - ``wz_rm_rest``
     - 32,508
     - +44.1 ps
     - +57.3 ps
     - +1,012.8 ps
     - +20.2 ps
     - 0
     - 15
   * - ``wz_seg``
     - 11,499
     - +945.8 ps
     - +72.8 ps
     - +1,403.5 ps
     - +27.0 ps
     - 0
     - 0
   * - ``wz_dlq``
     - 31,659
     - +457.5 ps
     - +71.3 ps
     - +1,194.8 ps
     - +27.1 ps
     - 0
     - 0
   * - ``wz_rm_wr``
     - 29,114
     - +469.6 ps
     - +73.0 ps
     - +821.3 ps
     - +27.7 ps
     - 0
     - 0

Every unit is complete: ``wz_engine`` by sub-unit (``wz_ldpc_ctl``,
``wz_ldpc_dp`` at 16 lanes, ``wz_crc`` and ``wz_engine_rest`` at 32 lanes),
``wz_rr`` by sub-unit (``wz_rr_rows`` at queue depth 32, ``wz_rr_rmw`` and
``wz_rr_rest``, each with its port budgets), ``wz_harq``, ``wz_rm``,
``wz_out`` (32 lanes, one engine) and ``wz_pol_dec`` (``wz_pol_llr`` at list
size 2) by sub-unit, ``wz_dispatch`` at 32 lanes, ``wz_jobq`` at four job
slots, and the other units whole. The worst slow-corner setup slack is +26.6
ps (``wz_rr_rest``) and the worst fast-corner hold slack +11.5 ps
(``wz_ldpc_dp``).

The layouts ran on one machine of eight cores and 24 GB with a 16 GB swap
file, two to four side by side with at most about 98,000 cells together, from
a worktree of 9042e4c. The swap file keeps a peak of several detailed routers
from ending in the kernel's out-of-memory kill; it changes no result.
``wz_ingress`` was stopped once by the memory guard of the run queue in
detailed routing beside the gate-level build, and resumed from its
global-routing result (``PNR_RESUME=1``). That stop is not a layout attempt.

The two misses of the earlier cut have each had one complete run in their new
form, and both routed clean:

* ``wz_ldpc_dp``, the decoder datapath whole at 16 lanes with its check-node
  unit inside, in place of ``wz_ldpc_cnu`` and ``wz_ldpc_dp_rest`` at 32
  lanes, with one clock tree for flops and macros (see Hold buffers of the
  decoder datapath). Its fast-corner hold, +11.5 ps, is the smallest of the
  recorded layouts.
* ``wz_pol_llr_st``, the store banks of the polar LLR unit, with the hold
  repair allowed the whole buffer share (see Hold).

``wz_rr_rest`` and ``wz_rr_rmw`` routed clean with the 90 % budgets on their
side of the row-stream cuts (``wz_rr_rest`` with +26.6 ps slow-corner setup,
the smallest of the recorded layouts), and ``wz_rr_rows`` with its 10 %
budgets, so every path cut out of ``wz_rr`` is timed on both sides.

``wz_pol_cons`` has 33,988 cells in the layout against 11,033 in ``make
synth``, probably from a different mapping of its constant tables, which was
not investigated.

Layouts of the tree
~~~~~~~~~~~~~~~~~~~

The layouts of the tree run with the port constraints of Layout conditions
(input minimum delay 0, a driving cell and a load), from worktrees of the
commits in the table. Each of those commits has the tree's sources for its
layout, which ``make pnr-release`` checks. 34 of the 36 layouts are
routed clean and recorded below. Two are misses after two attempts each,
``wz_pol_llr_st`` and ``wz_jobq`` (below). The zero input minimum
delay costs hold buffers at the inputs (``wz_sys_arb`` 799 against none
before, ``wz_rr_rmw`` 1,415 against 24), and the worst fast-corner hold slack
of the clean layouts, +3.8 ps in ``wz_ldpc_dp``, is under the 20 ps repair margin but
positive. The worst slow-corner setup slack is +16.3 ps (``wz_rr_rest``).

The layouts ran two to eight side by side on one machine of eight cores and
24 GB with a 16 GB swap file, the last five on six cores beside a CI run.
Only the detailed routers were held back: a router whose estimated peak
memory did not fit beside the running ones was stopped with SIGSTOP, mostly
right at its start and three times during its run, and continued when room
came free. A stopped process computes nothing differently when it
continues.

.. list-table::
   :header-rows: 1

   * - Layout
     - Commit
     - Cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Hold buffers
   * - ``wz_ldpc_dp``
     - 899b35a
     - 39,027
     - +685.4 ps
     - +18.8 ps
     - +961.9 ps
     - +3.8 ps
     - 0
     - 2,935
   * - ``wz_crc``
     - 5f58ca7
     - 2,613
     - +1,139.7 ps
     - +62.7 ps
     - +1,486.3 ps
     - +23.7 ps
     - 0
     - 8
   * - ``wz_rr_rmw``
     - 5f58ca7
     - 9,772
     - +21.1 ps
     - +51.6 ps
     - +123.0 ps
     - +20.6 ps
     - 0
     - 1,415
   * - ``wz_engine_rest``
     - 5f58ca7
     - 12,543
     - +798.9 ps
     - +51.8 ps
     - +885.1 ps
     - +19.2 ps
     - 0
     - 489
   * - ``wz_rr_rest``
     - 87c60da
     - 37,594
     - +16.3 ps
     - +63.4 ps
     - +130.4 ps
     - +19.8 ps
     - 0
     - 704
   * - ``wz_harq_rest``
     - 5f58ca7
     - 9,775
     - +396.3 ps
     - +61.9 ps
     - +664.2 ps
     - +19.3 ps
     - 0
     - 518
   * - ``wz_pol_llr``
     - a7a93b0
     - 17,549
     - +105.4 ps
     - +71.1 ps
     - +602.5 ps
     - +24.6 ps
     - 0
     - 106
   * - ``wz_ingress``
     - a7a93b0
     - 34,901
     - +503.9 ps
     - +61.7 ps
     - +1,190.3 ps
     - +23.9 ps
     - 0
     - 1,386
   * - ``wz_pol_llr_ch``
     - 159ea0d
     - 22,994
     - +713.3 ps
     - +59.7 ps
     - +1,250.1 ps
     - +19.3 ps
     - 0
     - 107
   * - ``wz_pol_cons``
     - a7a93b0
     - 34,053
     - +722.1 ps
     - +48.3 ps
     - +1,287.5 ps
     - +16.4 ps
     - 0
     - 47
   * - ``wz_pol_sel``
     - 5f58ca7
     - 10,404
     - +1,221.9 ps
     - +47.1 ps
     - +1,475.8 ps
     - +15.0 ps
     - 0
     - 448
   * - ``wz_ldpc_ctl``
     - 899b35a
     - 41,822
     - +186.2 ps
     - +60.5 ps
     - +1,406.7 ps
     - +21.0 ps
     - 0
     - 849
   * - ``wz_pol_psum``
     - a7a93b0
     - 34,618
     - +581.1 ps
     - +54.0 ps
     - +1,185.2 ps
     - +21.4 ps
     - 0
     - 19
   * - ``wz_pol_trace``
     - 5f58ca7
     - 10,926
     - +393.4 ps
     - +79.6 ps
     - +918.0 ps
     - +21.1 ps
     - 0
     - 645
   * - ``wz_pol_path``
     - 5f58ca7
     - 6,865
     - +241.7 ps
     - +57.4 ps
     - +653.7 ps
     - +20.2 ps
     - 0
     - 20
   * - ``wz_rr_rows``
     - 899b35a
     - 36,867
     - +119.7 ps
     - +60.0 ps
     - +930.9 ps
     - +16.9 ps
     - 0
     - 720
   * - ``wz_harq_wb``
     - 899b35a
     - 39,803
     - +903.7 ps
     - +54.4 ps
     - +1,350.5 ps
     - +17.7 ps
     - 0
     - 2,108
   * - ``wz_pol_dec_rest``
     - a7a93b0
     - 14,305
     - +510.1 ps
     - +52.8 ps
     - +778.9 ps
     - +17.0 ps
     - 0
     - 456
   * - ``wz_out_rest``
     - 899b35a
     - 43,803
     - +162.1 ps
     - +88.6 ps
     - +622.6 ps
     - +16.9 ps
     - 0
     - 3,125
   * - ``wz_pol_out``
     - a7a93b0
     - 15,171
     - +937.7 ps
     - +57.0 ps
     - +1,356.5 ps
     - +21.5 ps
     - 0
     - 282
   * - ``wz_enc``
     - 87c60da
     - 42,270
     - +761.9 ps
     - +46.8 ps
     - +1,256.6 ps
     - +16.6 ps
     - 0
     - 1,427
   * - ``wz_ucq``
     - a7a93b0
     - 17,396
     - +758.4 ps
     - +56.1 ps
     - +1,298.7 ps
     - +19.1 ps
     - 0
     - 629
   * - ``wz_pol_ctl``
     - 5f58ca7
     - 6,156
     - +710.4 ps
     - +53.2 ps
     - +867.6 ps
     - +16.6 ps
     - 0
     - 18
   * - ``wz_out_cmpl``
     - 5f58ca7
     - 4,859
     - +287.1 ps
     - +54.3 ps
     - +670.9 ps
     - +17.6 ps
     - 0
     - 384
   * - ``wz_harq_pf``
     - 159ea0d
     - 20,874
     - +738.2 ps
     - +53.1 ps
     - +941.3 ps
     - +17.8 ps
     - 0
     - 922
   * - ``wz_enc_src``
     - 5f58ca7
     - 38,609
     - +486.2 ps
     - +66.3 ps
     - +944.0 ps
     - +10.9 ps
     - 0
     - 1,310
   * - ``wz_pol_chbuf``
     - 159ea0d
     - 17,109
     - +122.9 ps
     - +63.7 ps
     - +980.4 ps
     - +22.2 ps
     - 0
     - 913
   * - ``wz_pol_src``
     - a7a93b0
     - 15,336
     - +689.6 ps
     - +72.1 ps
     - +1,284.3 ps
     - +20.2 ps
     - 0
     - 1,691
   * - ``wz_dispatch``
     - a7a93b0
     - 38,181
     - +405.9 ps
     - +58.5 ps
     - +744.0 ps
     - +21.0 ps
     - 0
     - 3,814
   * - ``wz_sys_arb``
     - eed9d7e
     - 13,466
     - +182.5 ps
     - +64.9 ps
     - +634.8 ps
     - +21.8 ps
     - 0
     - 799
   * - ``wz_rm_rest``
     - a7a93b0
     - 34,766
     - +41.9 ps
     - +55.0 ps
     - +1,001.8 ps
     - +18.7 ps
     - 0
     - 2,303
   * - ``wz_seg``
     - 5f58ca7
     - 11,745
     - +930.0 ps
     - +58.9 ps
     - +1,395.0 ps
     - +20.1 ps
     - 0
     - 241
   * - ``wz_dlq``
     - a7a93b0
     - 33,823
     - +407.4 ps
     - +59.8 ps
     - +1,141.0 ps
     - +19.2 ps
     - 0
     - 1,946
   * - ``wz_rm_wr``
     - a7a93b0
     - 29,338
     - +436.1 ps
     - +73.4 ps
     - +794.1 ps
     - +25.4 ps
     - 0
     - 264

The two misses:

* ``wz_pol_llr_st``, the 23 register-file macros of the polar LLR store
  banks, which are the only clock sinks of their layout and have their write
  pins on the input ports. The first run (899b35a), with the settings of
  release 1.0, stopped in clock-tree synthesis: the hold repair reached its
  buffer cap (7,978 buffers, RSZ-0060) with -87.8 ps left. The flow's clock
  tree hangs 12 to 14 macro clock pins on one leaf buffer, their clocks
  arrive 130 to 421 ps after the clock port, and with input minimum delay 0
  the input hold paths into the macros start at -206 ps. Clock-tree trials
  on the placement of that run (sink and macro clustering sizes and
  diameters, buffer lists, buffer distances, each timed after the tree was
  built) gave the least skew without sink clustering and with buffers every
  10 um, where the worst input hold path starts at -133 ps. With that tree
  the repair at the 20 ps margin still reached the cap, with -2.5 ps left,
  and at 10, 13 and 16 ps it finished clock-tree synthesis. The second run
  (a7a93b0), with that tree and a 16 ps margin (``syn/run_pnr.sh``), routed
  with no DRC and +97.1 ps slow-corner hold, but -5.9 ps fast-corner hold:
  the routed clock nets to the macros came out later than their estimate. A
  trial at a 5 ps margin, run with the same table entries as local changes
  and therefore not recorded, routed with -13.3 ps. What is left is a
  different split of the hold at this cut: the driving side, the flops of
  ``wz_pol_llr``, could take a minimum-delay budget on its outputs to the
  banks, which ``syn/port_budgets.txt`` does not express yet, or the banks
  could be laid out with the logic that drives them.
* ``wz_jobq`` at four job slots. The first run (159ea0d) stopped at the size
  check: the flow's synthesis has 133,550 cells, against 32,819 at release
  1.0 and the budget of 40,000. Its deadline-scheduling staging
  (``wz_jobq_stage``) holds eight entries, each a whole descriptor with its
  segmentation result, in flops. The second attempt split the unit into its
  staging, scheduler and table and the rest (rows of ``syn/pnr_split.txt`` in
  a worktree of a7a93b0, synthesis only, not kept): the staging alone has
  106,416 cells, the table 29,749, the scheduler 5,103 and the rest 26,939
  with 17,359 port bits. The staging is past the budget by itself, so the
  unit is not laid out at four cells without an RTL change (its entries in a
  RAM) or a layout reduced below the four cells of the product.

The first run of ``wz_jobq`` on 899b35a stopped in elaboration, because its
layout top lacked the four ports that the deadline scheduling had added to
``wz_jobq``. The top was mended on bf515b7, and ``make lint`` now elaborates
every layout top.

Gate-level run
--------------

``make gl`` checks the cell models against the PDK's, runs the reset check
and runs top-level tests on the synthesized netlist at 32 lanes, the smallest
configuration of the top. Only tests whose lifting sizes are at most 32 apply
(``small_zc`` on the uplink and ``dl_zc2`` on the downlink), beside
``uci_n32``, which the lane count does not limit. The cell models are written
from the Liberty functions and carry no timing.

The reset check releases ``rst_n`` with every flop and macro word at X and
every input idle and known, and checks 14 control outputs in each of the 64
cycles after release: ``s_llr_rsp_o.tready``, ``m_llr_req_o.tvalid``, the
five VALID and READY outputs of each AXI master, ``s_apb_rsp_o.pready`` and
``irq_o``. Icarus floats an input that an instance leaves unconnected and
does not warn, so before the check the port list of the netlist module is
compared with the named connections of the reset bench and of the netlist's
stand-in ``wz_top``, and any difference fails the run. ``dv/gl/run.sh
--ports`` makes the same comparison against the RTL top, as elaborated by
slang, and compiles the bench against those ports, without synthesis.

The last run is of 5f80ad4, whose RTL is the tree's. 192 of 192 cell models
matched the PDK's, the port lists matched, the reset check passed 896 of 896
with ``m_llr_req_o.tvalid`` among its outputs, and ``small_zc``, ``dl_zc2``
and ``uci_n32`` passed on the netlist, 1,096 passed in all, in about an hour from
synthesis beside three layouts and a synthesis run. The run before, of
9042e4c, whose RTL is release 1.0's (790,918 cells at 32 lanes), passed with
the same tests and a reset check of 13 control outputs, because that RTL had
no ``m_llr_req`` port.
