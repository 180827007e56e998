Running the flows
=================

Continuous integration
----------------------

``.ci/run`` installs what is missing and calls ``make ci``. That target runs
lint, the unit benches instrumented for coverage with elaboration of the whole
design at full size, the model tests, the formal proofs and the two
instrumented top-level builds beside them, the top-level suite instrumented,
the coverage check on the data of those runs, and the mutants, each row's
bench stopped at its first failed check, with the equivalence proofs beside
them. Every step runs to its end and prints its time.

The flow needs Verilator 5.052, slang, Yosys with ``read_slang``, SymbiYosys
and Python 3 with NumPy, SciPy, pytest and py3gpp 0.6.0. ``.ci/run`` installs
them, with ccache where it can.

Other targets
-------------

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
   * - ``make test``, ``make lint``, ``make elab``
     - The model, unit and top-level suites, lint and elaboration
   * - ``make coverage``
     - The suites again, instrumented
   * - ``make slot``, ``make uci-latency``, ``make faults``
     - The slot and latency measurements and the fault campaign
   * - ``make fxp``, ``make fxp-uci``
     - Fixed-point loss of the LDPC and polar decoders
   * - ``make synth``
     - Synthesis and slow-corner timing, more than an hour
   * - ``make pnr``, ``make pnr-report``, ``make pnr-release
       RELEASE_COMMIT=<commit>``, ``make pnr-hold LAYOUT=<layout>``
     - Layout, the layout record, the release check and the hold paths of a
       layout before and after repair
   * - ``make gl``
     - Gate-level checks

The layout and gate-level targets need the OpenROAD flow in ``$FLOW_HOME``
and OpenSTA. ``make gl`` also generates test vectors with the model, so it
needs the Python packages that ``.ci/run`` installs, with its virtual
environment ``build/venv/bin`` first on ``PATH``.

Layout
------

``make pnr`` lays out ``wz_dispatch`` whole at 32 lanes and ``wz_jobq`` whole
at four job slots, ``wz_engine``, ``wz_rr``, ``wz_harq``, ``wz_rm``,
``wz_out`` and ``wz_pol_dec`` by sub-unit, and the other units whole
(Sign-off, Layout conditions). The decoder datapath ``wz_ldpc_dp`` is one
layout, with its check-node unit inside, at 16 lanes, and the engine bench
runs at 16 lanes as well as at full size. The polar LLR unit is laid out
apart from its channel and store banks.

The row streams of ``wz_rr`` take smaller budgets on the ports that face
registers of ``wz_rr``, and the ports of ``wz_rr_rest`` and ``wz_rr_rmw`` on
the other side of those paths take the rest of the period, so every path cut
out of ``wz_rr`` is timed on both sides (``syn/port_budgets.txt``).

``scripts/pnr_report.py`` (``make pnr-report``) reads the layout build folders
and appends the figures of each layout it reads to ``syn/layout_record.tsv``,
which it generates. ``make pnr-release RELEASE_COMMIT=<commit>`` checks every
layout of the default units against that commit, from its build folder or
else its newest line in the record, and fails on a layout that is missing,
stale or not routed clean.

Repository layout
-----------------

.. list-table::
   :header-rows: 1

   * - Folder
     - Contents
   * - ``rtl/``
     - RTL, one folder per unit (``dl/`` downlink, ``uci/`` UCI), file lists
       ``wz.f`` and ``*/*.f``
   * - ``dv/model/``
     - Bit-exact Python reference model and vector generators
   * - ``dv/tb/``, ``dv/bfm/``
     - Top-level testbench and bus-functional models
   * - ``dv/unit/``
     - Unit testbenches
   * - ``dv/formal/``
     - SymbiYosys proofs and harnesses
   * - ``dv/mutants/``
     - Mutant table and equivalence proofs
   * - ``dv/gl/``, ``dv/macros/``
     - Gate-level checks, models of the ASAP7 RAM macros
   * - ``doc/``
     - Specification, architecture, unit notes, design review, verification,
       sign-off, measured results
   * - ``syn/``
     - Elaboration, synthesis, timing and layout scripts and constraints
   * - ``include/``
     - C register header
