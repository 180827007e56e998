# Wildspitze-LDPC

A 5G NR PUSCH decode and PDSCH encode subsystem in SystemVerilog. On the
uplink it takes demapped 8-bit LLRs on an AXI4-Stream port and returns checked
transport blocks. In between it descrambles, rate-recovers, combines with the
HARQ soft buffer and decodes on two 384-lane layered offset min-sum engines.
On the downlink it reads transport blocks from memory and writes their coded
bits back after CRC attachment, segmentation, LDPC encoding and rate matching.
Beside both it decodes polar-coded UCI (HARQ-ACK and CSI on the PUSCH) from
LLRs in memory with a CA-SCL list decoder of list size 8.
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
        +-----------+    +------------+    +------------+    +------------+
 APB -->| wz_ucq    |--->| wz_pol_src |--->| wz_pol_dec |--->| wz_pol_out |--> m_axi_sys
 page 3 | rings,    |    | LLR reads, |    | CA-SCL,    |    | payload    |
        | code      |    | DTX, rate  |    | list 8     |    | writes     |
        | parameters|    | recovery   |    +-----^------+    +------------+
        +-----------+    +-----+------+          | frozen and parity masks
                               +--------> wz_pol_cons (construction)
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
- The system port is shared by eight requesters (five for the uplink and
  downlink, three for UCI), each with its own AXI ID, with AR and AW by round
  robin per burst and W in AW order.
- Polar UCI decoding (`wz_uci`, APB page 3, system port requesters 5 to 7)
  with its own rings, four job slots and completions: code parameters and
  validation per TS 38.212 (N by section 5.3.1), one or two segments,
  CRC6 or CRC11, parity-check bits, code construction from the reliability
  sequence, LLR reads with a per-segment DTX test, rate recovery at about two
  LLRs per cycle (repetition, puncturing, shortening) into two ping-pong
  channel buffers, CA-SCL decoding with list 8 and bit-exact arithmetic, the
  best-path rule of the CRC, and byte-packed payload writes.

The interface is specified in `doc/interface.rst`, the register header is
`include/wz_regs.h`.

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

which runs `scripts/ci.sh`: `make lint`; the unit benches with coverage
instrumentation, with `make elab` and `make test-model` beside them; the
top-level suite with coverage instrumentation; the coverage check on the data
of those tests (`dv/cov/run.sh --reuse`); and `make mutants` with
`make formal` beside it. Every step runs to its end and prints its time. It needs
Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with NumPy, SciPy and
py3gpp 0.6.0 (`.ci/run` installs the Python packages, and ccache where it
can). Verilator's C++ is compiled through ccache where it is installed, and
the engine bench keeps the model's vectors under a hash of the model
sources, both in `build/`, so the mutant copies rebuild and regenerate only
what changed. `make elab` reads the whole design at full size. Other targets: `make test`, `make coverage` (runs the
suites again instrumented), `make slot`, `make uci-latency`, `make faults`, `make fxp`, `make fxp-uci`, `make synth`
(more than an hour), `make pnr` and `make gl`, which need the OpenROAD flow
in `$FLOW_HOME` and OpenSTA.

## Measured results

Each figure names the commit it was measured on where that is not the
tree's own, and the command that measured it. Targets are the requirements'
figures. The tree is not yet a release, because `make pnr` does not pass on
every unit. The `.ci/run` below ran on commit d985264; the commits after it
change documents and, in one commit, the engine bench's choice of abort point
(one enum for three flags), after which the engine bench passed again with
116 checks on its own.

| Result | Target | Measured | Command |
|---|---|---|---|
| Slot time, worst of RV0 to RV3 (BG1 Zc 384, C = 141, 8 iterations, ET off, 100-cycle latency) | 172,800 cycles | 154,989 at RV2 (RV0 83,544, RV1 149,950, RV3 105,429), on commit ef3bc3e, whose RTL equals this tree's | `make slot` |
| Low-rate slot (BG1 Zc 384, QPSK, rate 0.1, C = 4, E about 3.2 times the buffer, flush) | 172,800 cycles | 23,701, same run | `make slot` |
| Downlink slot (BG1 MCS 27, TBS 1,179,864, C = 141, G = 1,257,984, RV0, 100-cycle latency), from the first downlink descriptor read to the last downlink completion | 172,800 cycles | 79,883, same run | `make slot` |
| Downlink slot beside the uplink RV2 slot, each measured as above | both within 172,800 cycles | uplink 155,353, downlink 79,881, same run | `make slot` |
| UCI slot of 24 jobs (eight UEs, each HARQ-ACK A = 20 with E_UCI 1,024, CSI part 1 A = 64 with 2,048, CSI part 2 A = 400 with 4,096), beside the uplink RV2 slot and the downlink slot | all three within 172,800 cycles | UCI 86,781, uplink 155,359, downlink 79,881, same run | `make slot` |
| Fault handling, 2,000 jobs with one injected fault each (1,600 uplink, 400 UCI) | 99 % with the model's status within the specified completion bound | 1,998 of 2,000 (99.90 %), every UCI job within its bound, no neighbour difference, on commit c9d59c4, whose RTL equals this tree's (the later model changes concern HARQ write errors and reserved meta words, which the campaign does not inject); the two misses are listed below | `make faults` |
| Fixed-point loss at 10 % BLER against the best py3gpp decoder option (normalized min-sum) | at most 0.3 dB worse | 0.08 dB (BG1 rate 1/3), 0.02 dB (BG2 rate 1/5), 0.08 dB (RV0 plus RV2), 2,000 blocks per point, not rerun on this tree, whose decoder model files are unchanged since that run | `make fxp` |
| UCI fixed-point loss at 10 % BLER against the model's floating-point CA-SCL, list 8 (A = 12 with E = 256, A = 64 with 2,048, A = 400 with 4,096), input at 4 LSBs per LLR unit | at most 0.3 dB | 0.03, 0.09 and 0.08 dB, 2,000 blocks per sweep point after a 200-block pilot, on commit 369df3e, resuming 180 finished chunks (the DTX cases and part of the pilot) of a run on commit 9cfe328 whose decoding model is the same, 2 h 40 min on three processes beside other work; the decoder model files are unchanged since | `make fxp-uci` |
| UCI DTX false successes on noise-only blocks, 2,000 per case, magnitude test off | near the CRC's rate (1 in 64 for CRC6, about 1 in 256 for CRC11 over eight paths) | CRC6 35 and 37 of 2,000 (A = 12, 16), CRC11 8 and 12 of 2,000 (A = 20, 400), each inside the binomial band at the CRC's rate, on commit 9cfe328 | `make fxp-uci FXP_UCI_FLAGS="--configs= --resume"` |
| Top-level suite (uplink, downlink and UCI, random initial state, back-pressure, errors, resets, aborts, one-engine build) | all pass | 149 of 149 runs pass (19 downlink, 26 UCI, 4 on the one-engine build), instrumented, in `.ci/run` on a clean clone of d985264 (478 s) | `make test-top` |
| Top-level UCI tests (every mode and N, segmentation, DTX, list ties, low SNR, validation, errors, aborts at each stage, reset, UCI on a PUSCH, beside uplink and downlink jobs) | all pass | 26 runs of 21 `uci_*` tests pass, part of the suite above | `dv/tb/run_top.sh uci_NAME SEED` |
| UCI HARQ-ACK job alone, A = 20 and E_UCI = 1,024, 100-cycle memory, first descriptor read to completion response | within 4,000 cycles | 1,731 cycles (1,307 for A = 12 with E_UCI 256), in `make slot` on commit ef3bc3e, and the same on 483f98e in `make slot` and `make uci-latency` | `make uci-latency` |
| Largest UCI job alone, A = 1,706 and E_UCI = 16,384, measured as above | within 24,000 cycles | 15,766 cycles, same runs | `make uci-latency` |
| Unit testbenches (20 bench scripts, the rate recovery one with the dispatch bench too) | all pass | 430,204 checks pass in `.ci/run` on d985264 (seg 400, jobq 888, crc 603, ingress 28, rr 615, harq 26, engine 116, out 35, dlq 10,702, enc 111, rm 77, sys_arb 12, dl_bfm 24, uci_bfm 42, pol_cons 405, pol_src 340, pol_out 9,614, ucq 399,607, pol_dec 6,441 with list sizes 8, 4 and 2, uci 118), one listed HARQ rate case | `make test-unit` |
| Reference model and its py3gpp cross-checks, uplink, downlink and UCI | all pass | 111 of 111, in `.ci/run` on d985264 | `make test-model` |
| Line and branch coverage of `rtl/` (Verilator coverage points), cover points of the test plan | 90 %, every cover point hit | 98.9 % of line points (3,082 of 3,117), 97.9 % of branch points (2,283 of 2,333), 115 of 115 cover points (24 of them UCI), 12 anchored exclusions with reasons, on the data of the `.ci/run` test run on d985264 | `make ci` (coverage on the data of its test run) |
| Formal proofs (FIFO, bit packer, divider, buffer ownership, same-base mask, system port arbiter with three and with eight requesters, polar 16-to-8 selection and path pointers) | all proved | 11 proofs hold (buffer ownership with two engines bounded at depth 20, unbounded with one engine, the others unbounded), the cover run of the dispatch harness passes and the harnesses pass 3 random simulations, 15 passed, in `.ci/run` on d985264 (851 s with the proofs side by side, beside the mutants) | `make formal` |
| Mutants (55 rows, deliberate test bugs, 16 of them from the UCI units; M31 left the table with its line) | 30 faults, each survivor killed by a new test or proved equivalent, at most two waived | 51 killed, 1 waived (M20 unreachable for accepted jobs), 3 proved equivalent by SymbiYosys (M42, M51, M55), in `.ci/run` on d985264 (922 s) | `make mutants` |
| Decoder cycles per iteration, BG1 Zc 384, RV2 (28 active rows) and all columns | | 259 and 377, the same with CRC early termination | `dv/unit/engine/run.sh measure` |
| Rate recovery, Zc 384, with and without repetition, Qm 1 to 8 | 16 LLRs per cycle | 15.98 to 16.00 LLRs per cycle | `dv/unit/rr/run.sh` |
| Downlink rate matching, merge rate while a job runs | 16 coded bits per cycle at Zc 16 and above | 15.96 at Zc 384 Qm 8 (10 blocks), 15.09 to 15.61 at Zc 16, 7.72 at Zc 8 | `dv/unit/rm/run.sh` |
| HARQ prefill, R channel busy from the first header to the last line, 100-cycle latency | 90 % | 98.0 % at Zc 384, 90.8 % at Zc 64 (66-column priors), 87.3 % at Zc 64 with 24-column priors | `dv/unit/harq/run.sh` |
| UCI rate recovery (`wz_pol_src`), one block after another, 100-cycle latency | at least 1 LLR per cycle | 1.976 to 1.997 LLRs per cycle on repetition blocks with E_r of 1,024 and more, 1.987 over all filled blocks, on the branch commit merged in 50f2bd5 | `dv/unit/pol_src/run.sh` |
| UCI decoder cycles per block, hand-over to the last output word, no stalls (unit bench, not the end-to-end targets) | | 142 (N 32, K 18), 764 (N 256, K 31), 3,006 (N 1,024, K 75), 5,606 (N 1,024, K 864), 6,130 (N 1,024, K 1,023) | `dv/unit/pol_dec/run.sh` |
| UCI code construction, request to masks | | at most 135 cycles | `dv/unit/pol_cons/run.sh` |
| Synthesis and slow-corner timing at full size, 2,604 ps, before placement | no negative slack, no input-to-output path at `wz_top` or `wz_engine` | every unit meets on commit 483f98e, worst +468.6 ps (`wz_sys_arb`), no input-to-output path at `wz_engine`, and `wz_top` with the UCI path at +472.8 ps with no input-to-output path; `wz_ingress` again on ef3bc3e at +840.3 ps; per unit below | `make synth` |
| Layout per unit, ASAP7, 2,604 ps, slow and fast corners | every unit routed, no DRC, no negative slack | `wz_crc`, `wz_seg`, `wz_sys_arb`, `wz_ucq`, `wz_pol_src`, `wz_pol_chbuf` and `wz_pol_out` routed with no DRC and positive slack at both corners; `wz_jobq` and `wz_enc_src` passed global routing and were killed in detailed routing for memory, `wz_dlq` stopped in detailed routing; the other units not laid out whole on this RTL; `wz_engine`, `wz_rr`, `wz_harq`, `wz_rm`, `wz_jobq`, `wz_out` and `wz_pol_dec` split into sub-units, every one within the 40,000-cell budget, of which `wz_ldpc_ctl`, `wz_rr_rest`, `wz_rr_rmw`, `wz_jobq_regs`, `wz_rm_row`, `wz_jobq_hmask`, `wz_out_cmpl` and `wz_rr_row` are routed with no DRC and positive slack at both corners and the others not laid out (below) | `make pnr` |
| Gate-level checks at 32 lanes | every control output known after reset from X, the top-level tests pass on the netlist | on ef3bc3e, with the UCI path in the netlist (790,747 cells at 32 lanes): cell models 192 of 192 match the PDK's, reset check 832 of 832 (13 control outputs in each of 64 cycles), `small_zc`, `dl_zc2` and `uci_n32` pass on the netlist, 1,027 passed in all, in 71 minutes beside a layout and other runs; the RTL has changed since in the completion writer of the downlink and UCI rings and the downlink write stage, which the netlist does not have | `make gl` |

`.ci/run` on a clean clone of commit d985264 passed in 30 minutes 11 seconds on eight
cores, beside a layout (`wz_pol_out`, up to eight threads in detailed
routing). `make ci` printed lint 17 s, unit benches 378 s (with elab 206 s
and the model tests 145 s beside them), top-level suite 478 s, coverage
12 s, and mutants 922 s (with formal 851 s beside them).

Synthesis and timing per unit from `make synth` on commit 483f98e (Yosys and
OpenSTA, ASAP7 RVT slow corner, 2,604 ps, before placement, RAM wrappers as
black boxes with the macro arcs), except `wz_ingress`, synthesized again on
ef3bc3e, whose RTL equals this tree's. Since 483f98e the RTL changed in
`wz_ingress` (stream policing) and in the decoder control (`wz_ldpc_ctl` and
`wz_ldpc_term`, one term of the ABORTED flag each); `wz_engine` and `wz_top`
were not synthesized again after that change. Each unit is synthesized on its own at full size. The top row has
both engines boxed with the arcs of their own port slacks. Port bits count
every port of the unit. Apart from the data buses (LLR beats, soft-buffer
words, engine load and readout, the AXI and APB structs), no consumer of the
job context carries more than about 1,000 port bits, and wz_jobq carries the
sum of the context ports.

| Unit | Cells | Port bits | Worst setup slack | Worst path |
|---|---|---|---|---|
| `wz_engine` (384 lanes) | 602,634 | 4,046 | +593.2 ps | `wr_bank_q` to the column rotation register |
| `wz_top` (engines boxed) | 773,132 | 1,410 | +472.8 ps | rate matcher context register to a row queue |
| `wz_dispatch` | 134,072 | 8,417 | +556.4 ps | context port to the context slot (port to port) |
| `wz_rr` | 88,174 | 1,438 | +530.5 ps | context port to the repetition flag |
| `wz_jobq` | 58,140 | 2,664 | +674.1 ps | completion done to the done counter |
| `wz_rm` | 62,035 | 1,322 | +590.6 ps | row phase to a row queue |
| `wz_out` | 61,592 | 2,016 | +682.3 ps | registers to completion start (port to port) |
| `wz_harq` | 59,082 | 1,776 | +970.2 ps | prefill request to the context slot (port to port) |
| `wz_enc` | 36,570 | 950 | +1,092.8 ps | context port to the parity span register |
| `wz_enc_src` | 33,026 | 1,025 | +830.1 ps | system port ready to the held read count |
| `wz_ingress` | 29,732 | 1,040 | +840.3 ps | register port to the DTX threshold product |
| `wz_dlq` | 26,106 | 1,869 | +596.4 ps | write response to the ring done counter |
| `wz_seg` | 9,791 | 577 | +1,086.6 ps | request to the B register |
| `wz_sys_arb` (eight requesters) | 9,511 | 4,052 | +468.6 ps | requester request to requester response (port to port) |
| `wz_pol_dec` | 143,971 | 595 | +1,150.9 ps | stage-1 LLR pointer to a path metric |
| `wz_ucq` | 14,736 | 824 | +929.1 ps | write response valid to the ring done counter |
| `wz_pol_out` | 13,613 | 778 | +1,237.4 ps | done queue read pointer to `done_o` |
| `wz_pol_src` | 12,006 | 886 | +769.2 ps | DTX threshold port to its product with E_r |
| `wz_pol_cons` | 11,033 | 120 | +996.0 ps | code length to the puncturing limit register |
| `wz_pol_chbuf` | 7,775 | 183 | +900.5 ps | buffer select to the bank write data |

The port bits include the data buses: the soft-buffer words and engine load
data of `wz_dispatch` (two 3,072-bit engine ports), the engine's load and
readout words, the AXI structs of `wz_jobq`, `wz_out`, `wz_harq`, `wz_dlq`,
`wz_enc_src`, `wz_rm` and `wz_sys_arb` (five requester ports), and the LLR
beats of `wz_ingress` and `wz_rr`. `wz_jobq` also carries the sum of the
context ports of every consumer.

Layout per unit from `syn/run_pnr.sh` (the stock OpenROAD flow, ASAP7, slow
corner WC and fast corner BC, minimum and maximum delays on every port). Units
were run several side by side, each from a worktree of the commit named in its
row. The whole `wz_jobq` ran beside small unit benches and the small
sub-units only. A row whose commit reads *earlier* was run on a commit that
is not kept in this history; the row and the text below give its settings.

Since the rows marked *earlier*, the port delays are taken from the clock pins of the
unit's own flops, which stand for the neighbouring flops on the same tree
(`syn/constraints.sdc`). The port clock so carries the unit's own insertion
delay at each corner. Right after clock-tree synthesis, before hold repair,
`syn/port_clock.tcl` moves the inputs to the earliest sink and the outputs to
the latest, the worse side for hold at each, and records both arrivals
(`port_clock.txt` in the layout's build folder, shown by
`scripts/pnr_report.py`). Port setup is then optimistic by at most the unit's
own skew. The rows on earlier commits had the port delays against a virtual
clock with a fixed 350 ps of insertion delay. The earliest sink at the fast
corner and the latest at the slow corner were 43.9 and 92.8 ps in
`wz_jobq_hmask`, 71.7 and 155.1 ps in `wz_out_cmpl`, 74.5 and 158.4 ps in
`wz_rr_row`, and 105.9 and 205.2 ps in `wz_rr_rmw`.

Hold is repaired to 20 ps (`HOLD_SLACK_MARGIN` in `syn/config.mk`). In the
*earlier* rows of `wz_jobq_hmask`, `wz_out_cmpl`, `wz_rr_row` and the first
of `wz_rr_rmw` it was 40 ps. With 40 ps, `wz_rr_rmw` stopped at the repair's buffer limit after
1,672 buffers on 1,147 paths between its own flops whose hold was already met
(worst +14.6 ps before repair, +39.6 ps at the stop). Its second row ran with
20 ps given on the command line (`PNR_FLOW_ARGS="HOLD_SLACK_MARGIN=20"`),
the value this tree sets. The other three *earlier* rows have not been rerun
at 20 ps.

The flow's hold repair has no corner setting and works at the worst corner,
the fast one. The fast-corner miss of `wz_out_cmpl` on 4ce9083 had two
causes. The fixed 350 ps stood against a tree of about 65 ps at the fast
corner, so the outputs had to be held back by up to about 130 ps there with
chains of hold buffers, and the routed parasitics took 18 to 23 ps of
fast-corner hold slack from the global-routing estimate on the three
sub-units repaired to 20 ps. In the *earlier* row the outputs of `wz_out_cmpl` have
+173.8 ps of fast-corner hold slack routed and its 155 hold buffers all went
in after clock-tree synthesis. With the port delays from their own sinks,
routing took 3.2 to 4.1 ps of hold slack from the global-routing estimate
(`wz_jobq_hmask` +48.9 to +44.8 ps, `wz_out_cmpl` +41.0 to +37.8 ps,
`wz_rr_row` +42.5 to +39.0 ps), which the 20 ps margin covers.

| Unit | Size | Commit | Stage reached | Cells | WC setup / hold | BC setup / hold | DRC | Hold buffers |
|---|---|---|---|---|---|---|---|---|
| `wz_crc` | full | 646c0f3 | routed | 2,605 | +1,226.8 / +61.2 ps | +1,523.9 / +28.4 ps | 0 | 0 |
| `wz_seg` | full | 646c0f3 | routed | 11,697 | +1,087.1 / +32.7 ps | +1,483.6 / +27.1 ps | 0 | 192 |
| `wz_sys_arb` | full | d3aad6b | routed | 9,557 | +408.3 / +39.6 ps | +729.7 / +41.5 ps | 0 | 129 |
| `wz_jobq` | full | 57c8c2c | detailed route, stopped by hand in its second pass after 1 h 32 min with 18,132 violations, 21.6 GB peak | 68,961 | +463.8 / +24.3 ps after global route | | | 0 |
| `wz_jobq_regs` (sub-unit) | full | 4ce9083 | routed | 5,074 | +676.7 / +72.3 ps | +850.9 / +2.6 ps | 0 | 219 |
| `wz_out_cmpl` (sub-unit) | full | 4ce9083 | routed, fast-corner hold missed | 4,897 | +424.5 / +71.1 ps | +730.4 / -2.4 ps | 0 | 213 |
| `wz_out_cmpl` (sub-unit) | full | *earlier*, hold margin 40 ps | routed | 3,614 | +473.1 / +94.2 ps | +752.5 / +37.8 ps | 0 | 155 |
| `wz_rm_row` (sub-unit, 8 instances) | full | 4ce9083 | routed | 5,918 | +551.5 / +73.1 ps | +1,022.8 / +3.6 ps | 0 | 313 |
| `wz_jobq_hmask` (sub-unit) | full | 4ce9083 | clock-tree hold repair stopped at the buffer limit, -52.3 ps left on its outputs | 618 after placement | +803.5 / +35.4 ps after placement | | | 132 |
| `wz_jobq_hmask` (sub-unit) | full | *earlier*, hold margin 40 ps | routed | 642 | +804.7 / +106.3 ps | +905.8 / +44.8 ps | 0 | 8 |
| `wz_rr_row` (sub-unit, 8 instances) | full | 4ce9083 | clock-tree hold repair stopped at the buffer limit, -19.4 ps left on its outputs | | | | | 1,099 |
| `wz_rr_row` (sub-unit, 8 instances) | full | *earlier*, hold margin 40 ps | routed | 5,484 | +508.0 / +93.9 ps | +1,194.7 / +39.0 ps | 0 | 8 |
| `wz_rr_rmw` (sub-unit) | full | *earlier*, hold margin 40 ps | clock-tree hold repair to 40 ps stopped at the buffer limit, hold met (+39.6 ps) | 8,169 after placement | +1,097.6 / +24.8 ps after placement | | | 1,672 |
| `wz_rr_rmw` (sub-unit) | full | *earlier*, hold margin 20 ps | detailed route, stopped by hand for time at the start of its third pass with 122 violations | 8,382 | +1,074.5 / +20.6 ps after global route, worst of both corners | | | 24 |
| `wz_rr_rmw` (sub-unit) | full | 1d15a28 | routed | 8,382 | +1,104.9 / +51.2 ps | +1,463.1 / +18.7 ps | 0 | 24 |
| `wz_rr_rows_rest` (sub-unit) | full | 1d15a28 | global placement, stopped by hand for time after 17 minutes | 16,916 after synthesis | -227.8 ps setup at floorplan, before placement, worst of both corners | | | |
| `wz_ldpc_ctl` (sub-unit) | full, RO_DEPTH 24 | 369df3e, fixed 350 ps port latency | detailed route, stopped unfinished in its third pass (5,318 violations after the second) | 39,725 | +48.6 / +19.8 ps after global route, worst of both corners | | | 133 |
| `wz_ldpc_ctl` (sub-unit) | full, RO_DEPTH 24 | 483f98e, 30 % utilization | routed | 39,029 | +119.5 / +61.0 ps | +1,408.4 / +23.1 ps | 0 | 4 |
| `wz_rr_rest` (sub-unit, remaining top of `wz_rr`) | full | 69a2d58 | routed | 36,866 | +142.9 / +79.3 ps | +876.2 / +32.3 ps | 0 | 0 |
| `wz_ucq` | full | 1d15a28 | routed | 18,840 | +977.4 / +64.4 ps | +1,401.9 / +24.6 ps | 0 | 0 |
| `wz_pol_out` | full | 1d15a28 | routed | 14,803 | +804.0 / +70.4 ps | +1,278.1 / +26.4 ps | 0 | 0 |
| `wz_pol_src` | full | *earlier* | detailed route, first pass, stopped unfinished | 13,649 | +670.3 / +31.8 ps after global route, worst of both corners | | | 10 |
| `wz_pol_src` | full | 2cb4036 | routed | 13,649 | +707.2 / +73.9 ps | +1,290.1 / +22.4 ps | 0 | 10 |
| `wz_pol_chbuf` | full | *earlier* | macro placement failed (MPL-0065, the movable cells do not fit in the macro placement area) | 10,586 after floorplan | | | | |
| `wz_pol_chbuf` | full | 2cb4036, 20 % utilization | routed | 16,877 | +227.1 / +91.8 ps | +987.0 / +37.5 ps | 0 | 691 |
| `wz_dlq` | full | 82c719b | detailed route, first pass, stopped unfinished | 36,939 | +366.7 / +19.4 ps after global route | | | 645 |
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
(maximum 30 % of the period, from the clock of the unit's own sinks).
`PNR_UNITS` takes a unit, which runs all of its sub-units, or single
sub-units. `scripts/pnr_report.py` prints the rows of the sub-units
under their unit, which counts as laid out only when every sub-unit is.
`PNR_SYNTH_ONLY=1` stops each layout after synthesis and the size check, and
`scripts/pnr_report.py --plan` lists the synthesized size of every sub-unit,
and of every whole unit synthesized in the build folder, against the budget.

The sub-units below have been synthesized for layout with the flow's synthesis
step (`PNR_SYNTH_ONLY=1`, one or two at a time, on the RTL of commit
57c8c2c). The rows of `wz_ldpc_cnu`, `wz_ldpc_dp_rest`, `wz_rr_rows_rest`,
`wz_rr_rest`, `wz_jobq_entry`, `wz_jobq_table_rest` and `wz_jobq_rest` come
from the split RTL, synthesized one at a time on commit 483f98e. Of them,
`wz_ldpc_ctl`, `wz_rr_rest`, `wz_rr_rmw`, `wz_jobq_regs`, `wz_out_cmpl`,
`wz_rm_row`, `wz_jobq_hmask` and `wz_rr_row` have been laid out (layout table
above), and
the others have not been placed. Cells and port bits are those of the flow's
synthesis report. The instances of a sub-unit in its unit share one layout.

| Unit | Sub-unit | Size | Instances | Cells | Port bits | Budget |
|---|---|---|---|---|---|---|
| `wz_engine` | `wz_ldpc_ctl` | full | 1 | 36,612 | 772 | fits |
| | `wz_ldpc_cnu` | 32 lanes | 1 | 23,317 | 1,559 | fits |
| | `wz_ldpc_dp` without `wz_ldpc_cnu` (`wz_ldpc_dp_rest`) | 32 lanes | 1 | 25,624 | 2,077 | fits |
| | `wz_crc` | full | 1 | 2,252 | 159 | fits |
| | remaining top (`wz_engine_rest`) | 32 lanes | 1 | 10,882 | 2,675 | fits |
| `wz_rr` | `wz_rr_row` | full | 8 | 4,479 | 784 | fits |
| | `wz_rr_rows` without its rows (`wz_rr_rows_rest`) | full | 1 | 16,914 | 8,052 | fits |
| | `wz_rr_rmw` | full | 1 | 7,092 | 839 | fits |
| | remaining top (`wz_rr_rest`) | full | 1 | 35,303 | 4,069 | fits |
| `wz_harq` | `wz_harq_pf` | full | 1 | 17,723 | 943 | fits |
| | `wz_harq_wb` | full | 1 | 33,925 | 1,127 | fits |
| | remaining top (`wz_harq_rest`) | full | 1 | 8,629 | 3,842 | fits |
| `wz_rm` | `wz_rm_row` | full | 8 | 3,714 | 304 | fits |
| | `wz_rm_wr` | full | 1 | 28,481 | 552 | fits |
| | remaining top (`wz_rm_rest`) | full | 1 | 14,604 | 4,288 | fits |
| `wz_jobq` | `wz_jobq_regs` | full | 1 | 2,081 | 347 | fits |
| | `wz_jobq_hmask` | full | 1 | 440 | 126 | fits |
| | `wz_jobq_entry` | full | 8 | 4,259 | 1,622 | fits |
| | `wz_jobq_table` without its entries (`wz_jobq_table_rest`) | full | 1 | 34,165 | 15,547 | fits |
| | remaining top (`wz_jobq_rest`) | full | 1 | 7,362 | 5,718 | fits |
| `wz_out` | `wz_out_rob` | full | 1 | 10,812 | 1,652 | fits |
| | `wz_out_wr` | full | 1 | 25,932 | 1,166 | fits |
| | `wz_out_cmpl` | full | 1 | 2,592 | 667 | fits |
| | remaining top (`wz_out_rest`) | full | 1 | 28,738 | 5,495 | fits |

The engine's `wz_crc` is the same layout as the unit `wz_crc` in the table
before. Three sub-units were past the budget before the RTL was split further
(on commit 369df3e): `wz_ldpc_dp` at 32 lanes with 47,226 cells, the remaining
top of `wz_rr` with 51,528 and that of `wz_jobq` with 60,483. The check-node
unit of the datapath is now `wz_ldpc_cnu`, the row streams and word selection
of rate recovery are `wz_rr_rows`, and the job table is `wz_jobq_table` with
one `wz_jobq_entry` per slot. A child with children of its own is laid out
like a unit, with those children cut out. Cutting out the table entries and
the row queues turns their outputs into ports, so `wz_jobq_table_rest` and
`wz_rr_rows_rest` have many port bits for their cells, and their dies will be
sized by the pins.

## Known issues

Each line is a missed target, a check not run or a weakness found, with its
reason.

- Layout is complete for `wz_crc`, `wz_seg`, `wz_sys_arb`, `wz_ucq`, `wz_pol_src`, `wz_pol_chbuf` and `wz_pol_out` only, so this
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
  for layout by sub-unit (`syn/pnr_split.txt`), and so is `wz_pol_dec`. With
  the port delays from their own clock sinks, `wz_jobq_hmask`, `wz_out_cmpl`
  and `wz_rr_row` are routed with no DRC and positive slack at both corners
  (layout table), with hold repaired to 40 ps, which stopped `wz_rr_rmw` at
  the buffer limit. The tree repairs to 20 ps, and those three have not been
  rerun with it. `wz_rr_rmw` at 20 ps passed both hold repairs with 24 buffers
  and was stopped by hand in detailed routing for time; run again on
  1d15a28 with the same settings it routed with no DRC and positive slack at
  both corners in 16 minutes (BC hold +18.7 ps, under the 20 ps repair
  margin but positive).
  `wz_jobq_regs` (5,074 cells, WC +676.7 / +72.3 ps, BC +850.9 / +2.6 ps) and
  `wz_rm_row` were routed clean on commit 4ce9083 with the fixed 350 ps port
  latency and have not been rerun. Since the splits of `wz_rr`, `wz_jobq` and
  the decoder datapath, every sub-unit is within the 40,000-cell budget, but
  of the new ones `wz_rr_rest` has been routed, and `wz_rr_rows_rest` was
  started and stopped by hand in global placement for time (its die is sized
  by its 8,052 port bits, and setup stood at -227.8 ps at floorplan, before
  placement). `wz_rr_rest`, at its first attempt, alone on the machine
  apart from unit benches, top-level runs and single-thread synthesis,
  routed with no DRC and positive slack at both corners and no hold buffer,
  in 103 minutes (layout table). `wz_ldpc_cnu`, `wz_ldpc_dp_rest`,
  `wz_jobq_entry`, `wz_jobq_table_rest` and `wz_jobq_rest` have not been
  placed. `wz_jobq_table_rest` has 15,547 port bits for 34,165 cells, so
  its die will be sized by its pins. `wz_ldpc_ctl` was stopped unfinished in
  detailed routing at its first attempt (fixed 350 ps port latency, 40 % core
  utilization, WC setup +48.6 ps after global route); the second, with the
  port delays from its own sinks and 30 % utilization (now the script's
  setting for it), routed with no DRC and positive slack at both corners
  (layout table). That layout is of commit 483f98e. The decoder control has
  changed since in one term of its result's ABORTED flag, and was not laid
  out again. The other sub-units are synthesized only.
- The rate matcher's write beat FIFO (32 beats of 144 bits, 4,608 bits) is in
  flops, past the 4,096 bits that the layout flow accepts for one array, so
  `syn/run_pnr.sh` raises the flow's check to 4,608 bits for `wz_rm`. Without
  that, the flow's synthesis of `wz_rm_wr` stopped at the check.
- The runs of `wz_crc`, `wz_seg`, `wz_sys_arb` and `wz_enc_src` used the
  first form of the port latency, an ideal latency that the flow drops when it
  propagates the clock. With the fixed 350 ps source latency that followed,
  the whole `wz_jobq` needed no hold buffer (8,599 with the first form). No
  unit has been laid out whole with the port delays from its own clock sinks,
  which the *earlier* sub-unit rows use. The `wz_sys_arb` run
  predates the gating of its response READY in reset, and the `wz_enc_src`
  run the stop of payload reads after an error beat.
- `make ci` took 30 minutes on eight cores in the `.ci/run` above, beside a
  layout, against about 30 wanted; a clean-clone run of 2cb4036 with only
  one synthesis process beside it took 22 minutes. It had taken 77 minutes on a loaded machine before three
  changes: the top-level runs held their build lock through their whole
  simulation, so the suite's simulations ran one at a time (1,295 s for the
  suite in a clean-clone run of f85eeca, stopped after its coverage step, and
  368 s with the lock released); the one-core steps now run beside the
  busy ones; and the mutant copies compile through ccache and reuse the
  engine bench's model vectors. On a machine with two cores it will take
  several times as long; that was not measured.
- The gate-level top-level test runs at 32 lanes, the smallest configuration
  of the top, so only tests whose lifting sizes are at most 32 apply
  (`small_zc` on the uplink and `dl_zc2` on the downlink, beside `uci_n32`,
  which the lane count does not limit). Its cell models are written from the Liberty functions and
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
  way (batch 43, seed 1043, job 4, 2,184 cycles against a bound of 1,789).
- The uplink completion bound does not allow for UCI traffic on the shared
  system port. With four UCI jobs in every batch of the campaign, one
  `lost_stream` job finished 34 cycles past its bound with the right status
  and bytes (batch 13, seed 1013, job 15, 2,777 cycles against 2,743), the
  second miss of `make faults`.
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
  check of 36 cycles, the unbounded proof did not finish in 40 minutes). M42,
  M51 and M55 are proved equivalent by SymbiYosys. M31 (waived, argued equivalent by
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
- An aborted UCI job writes n or n + 1 segments for n segments whose LLR
  reads had started when UCI_ABORT is written, as specified, so its exact
  segment count is timing-dependent. The tests check the window.
- A downlink job aborted while one block is read, whose payload reader has
  already had an error response for a beat of a later block (it reads up to
  128 beats ahead), ends with ABORTED, and DL_IRQ_STATUS.PAYLOAD_ERR is not
  set, because the failed beat is dropped with the rest of the read. The
  model gives PAYLOAD_ERR when the abort stops at the failed block. Found by
  reading the RTL; no test combines an abort with a payload error.
- A downlink job aborted before its payload read starts may still issue one
  payload read burst (the read starts one cycle before the abort is looked
  at). The specification does not forbid it and the testbench does not check
  the reads of aborted jobs. Found by reading, not confirmed in simulation.
- `uci_pusch_demux` places HARQ-ACK on the PUSCH only. The multiplexer model
  does not place CSI part 1 or part 2.
- The gate-level run (`make gl`) is of commit ef3bc3e, before the changes to
  the completion writer of the downlink and UCI rings and to the downlink
  write stage.
- Of the UCI units `wz_ucq`, `wz_pol_src`, `wz_pol_chbuf` and `wz_pol_out` are laid out.
  `wz_pol_src` and `wz_pol_chbuf` each routed with no DRC and positive slack
  at both corners at its second attempt (layout table). The first of `wz_pol_src` was stopped unfinished in
  detailed routing; the first of `wz_pol_chbuf` failed macro placement,
  because at 40 % its die left no room for its cells beside the RAM macros,
  and it routed at 20 % (now the script's setting for it), with 691 hold
  buffers. `wz_ucq` routed at its first attempt with no DRC, positive
  slack at both corners and no hold buffer (18,840 cells, 38 minutes), and
  so did `wz_pol_out` (14,803 cells, 32 minutes). `wz_pol_cons` has not been
  laid out on this RTL.
  `wz_pol_dec` (143,971 cells) is set up by
  sub-unit, with its LLR unit `wz_pol_llr` at list size 2, because at list
  size 8 it alone has 153,903 cells and at list size 4 still 40,051 without
  its banks; its datapath would need a split by lanes to be laid out at list
  size 8. The other five UCI units fit whole (largest `wz_pol_cons`, 34,141
  cells in the flow's synthesis against 11,033 in `make synth`, probably from
  a different mapping of its constant tables, not investigated).
- `wz_pol_dec` elaborates only with 16 f and g units per path (`pol_pe`).
  The unit bench runs list sizes 8, 4 and 2 against the model, and the top
  runs list size 8 only. The selection
  property in its full form (at most eight survivors in rank order and every
  dropped candidate behind the last) is checked in the formal harness's
  random simulation only; the proof covers the rank of each slot.
- `wz_pol_cons` walks the whole reliability sequence for every block, so a
  block with N below 128 can wait up to about 130 cycles for its masks.
- `make synth` ran on commit 483f98e for every unit, `wz_top` with the UCI
  path in 58 minutes. The later change to the ABORTED flag in the decoder
  control has not been synthesized in `wz_engine` or `wz_top`.
