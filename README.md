# Wildspitze-LDPC

A 5G NR PUSCH decode and PDSCH encode subsystem in SystemVerilog. On the
uplink it takes demapped 8-bit LLRs on an AXI4-Stream port and returns checked
transport blocks. In between it descrambles, rate-recovers, combines with the
HARQ soft buffer and decodes on two 384-lane layered offset min-sum engines.
On the downlink it reads transport blocks from memory and writes their coded
bits back after CRC attachment, segmentation, LDPC encoding and rate matching.
There is one clock (384 MHz in the ASAP7 reference flow), two AXI4 masters and
APB4 registers.

```
             APB                 m_axi_sys (shared by ID in wz_sys_arb)
              |                    ^                              ^
        +-----v--------------------+---+  context   +-------------+------------+
        | wz_jobq  registers, rings,   |  ports,    | wz_out  reorder buffer,  |
        |          validation, table   |  slot state| desegmentation, TB CRC   |
        +-----+-----------^------------+----------->+-------------^------------+
              | request   | response                              | hard bits, results
        +-----v-----------+----+                       +-----------+-----------+
        | wz_seg_arb, wz_seg   |                       | wz_engine | wz_engine |
        +-----^----------------+                       +-----------+-----------+
 s_llr  +-----|------+   +-------+   +--------------+              ^
 ------>| wz_ingress |-->| wz_rr |-->| wz_dispatch  |--------------+
        +-----|------+   +-------+   | 4 soft bufs  |
              |                      +------^-------+
              |                             | prefill, write-back
              |                      +------v-------+
              |                      | wz_harq      |<----> m_axi_harq
              |                      +--------------+
        +-----+-----+    +------------+    +---------+    +--------+
 APB -->| wz_dlq    |--->| wz_enc_src |--->| wz_enc  |--->| wz_rm  |--> m_axi_sys
 page 1 | rings,    |    | TB, CB CRC |    | parity, |    | select,|
        | validation|    | filler     |    | 2 bufs  |    | leave  |
        +-----------+    +------------+    +---------+    +--------+
```

## Features

- Descriptor rings in memory with a doorbell, validation of every descriptor
  field with one status code per rule, and exactly one completion per
  descriptor in ring order.
- Both base graphs, every lifting size up to 384, Qm 1 to 8, 1 to 4 layers,
  RV0 to RV3, limited-buffer rate matching, CRC24A, CRC16 or no CRC.
- Gold-sequence descrambling at 16 LLRs per cycle behind a registered
  TREADY, switched off per job by a descriptor flag when UCI shares the PUSCH
  and the demultiplexer upstream has descrambled the whole codeword, stream
  policing (early TLAST, overrun, foreign tags, lost streams, inactivity
  timeout), saturation counts and a DTX metric per code block.
- Rate recovery at 16 LLRs per cycle in stream order with saturating
  accumulation, repetition included, so every Qm gives the reference model's
  result bit for bit.
- HARQ soft combining with header and per-line CRC-32 integrity checks, flush
  and combine modes, header reads ahead of line reads, and write-back of only
  the touched lines. Every HARQ access waits live on a per-slot mask of older
  jobs on the same HARQ base.
- Two decoder engines (one in the reduced configuration) with 1 to 32
  iterations, early termination by syndrome or by code-block CRC checked while
  the next iteration runs, and a per-job min-sum offset.
- Reorder buffer across the two engines, transport-block CRC check, hard-bit
  output, a 16-byte report per code block and a 32-byte completion record.
- The job table stays in the job queue. Each unit reads only its own fields
  through a registered context port and sees per-slot state vectors, so no
  unit apart from the data buses has more than about 1,000 port bits.
- Downlink encoder with its own rings, registers (APB page 1), four job slots
  and completions: payload reads, TB and CB CRCs, code-block segmentation with
  filler, parity at one circulant per cycle from the decoder's base-graph
  tables, rate matching with limited buffer and bit interleaving at 16 coded
  bits per cycle, concatenation at bit granularity, and the specified outcome
  for every payload, write and completion error and for aborts.
- The system port is shared by five requesters, each with its own AXI ID,
  with AR and AW by round robin per burst and W in AW order.

The interface is specified in `doc/interface.rst`, the register header is
`include/wz_regs.h`.

The polar UCI decode path is specified at the ports (interface
specification, section "UCI decoder") and its five units are written with
unit benches against the model: `wz_ucq` (rings, validation and code
parameters on the shared ring modules), `wz_pol_cons` (construction),
`wz_pol_src` with `wz_pol_chbuf` (LLR reads, DTX and rate recovery),
`wz_pol_dec` (CA-SCL, list 8) and `wz_pol_out` (payload writes). They are not
yet connected in `wz_top` (`rtl/uci/uci.f` is not in `rtl/wz.f`), so the block
does not decode UCI yet.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit (`rtl/dl/` for the downlink, `rtl/uci/` for the UCI units), file lists `rtl/wz.f` and `rtl/*/*.f` |
| `dv/model/` | Bit-exact Python reference model and vector generators, uplink and downlink |
| `dv/tb/`, `dv/bfm/` | Top-level testbench and bus-functional models |
| `dv/unit/` | Unit testbenches |
| `dv/formal/` | SymbiYosys proofs and their harnesses |
| `dv/mutants/` | Mutant table (deliberate test bugs) and equivalence proofs |
| `doc/` | Specification, architecture, unit notes, design review, verification |
| `syn/` | Elaboration check, synthesis and timing scripts, layout configuration and constraints |
| `dv/gl/`, `dv/macros/` | Gate-level checks and the simulation models of the ASAP7 RAM macros |
| `include/` | C register header |

## Running

The test command used by CI is

```
make ci
```

which runs `make lint`, `make elab`, the tests of `make test` once with
coverage instrumentation, `make formal`, the coverage check on the data of
those tests (`dv/cov/run.sh --reuse`) and `make mutants`. It needs
Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with NumPy, SciPy and
py3gpp 0.6.0 (`.ci/run` installs the Python packages). `make elab` reads the
whole design at full size. Other targets: `make test`, `make coverage` (runs the
suites again instrumented), `make slot`, `make faults`, `make fxp`, `make synth`
(more than an hour), `make pnr` and `make gl`, which need the OpenROAD flow
in `$FLOW_HOME` and OpenSTA.

## Measured results

Each figure names the commit it was measured on where that is not the
tree's own, and the command that measured it. Targets are the requirements'
figures. The tree is not yet a release, because `make pnr` does not pass on
every unit. Commit f51e2c8 is the last one with a change to the RTL of
`wz_top` (`rtl/wz.f`); the commits after it add the polar list decoder, which
is not in `wz_top`, and documents.

| Result | Target | Measured | Command |
|---|---|---|---|
| Slot time, worst of RV0 to RV3 (BG1 Zc 384, C = 141, 8 iterations, ET off, 100-cycle latency) | 172,800 cycles | 155,003 at RV2 (RV0 83,554, RV1 149,958, RV3 105,440), on commit 1e12835, before the engine's context slot register | `make slot` |
| Low-rate slot (BG1 Zc 384, QPSK, rate 0.1, C = 4, E about 3.2 times the buffer, flush) | 172,800 cycles | 23,700, same run | `make slot` |
| Downlink slot (BG1 MCS 27, TBS 1,179,864, C = 141, G = 1,257,984, RV0, 100-cycle latency), from the first downlink descriptor read to the last downlink completion | 172,800 cycles | 79,884, same run | `make slot` |
| Downlink slot beside the uplink RV2 slot, each measured as above | both within 172,800 cycles | uplink 155,350, downlink 79,883, same run | `make slot` |
| Fault handling, 2,000 jobs with one injected fault each | 99 % with the model's status within the specified completion bound | on commit 53defc2, whose RTL, testbench and model equal 2b79b25: 1,999 of 2,000 (99.95 %), no neighbour difference; the miss is listed below | `make faults` |
| Fixed-point loss at 10 % BLER against the best py3gpp decoder option (normalized min-sum) | at most 0.3 dB worse | 0.08 dB (BG1 rate 1/3), 0.02 dB (BG2 rate 1/5), 0.08 dB (RV0 plus RV2), 2,000 blocks per point, not rerun on this tree, whose decoder model files are unchanged since that run | `make fxp` |
| UCI fixed-point loss at 10 % BLER against the model's floating-point CA-SCL, list 8 (A = 12 with E = 256, A = 64 with 2,048, A = 400 with 4,096), input at 4 LSBs per LLR unit | at most 0.3 dB | not measured at 2,000 blocks per point (see known issues); the 200-block pilot estimates -0.02, 0.17 and 0.07 dB, on commit 9cfe328 | `make fxp-uci` |
| UCI DTX false successes on noise-only blocks, 2,000 per case, magnitude test off | near the CRC's rate (1 in 64 for CRC6, about 1 in 256 for CRC11 over eight paths) | CRC6 35 and 37 of 2,000 (A = 12, 16), CRC11 8 and 12 of 2,000 (A = 20, 400), each inside the binomial band at the CRC's rate, on commit 9cfe328 | `make fxp-uci FXP_UCI_FLAGS="--configs= --resume"` |
| Top-level suite (uplink and downlink, random initial state, back-pressure, errors, resets, aborts, one-engine build) | all pass | 116 of 116 runs pass (18 downlink, 4 on the one-engine build), instrumented, in `.ci/run` on a clean clone of f51e2c8 | `make test-top` |
| Unit testbenches (18 benches) | all pass | all pass in `.ci/run` on f51e2c8 (seg 400, jobq 888, crc 603, ingress 26, rr 615, harq 26, engine 112, out 35, dlq 10,702, enc 111, rm 74, sys_arb 11, dl_bfm 24, pol_cons 405, pol_src 332, pol_out 9,614, ucq 399,607 checks), one listed HARQ rate case; pol_dec 4,371 checks on the final tree, run on its own | `make test-unit` |
| Reference model and its py3gpp cross-checks, uplink, downlink and UCI | all pass | 97 of 97, in `.ci/run` on f51e2c8 | `make test-model` |
| Line and branch coverage of `rtl/` (Verilator coverage points), cover points of the test plan | 90 %, every cover point hit | 99.0 % of line points (2,811 of 2,838), 97.7 % of branch points (2,073 of 2,121), 91 of 91 cover points, ten anchored exclusions with reasons, on the data of the `.ci/run` test run on f51e2c8 (the polar list decoder's bench came after it) | `make ci` (coverage on the data of its test run) |
| Formal proofs (FIFO, bit packer, divider, buffer ownership, same-base mask, system port arbiter, polar 16-to-8 selection and path pointers) | all proved | 10 proofs hold (9 unbounded; buffer ownership with two engines bounded at depth 20, unbounded with one engine) and the harnesses pass 3 random simulations, 14 passed, on the final tree in 10 min 50 s; the run in `.ci/run` on f51e2c8, before the polar proofs, gave 11 passed | `make formal` |
| Mutants (39 rows, deliberate test bugs; M31 left the table with its line) | 30 faults, each survivor killed by a new test or proved equivalent, at most two waived | 37 killed, 1 waived (M20 unreachable for accepted jobs), 1 proved equivalent by SymbiYosys (M42), in `.ci/run` on f51e2c8; no rows drawn from the UCI units yet | `make mutants` |
| Decoder cycles per iteration, BG1 Zc 384, RV2 (28 active rows) and all columns | | 259 and 377, the same with CRC early termination | `dv/unit/engine/run.sh measure` |
| Rate recovery, Zc 384, with and without repetition, Qm 1 to 8 | 16 LLRs per cycle | 15.98 to 16.00 LLRs per cycle | `dv/unit/rr/run.sh` |
| Downlink rate matching, merge rate while a job runs | 16 coded bits per cycle at Zc 16 and above | 15.96 at Zc 384 Qm 8 (10 blocks), 15.09 to 15.61 at Zc 16, 7.72 at Zc 8 | `dv/unit/rm/run.sh` |
| HARQ prefill, R channel busy from the first header to the last line, 100-cycle latency | 90 % | 98.0 % at Zc 384, 90.8 % at Zc 64 (66-column priors), 87.3 % at Zc 64 with 24-column priors | `dv/unit/harq/run.sh` |
| UCI rate recovery (`wz_pol_src`), one block after another, 100-cycle latency | at least 1 LLR per cycle | 1.976 to 1.997 LLRs per cycle on repetition blocks with E_r of 1,024 and more, 1.987 over all filled blocks, on the branch commit merged in 50f2bd5 | `dv/unit/pol_src/run.sh` |
| UCI decoder cycles per block, hand-over to the last output word, no stalls (unit bench, not the end-to-end targets) | | 142 (N 32, K 18), 764 (N 256, K 31), 3,006 (N 1,024, K 75), 5,606 (N 1,024, K 864), 6,130 (N 1,024, K 1,023) | `dv/unit/pol_dec/run.sh` |
| UCI code construction, request to masks | | at most 135 cycles | `dv/unit/pol_cons/run.sh` |
| Synthesis and slow-corner timing at full size, 2,604 ps, before placement | no negative slack, no input-to-output path at `wz_top` or `wz_engine` | all 14 units meet on commit 53defc2, worst +528.1 ps (`wz_top`), no input-to-output path at `wz_top` or `wz_engine`; per unit below | `make synth` |
| Layout per unit, ASAP7, 2,604 ps, slow and fast corners | every unit routed, no DRC, no negative slack | `wz_crc`, `wz_seg` and `wz_sys_arb` routed with no DRC and positive slack at both corners; `wz_jobq` and `wz_enc_src` passed global routing and were killed in detailed routing for memory, `wz_dlq` still routing; the other units not laid out on this RTL; `wz_engine`, `wz_rr`, `wz_harq`, `wz_rm`, `wz_jobq` and `wz_out` split into sub-units and synthesized only, three sub-units past the 40,000-cell budget (below) | `make pnr` |
| Gate-level checks at 32 lanes | every control output known after reset from X, the top-level tests pass on the netlist | on f51e2c8: cell models 192 of 192 match the PDK's, reset check 832 of 832 (13 control outputs in each of 64 cycles), `small_zc` and `dl_zc2` pass on the netlist, 1,026 passed in all, in 51 minutes beside CI | `make gl` |

`.ci/run` on a clean clone of commit f51e2c8 passed in 49 minutes 21 seconds on eight cores, while `make gl`, a sub-unit layout and the UCI unit benches and proofs ran on the same machine. It was not timed on an idle machine.

Synthesis and timing per unit from `make synth` on commit 53defc2, whose RTL
equals 2b79b25 (Yosys and OpenSTA, ASAP7 RVT slow corner, 2,604 ps, before
placement, RAM wrappers as black boxes with the macro arcs). Each unit is synthesized on its own at full size. The top row has
both engines boxed with the arcs of their own port slacks. Port bits count
every port of the unit. Apart from the data buses (LLR beats, soft-buffer
words, engine load and readout, the AXI and APB structs), no consumer of the
job context carries more than about 1,000 port bits, and wz_jobq carries the
sum of the context ports.

| Unit | Cells | Port bits | Worst setup slack | Worst path |
|---|---|---|---|---|
| `wz_engine` (384 lanes) | 602,468 | 4,046 | +549.8 ps | `wr_bank_q` to the column rotation register |
| `wz_top` (engines boxed) | 590,625 | 1,410 | +528.1 ps | rate matcher context register to a row queue |
| `wz_dispatch` | 134,072 | 8,417 | +556.4 ps | context port to the context slot (port to port) |
| `wz_rr` | 87,046 | 1,438 | +715.8 ps | row queue count to a row pointer |
| `wz_jobq` | 64,550 | 2,662 | +635.4 ps | completion done to the done counter |
| `wz_rm` | 62,035 | 1,322 | +590.6 ps | row phase to a row queue |
| `wz_out` | 61,592 | 2,016 | +682.3 ps | registers to completion start (port to port) |
| `wz_harq` | 59,082 | 1,776 | +970.2 ps | prefill request to the context slot (port to port) |
| `wz_enc` | 36,570 | 950 | +1,092.8 ps | context port to the parity span register |
| `wz_enc_src` | 33,026 | 1,025 | +830.1 ps | column ready to the read credit count |
| `wz_ingress` | 29,251 | 1,038 | +816.9 ps | DTX threshold register to its product |
| `wz_dlq` | 27,404 | 1,869 | +635.9 ps | done report to the block counter |
| `wz_seg` | 9,791 | 577 | +1,086.6 ps | request to the B register |
| `wz_sys_arb` | 6,909 | 2,702 | +539.8 ps | requester request to requester ready (port to port) |

The port bits include the data buses: the soft-buffer words and engine load
data of `wz_dispatch` (two 3,072-bit engine ports), the engine's load and
readout words, the AXI structs of `wz_jobq`, `wz_out`, `wz_harq`, `wz_dlq`,
`wz_enc_src`, `wz_rm` and `wz_sys_arb` (five requester ports), and the LLR
beats of `wz_ingress` and `wz_rr`. `wz_jobq` also carries the sum of the
context ports of every consumer.

Layout per unit from `syn/run_pnr.sh` (the stock OpenROAD flow, ASAP7, slow
corner WC and fast corner BC, minimum and maximum delays on every port, the
port delays against a virtual clock with 350 ps of insertion delay). Units
were run several side by side, each from a worktree of the commit named in its
row. The whole `wz_jobq` ran beside small unit benches and the small
sub-units only.

| Unit | Size | Commit | Stage reached | Cells | WC setup / hold | BC setup / hold | DRC | Hold buffers |
|---|---|---|---|---|---|---|---|---|
| `wz_crc` | full | 646c0f3 | routed | 2,605 | +1,226.8 / +61.2 ps | +1,523.9 / +28.4 ps | 0 | 0 |
| `wz_seg` | full | 646c0f3 | routed | 11,697 | +1,087.1 / +32.7 ps | +1,483.6 / +27.1 ps | 0 | 192 |
| `wz_sys_arb` | full | d3aad6b | routed | 9,557 | +408.3 / +39.6 ps | +729.7 / +41.5 ps | 0 | 129 |
| `wz_jobq` | full | 57c8c2c | detailed route, stopped by hand in its second pass after 1 h 32 min with 18,132 violations, 21.6 GB peak | 68,961 | +463.8 / +24.3 ps after global route | | | 0 |
| `wz_jobq_regs` (sub-unit) | full | 4ce9083 | routed | 5,074 | +676.7 / +72.3 ps | +850.9 / +2.6 ps | 0 | 219 |
| `wz_out_cmpl` (sub-unit) | full | 4ce9083 | routed, fast-corner hold missed | 4,897 | +424.5 / +71.1 ps | +730.4 / -2.4 ps | 0 | 213 |
| `wz_rm_row` (sub-unit, 8 instances) | full | 4ce9083 | routed | 5,918 | +551.5 / +73.1 ps | +1,022.8 / +3.6 ps | 0 | 313 |
| `wz_jobq_hmask` (sub-unit) | full | 4ce9083 | clock-tree hold repair stopped at the buffer limit, -52.3 ps left on its outputs | 618 after placement | +803.5 / +35.4 ps after placement | | | 132 |
| `wz_rr_row` (sub-unit, 8 instances) | full | 4ce9083 | clock-tree hold repair stopped at the buffer limit, -19.4 ps left on its outputs | | | | | 1,099 |
| `wz_dlq` | full | 82c719b | detailed route, first pass, still running | 36,939 | +366.7 / +19.4 ps after global route | | | 645 |
| `wz_enc_src` | full | d3aad6b | global route; detailed route killed for memory at 11.0 GB after an hour, with violations left | 39,457 | +511.3 / +20.9 ps after global route | | | 5 after global route |

Detailed routing takes about 180 MB per thousand placed cells (`wz_jobq` held
14.7 GB with 79,327 cells a fifth of the way through its first pass), and
placement adds a quarter to a half to the synthesized count. `syn/run_pnr.sh`
therefore places no layout of more than 40,000 synthesized cells, which routes
in about 11 GB and leaves room for other work on the 24 GB machine. At full
size `wz_engine`, `wz_dispatch`, `wz_rr`, `wz_jobq`, `wz_rm`, `wz_out` and
`wz_harq` are past that budget (synthesis table above). `wz_dispatch` is laid
out whole at 32 lanes (24,298 cells in the flow's synthesis), because at full
size its control alone, without the soft buffers, has 107,961 cells. The other
six are laid out by sub-unit, `wz_out` too, which has 42,177 cells at 32 lanes.

The sub-units are listed in `syn/pnr_split.txt`. Each is laid out from its
unit's file list with the same `syn/config.mk` and `syn/constraints.sdc`. A
child module is laid out as its own top with the parameters it has in the unit.
The decoder datapath runs at 32 lanes, the smallest lane count of the engine,
as does the engine's remaining top (`syn/wz_engine_pnr_top.sv`), and the
others run at full size. The remaining top of a unit is the unit with the
listed children cut out. `syn/cut_children.tcl` runs in the flow's
canonicalize step and turns each instance of those children into ports of the
top, so the children's ports take the same port delays as the unit's own
(maximum 30 % of the period, against the virtual clock that carries the
insertion delay). `PNR_UNITS` takes a unit, which runs all of its sub-units,
or single sub-units. `scripts/pnr_report.py` prints the rows of the sub-units
under their unit, which counts as laid out only when every sub-unit is.
`PNR_SYNTH_ONLY=1` stops each layout after synthesis and the size check, and
`scripts/pnr_report.py --plan` lists the synthesized size of every sub-unit
against the budget.

The sub-units below have been synthesized for layout with the flow's synthesis
step (`PNR_SYNTH_ONLY=1`, one or two at a time, on the RTL of commit
57c8c2c). Of them, `wz_jobq_regs`, `wz_out_cmpl`, `wz_rm_row`,
`wz_jobq_hmask` and `wz_rr_row` have been laid out (layout table above), and
the others have not been placed. Cells and port bits are those of the flow's
synthesis report. The instances of a sub-unit in its unit share one layout.

| Unit | Sub-unit | Size | Instances | Cells | Port bits | Budget |
|---|---|---|---|---|---|---|
| `wz_engine` | `wz_ldpc_ctl` | full | 1 | 36,612 | 772 | fits |
| | `wz_ldpc_dp` | 32 lanes | 1 | 47,226 | 520 | over |
| | `wz_crc` | full | 1 | 2,252 | 159 | fits |
| | remaining top (`wz_engine_rest`) | 32 lanes | 1 | 10,882 | 2,675 | fits |
| `wz_rr` | `wz_rr_row` | full | 8 | 4,479 | 784 | fits |
| | `wz_rr_rmw` | full | 1 | 7,092 | 839 | fits |
| | remaining top (`wz_rr_rest`) | full | 1 | 51,528 | 8,531 | over |
| `wz_harq` | `wz_harq_pf` | full | 1 | 17,723 | 943 | fits |
| | `wz_harq_wb` | full | 1 | 33,925 | 1,127 | fits |
| | remaining top (`wz_harq_rest`) | full | 1 | 8,629 | 3,842 | fits |
| `wz_rm` | `wz_rm_row` | full | 8 | 3,714 | 304 | fits |
| | `wz_rm_wr` | full | 1 | 28,481 | 552 | fits |
| | remaining top (`wz_rm_rest`) | full | 1 | 14,604 | 4,288 | fits |
| `wz_jobq` | `wz_jobq_regs` | full | 1 | 2,282 | 347 | fits |
| | `wz_jobq_hmask` | full | 1 | 440 | 118 | fits |
| | remaining top (`wz_jobq_rest`) | full | 1 | 60,485 | 3,123 | over |
| `wz_out` | `wz_out_rob` | full | 1 | 10,812 | 1,652 | fits |
| | `wz_out_wr` | full | 1 | 25,932 | 1,166 | fits |
| | `wz_out_cmpl` | full | 1 | 2,592 | 667 | fits |
| | remaining top (`wz_out_rest`) | full | 1 | 28,738 | 5,495 | fits |

The engine's `wz_crc` is the same layout as the unit `wz_crc` in the table
before. Three sub-units stay past the budget, and no size that the interface
specification allows reduces them, since only the lane count and the engine
count may differ from the defaults. `wz_ldpc_dp` is already at the smallest
lane count, and the remaining tops of `wz_rr` and `wz_jobq` depend on neither.
Each is logic of a single module with no child left to cut out, so fitting it
needs a further split of the RTL (known issues).

## Known issues

Each line is a missed target, a check not run or a weakness found, with its
reason.

- Layout is complete for `wz_crc`, `wz_seg` and `wz_sys_arb` only, so this
  tree is not a release. `wz_jobq` was laid out whole a second time on the
  context-port RTL (commit 57c8c2c), alone apart from small unit benches and
  two small sub-unit layouts: 68,961 cells after clock-tree synthesis with no
  hold buffer, and after global routing WC setup +463.8 ps and hold +24.3 ps.
  Detailed routing was stopped by hand in its second pass, after 1 h 32 min,
  with 18,132 violations left and 21.6 GB at its peak, to free the machine
  for the gate-level run and CI. With two attempts on this RTL both stopped in
  detailed routing, the whole `wz_jobq` is recorded as a miss at those figures.
  `wz_dlq` (36,939 cells) and `wz_enc_src` (39,457) passed global routing with
  positive slack on earlier commits and were not rerun. `wz_ingress` was
  routed on the decoder before the context ports (41,545 cells, WC +642.8 /
  +65.3 ps, BC +1,215.0 / +21.5 ps, no DRC) and was not rerun. `wz_harq`,
  `wz_out`, `wz_dispatch`, `wz_rr`, `wz_engine`, `wz_enc` and `wz_rm` have not
  been laid out whole on the context-port RTL.
- `wz_engine`, `wz_rr`, `wz_harq`, `wz_rm`, `wz_jobq` and `wz_out` are set up
  for layout by sub-unit (`syn/pnr_split.txt`). On commit 4ce9083,
  `wz_jobq_regs` (5,074 cells, WC +676.7 / +72.3 ps, BC +850.9 / +2.6 ps) is
  routed clean, and `wz_out_cmpl` (4,897 cells, WC +424.5 / +71.1 ps, BC
  +730.4 / -2.4 ps) is routed with no DRC but misses fast-corner hold by
  2.4 ps, because hold is repaired at the slow corner only. `wz_jobq_hmask`
  (618 placed cells) stopped in clock-tree hold repair at the flow's buffer
  limit with -52.3 ps left on its outputs: its own clock tree is far shorter
  than the 350 ps insertion delay that the port clock carries, so every
  output path looks early. Small sub-units need a port latency that follows
  their own tree, which the constraints do not yet give. The other sub-units
  are synthesized only. Three stay past the 40,000-cell budget with no size
  left to reduce: `wz_ldpc_dp` at 32 lanes (47,226 cells), the remaining top
  of `wz_rr` (51,528) and the remaining top of `wz_jobq` (60,485, the job
  table, validation and the context ports). Each needs a split of its RTL to
  fit. For `wz_rr`, a synthesis of a scratch copy with the word selection from
  the row queues tied off left 37,493 cells, so moving that selection into its
  own module would be enough. `wz_ldpc_dp` and `wz_jobq` have not been tried.
- The rate matcher's write beat FIFO (32 beats of 144 bits, 4,608 bits) is in
  flops, past the 4,096 bits that the layout flow accepts for one array, so
  `syn/run_pnr.sh` raises the flow's check to 4,608 bits for `wz_rm`. Without
  that, the flow's synthesis of `wz_rm_wr` stopped at the check.
- The runs of `wz_crc`, `wz_seg`, `wz_sys_arb` and `wz_enc_src` used the
  first form of the port latency, an ideal latency that the flow drops when it
  propagates the clock. With the source latency of the constraints as they
  are now, the whole `wz_jobq` needed no hold buffer (8,599 with the first
  form). The `wz_sys_arb` run predates the gating of its response READY in
  reset, and the `wz_enc_src` run the stop of payload reads after an error
  beat.
- `make ci` should take about 30 minutes on eight cores. The one timed run
  of this tree took 49 minutes 21 seconds with the gate-level run, a layout
  and the UCI benches beside it, and it has not been timed on an idle
  machine. The UCI benches (the code-parameter sweep of `wz_ucq` is the
  longest) and the polar proofs (about 11 minutes of `make formal` in all)
  added to it.
- The UCI fixed-point loss has not been measured at 2,000 blocks per point.
  `make fxp-uci` was stopped after its pilot (18 points of 200 blocks, 20
  minutes on two processes beside a layout), because the sweep was estimated
  at 50 to 75 minutes more on the shared machine. The script logs every
  finished chunk, and `make fxp-uci FXP_UCI_FLAGS=--resume` continues a run
  from the chunks in its build folder.
- The gate-level top-level test runs at 32 lanes, the smallest configuration
  of the top, so only tests whose lifting sizes are at most 32 apply
  (`small_zc` on the uplink and `dl_zc2` on the downlink). Its cell models are written from the Liberty functions and
  carry no timing.
- Synthesis timing is before placement, with the RAM wrappers as black boxes
  carrying the macro arcs and the engines boxed at the top with arcs from
  their own port slacks. The 1,472-deep sign RAM has no matching macro and is
  timed as a register-to-register bound with the same arcs.
- The completion bound of `make faults` does not allow for the wait of a
  foreign beat at the head of the input buffer while fetched jobs are
  validated, which the interface specification requires, so a `foreign_tag`
  job whose closing beat is already in the input buffer can miss its bound
  with the right status and bytes. `make faults` misses one job of 2,000 this
  way (batch 43, seed 1043, job 4, 2,166 cycles against a bound of 1,789).
- The HARQ unit case `stream_zc64_24` keeps the R channel busy on 87.3 % of
  cycles, under 90 %. At Zc 64 each header holds one of the 32 read slots for
  a round trip, and with 15-column priors the four prefill contexts limit it
  further (about 73 % by hand calculation, not measured).
- Rate recovery runs below 16 LLRs per cycle at small lifting sizes when two
  rows meet at distance 0 or 1 (12.0 at Zc 36 and 10.1 at Zc 15, Qm 2). The
  window between distances 17 and 64 is covered by an assertion and by
  reasoning, not by any stimulus.
- Downlink rate matching runs below 16 bits per cycle under Zc 16, at most Zc
  bits per cycle (7.7 at Zc 8, under 2 at Zc 2), and each block boundary and
  each job's setup (about 30 cycles with four sequential divisions) cost
  cycles, so short jobs run below the steady rate.
- The downlink payload reader takes the next job only after the previous
  job's reads have drained, which costs about one memory latency per job.
- An aborted downlink job writes n or n + 1 blocks for n blocks handed to rate
  matching when DL_ABORT is written, as specified, so its exact block count is
  timing-dependent. The tests check the window.
- One mutant is waived: M20 is unreachable for accepted jobs (a bounded
  check of 36 cycles, the unbounded proof did not finish in 40 minutes). M42
  is proved equivalent by SymbiYosys. M31 (waived, argued equivalent by
  reading the code) left the table with its line, the ingress discard state.
- `wz_seg` takes 361 cycles per job, validation is one job at a time, and the
  uplink and downlink queues share it by round robin, so a downlink validation
  can delay an uplink one by one segmentation job.
- The engine keeps its four banks of finished check-node records in flops
  (4 x 6,912 bits at 384 lanes), above the 4,096 bits that the layout flow
  accepts for one array.
- A block offered to an idle engine now waits two cycles for its context
  (offer to load done 72 cycles at Zc 384, 70 before the context ports).
  Blocks queued behind a busy engine are not delayed.
- `wz_dispatch`, `wz_harq` and `wz_rr` drive their context slot, and `wz_out`
  its completion start, combinationally from inputs, which gives each a
  port-to-port path in its own layout, timed against both port budgets
  (`make synth` leaves +556.4 ps on the one of `wz_dispatch`).
- The arms of `row_of` and `elem_of` in `wz_rm` end in `return`, which
  Verilator 5.052 never counts as hit, so they stay open in the coverage
  report although they run. They carry no exclusion.
- The UCI decode path is not connected in `wz_top`: the system port arbiter
  has no UCI requesters, the APB page split does not decode the UCI page and
  the interrupt does not take the UCI causes. There are no UCI top-level
  tests, so none of the UCI targets (the HARQ-ACK case within 4,000 cycles,
  the largest case within 24,000, the UCI slot beside the uplink and downlink
  slots, `make faults` with UCI jobs) is measured. `wz_ucq`, `wz_pol_src`,
  `wz_pol_dec` and `wz_pol_out` have been run together only through their
  unit benches, each against stand-ins of its neighbours. The UCI side of the
  multiplexed PUSCH test (`dr19_uci_demux`) is checked in the model only.
- No mutant rows have been drawn from the UCI units, and `make synth` and
  `make pnr` do not cover them. `wz_pol_dec` alone has 143,971 cells in the
  flow's synthesis (RAM wrappers boxed, worst setup slack +1,151 ps before
  placement), far past the 40,000-cell layout budget. `wz_ucq`'s code
  parameter pipeline is kept to about one adder per stage by construction,
  without a timing run.
- `wz_pol_dec` elaborates only with 16 f and g units per path (`pol_pe`).
  List sizes 2 and 4 elaborate but have not been simulated. The selection
  property in its full form (at most eight survivors in rank order and every
  dropped candidate behind the last) is checked in the formal harness's
  random simulation only; the proof covers the rank of each slot.
- `wz_pol_cons` walks the whole reliability sequence for every block, so a
  block with N below 128 can wait up to about 130 cycles for its masks.
- The UCI job model reports ABORTED only when the abort ended the job early,
  while the interface specification and `wz_ucq` report it whenever an abort
  found the job. No top-level test compares the two yet.
- A descriptor-error job enters the ingress history of late tags with tag 0,
  and the model enters its descriptor's tag, so a late beat with either tag
  would be counted differently. No test drives this.
- `make slot`, `make faults`, `make synth` and `make fxp` (LDPC) were not
  rerun after this tree's changes to `wz_ingress` (the overrun discard and
  the late-tag history), `wz_jobq` (the same-base mask and the completion
  flags) and the ring modules now shared by `wz_jobq` and `wz_dlq`. Their rows
  name the commits they were measured on.
