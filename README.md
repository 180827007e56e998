# Wildspitze-LDPC

A 5G NR PUSCH decode subsystem in SystemVerilog. It takes demapped 8-bit LLRs
on an AXI4-Stream port and returns checked transport blocks. In between it
descrambles, rate-recovers, combines with the HARQ soft buffer and decodes on
two 384-lane layered offset min-sum engines, with one clock (384 MHz in the
ASAP7 reference flow), two AXI4 masters and APB4 registers.

```
             APB             m_axi_sys AR/R               m_axi_sys AW/W/B
              |                    |                              ^
        +-----v--------------------v--+  job table  +-------------+------------+
        | wz_jobq  registers, rings,  |------------>| wz_out  reorder buffer,  |
        |          validation         |  (by slot)  |  desegmentation, TB CRC  |
        +-----+-----------^-----------+             +-------------^------------+
              | request   | response                              | hard bits, results
        +-----v-----------+----+                       +-----------+-----------+
        | wz_seg  divider      |                       | wz_engine | wz_engine |
        +----------------------+                       +-----------+-----------+
 s_llr  +------------+   +-------+   +--------------+              ^
 ------>| wz_ingress |-->| wz_rr |-->| wz_dispatch  |--------------+
        +------------+   +-------+   | 4 soft bufs  |
                                     +------^-------+
                                            | prefill, write-back
                                     +------v-------+
                                     | wz_harq      |<----> m_axi_harq
                                     +--------------+
```

## Features

- Descriptor rings in memory with a doorbell, validation of every descriptor
  field with one status code per rule, and exactly one completion per
  descriptor in ring order.
- Both base graphs, every lifting size up to 384, Qm 1 to 8, 1 to 4 layers,
  RV0 to RV3, limited-buffer rate matching, CRC24A, CRC16 or no CRC.
- Gold-sequence descrambling at 16 LLRs per cycle behind a registered
  TREADY, stream policing (early TLAST, overrun, foreign tags, lost streams,
  inactivity timeout), saturation counts and a DTX metric per code block.
- Rate recovery at 16 LLRs per cycle in stream order with saturating
  accumulation, repetition included, so every Qm gives the reference model's
  result bit for bit.
- HARQ soft combining with header and per-line CRC-32 integrity checks, flush
  and combine modes, header reads ahead of line reads, and write-back of only
  the touched lines.
- Two decoder engines (one in the reduced configuration) with 1 to 32
  iterations, early termination by syndrome or by code-block CRC checked while
  the next iteration runs, and a per-job min-sum offset.
- Reorder buffer across the two engines, transport-block CRC check, hard-bit
  output, a 16-byte report per code block and a 32-byte completion record.

The interface is specified in `doc/interface.rst`, the register header is
`include/wz_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, file lists `rtl/wz.f` and `rtl/*/*.f` |
| `dv/model/` | Bit-exact Python reference model and vector generators |
| `dv/tb/`, `dv/bfm/` | Top-level testbench and bus-functional models |
| `dv/unit/` | Unit testbenches |
| `dv/mutants/` | Mutant table (deliberate test bugs) |
| `doc/` | Specification, architecture, unit notes, design review, verification |
| `syn/` | Elaboration check, synthesis and timing scripts, layout configuration and constraints |
| `dv/gl/`, `dv/macros/` | Gate-level checks and the simulation models of the ASAP7 RAM macros |
| `include/` | C register header |

## Running

The test command used by CI is

```
make ci
```

which runs `make lint`, `make elab`, `make test`, `make formal`,
`make coverage` and `make mutants`, about 21 minutes on eight cores. It needs Verilator 5.052,
slang, Yosys with `read_slang`, Python 3 with NumPy, SciPy and py3gpp 0.6.0
(`.ci/run` installs the Python packages). `make elab` reads the whole design
at full size. Other targets: `make slot`, `make faults`, `make fxp`,
`make synth` (about an hour), `make pnr` and `make gl`, which need the
OpenROAD flow in `$FLOW_HOME` and OpenSTA.

## Measured results

These are the figures of release 1.0. Each names the command that measured
it, and targets are the requirements' figures.

| Result | Target | Measured | Command |
|---|---|---|---|
| Slot time, worst of RV0 to RV3 (BG1 Zc 384, C = 141, 8 iterations, ET off, 100-cycle latency) | 172,800 cycles | 154,998 at RV2 (RV0 83,553, RV1 149,953, RV3 105,444) | `make slot` |
| Low-rate slot (BG1 Zc 384, QPSK, rate 0.1, C = 4, E about 3.2 times the buffer, flush) | 172,800 cycles | 23,698 | `make slot` |
| Fault handling, 2,000 jobs with one injected fault each | 99 % with the model's status within the specified completion bound | 1,999 of 2,000 (99.95 %), no neighbour difference; the miss is listed below | `make faults` |
| Fixed-point loss at 10 % BLER against the best py3gpp decoder option (normalized min-sum) | at most 0.3 dB worse | 0.08 dB (BG1 rate 1/3), 0.02 dB (BG2 rate 1/5), 0.08 dB (RV0 plus RV2), 2,000 blocks per point, run on a tree whose model files are identical to this one | `make fxp` |
| Top-level suite (random initial state, back-pressure, errors, resets, aborts, one-engine build) | all pass | 71 of 71 runs pass | `make test-top` |
| Unit testbenches (seg, jobq, crc, ingress, rr, harq, engine, out) | all pass | all pass (seg 400, jobq 658, crc 603, ingress 21, rr 615, harq 23, engine 112, out 35 checks), one listed HARQ rate case | `make test-unit` |
| Line and branch coverage of `rtl/` (Verilator coverage points) | 90 % | 98.6 % of line points, 98.5 % of branch points, 70 of 70 cover points | `make coverage` |
| Formal proofs (FIFO, bit packer, divider, buffer ownership) | all proved | 4 proofs hold (3 unbounded; buffer ownership with two engines bounded at depth 20, unbounded with one engine) | `make formal` |
| Mutants killed | 30, at most two waived | 28 killed, 2 waived (M20 unreachable, M31 equivalent) | `make mutants` |
| Decoder cycles per iteration, BG1 Zc 384, RV2 (28 active rows) and all columns | | 259 and 377, the same with CRC early termination | `dv/unit/engine/run.sh measure` |
| Rate recovery, Zc 384, with and without repetition, Qm 1 to 8 | 16 LLRs per cycle | 15.98 to 16.00 LLRs per cycle | `dv/unit/rr/run.sh` |
| HARQ prefill, R channel busy from the first header to the last line, 100-cycle latency | 90 % | 98.0 % at Zc 384, 90.8 % at Zc 64 (66-column priors), 87.3 % at Zc 64 with 24-column priors | `dv/unit/harq/run.sh` |
| Synthesis and slow-corner timing at full size, 2,604 ps, before placement | no negative slack, no input-to-output path at `wz_top` | every unit meets, worst +250 ps (`wz_rr`), no input-to-output path at `wz_top`; per unit below | `make synth` |
| Layout per unit, ASAP7, 2,604 ps, slow and fast corners | every unit routed, no DRC, no negative slack | `wz_crc`, `wz_seg` and `wz_ingress` routed with no DRC and positive slack at both corners; the other six units not routed (below) | `make pnr` |
| Gate-level reset release from X (Icarus, PDK cell models, whole design at 32 lanes) | every control output known | all 13 outputs known in each of the 64 cycles checked after release (TREADY, every AXI VALID and READY, PREADY, irq), 832 checks | `make gl` |
| Gate-level top-level test (Verilator, netlist of the whole design at 32 lanes, 414,309 cells with 92 RAM macros) | the model's vectors match | `small_zc` seed 1 passes | `make gl` |

Synthesis and timing per unit from `make synth` (Yosys and OpenSTA, ASAP7
RVT slow corner, 2,604 ps, before placement, RAM wrappers as black boxes with
the macro arcs). Each unit is synthesized on its own at full size. The top row
has both engines boxed with the arcs of their own port slacks.

| Unit | Cells | Worst setup slack | Worst path |
|---|---|---|---|
| `wz_engine` (384 lanes) | 603,905 | +485.4 ps | `wr_bank_q` to the column rotation register |
| `wz_top` (engines boxed) | 437,978 | +632.7 ps | `m_axi_sys` response to the done counter |
| `wz_dispatch` | 134,648 | +676.9 ps | engine read valid to write-back read ready |
| `wz_rr` | 92,853 | +250.0 ps | row queue count to `beat_ready_o` |
| `wz_harq` | 66,529 | +981.4 ps | job table to the same-base wait |
| `wz_out` | 63,908 | +725.9 ps | registers to completion start |
| `wz_jobq` | 49,433 | +680.2 ps | completion done to the done counter |
| `wz_ingress` | 32,976 | +908.4 ps | DTX threshold register to its product |
| `wz_seg` | 9,791 | +1,086.6 ps | request to the B register |

Layout per unit from `syn/run_pnr.sh` (the stock OpenROAD flow, ASAP7,
slow corner WC and fast corner BC, minimum and maximum delays on every port).
Each unit was run on its own call with `PNR_UNITS`, several side by side,
with `PNR_MAX_CELLS=100000` so that the larger units were placed too. The
detailed route of `wz_ingress` was killed for memory once and resumed from its
global route with the machine otherwise idle. Slacks of units that did not
finish are the flow's own figures at the last stage reached (WC, estimated
wires). Every unit was laid out from the RTL of this tree, except that the
`wz_harq` run predates the move of one assignment and one simulation-only
assertion, and the engine ran with a 2 um macro halo before the halo was
widened to 5 um.

| Unit | Size | Stage reached | Cells | WC setup / hold | BC setup / hold | DRC | Wire |
|---|---|---|---|---|---|---|---|
| `wz_crc` | full | routed | 2,603 | +1,228.8 / +66.2 ps | +1,526.0 / +28.2 ps | 0 | 11,958 um |
| `wz_seg` | full | routed | 11,691 | +1,092.5 / +39.7 ps | +1,485.0 / +26.9 ps | 0 | 39,260 um |
| `wz_ingress` | full | routed | 41,545 | +642.8 / +65.3 ps | +1,215.0 / +21.5 ps | 0 | 145,697 um |
| `wz_jobq` | full | global route, detailed route stopped by hand at 17.5 GB | 77,853 | +477.6 / +28.7 ps | | | |
| `wz_harq` | full | clock tree, global route congested | 85,836 | +649.7 / +20.0 ps | | | |
| `wz_out` | 32 lanes | clock tree, global route congested | 57,700 | +127.2 / +20.0 ps | | | |
| `wz_dispatch` | 32 lanes | placement, clock-tree hold repair at its buffer limit | 35,732 | +588.4 / +22.7 ps | | | |
| `wz_rr` | full | placement, stopped to free memory | 95,897 | -4.2 / +24.8 ps | | | |
| `wz_engine` | 32 lanes | placement, stopped to free memory | 102,217 | +263.9 / -6.9 ps (hold not yet repaired) | | | |

## Known issues

Each line is a missed target, a check not run or a weakness found, with its
reason.

- Layout is complete for `wz_crc`, `wz_seg` and `wz_ingress` only. Detailed
  routing in this flow needs about 350 MB per thousand cells (`wz_ingress`
  peaked at 14.9 GB with 41,545 cells, `wz_jobq` reached 17.5 GB a fifth of
  the way through its first pass with 77,853 cells), so on this 23 GB machine
  no unit much above 55,000 cells routes, and `wz_ingress` routed only with
  the machine otherwise idle. `wz_harq` and `wz_out` fail global routing with
  congestion. Their 9,000-bit port lists put pins two tracks apart on two
  layers per edge, and the die is sized from the ports. `wz_dispatch` stops in
  clock-tree hold repair at the flow's buffer limit after 7,241 hold buffers.
  Hold repair inserts thousands of buffers in every wide unit (9,786 for
  9,941 endpoints in `wz_jobq`, 10,891 in `wz_harq`), which also swells the
  routed cell counts. The likely cause, from the endpoint counts and not
  checked path by path, is that the port delays are set against the ideal
  clock while the flops see the propagated insertion delay, so every input
  that reaches a flop directly (the descriptor data into the job table, for
  one) looks early. Port delays that carry the expected insertion delay
  should remove most of them. `wz_rr` misses setup by 4.2 ps after
  placement, and it and the engine were stopped before global routing to
  free memory. A full
  layout needs units with narrower ports or a hierarchical floorplan of the
  top, and a larger machine.
- `make faults` misses one job of 2,000 (batch 43, seed 1043, job 4, a
  foreign-tag fault at the end of the job's stream). Its status and bytes
  match the model, but it completes 2,207 cycles after its input against its
  bound of 1,789. The foreign beat waits at the head of the input buffer while
  fetched jobs are validated (2,199 cycles here), as the interface
  specification requires, and the beat that closes job 4 is already inside
  the two-beat input buffer, so the campaign's close time falls before the
  wait. The completion bound does not allow for this wait, and the registered
  TREADY moved the measured close ahead of it.
- The gate-level top-level test runs at 32 lanes, the smallest configuration
  of the top, so only tests whose lifting sizes are at most 32 apply
  (`small_zc`). Its cell models are written from the Liberty functions and
  carry no timing. They are compared with the PDK's models on random stimulus,
  and the reset check uses the PDK's own models.
- Synthesis timing is before placement, with the RAM wrappers as black boxes
  carrying the macro arcs and the engines boxed at the top with arcs from
  their own port slacks. The 1,472-deep sign RAM has no matching macro and is
  timed as a register-to-register bound with the same arcs.
- The HARQ unit case `stream_zc64_24` keeps the R channel busy on 87.3 % of
  cycles, under 90 %. At Zc 64 each header holds one of the 32 read slots for
  a round trip, and with 15-column priors the four prefill contexts limit it
  further (about 73 % by hand calculation, not measured).
- Rate recovery runs below 16 LLRs per cycle at small lifting sizes when two
  rows meet at distance 0 or 1 (12.0 at Zc 36 and 10.1 at Zc 15, Qm 2), because
  the trailing row pops only after the row it waits for. The window between
  distances 17 and 64 is covered by an assertion and by reasoning, not by any
  stimulus.
- Two mutants are waived: M20 is unreachable for accepted jobs (a bounded
  check of 36 cycles, the unbounded proof did not finish in 40 minutes) and
  M31 is argued equivalent by reading the code, without an eqy proof.
- `wz_seg` takes 361 cycles per job and validation is one job at a time, which
  limits very short jobs.
- The engine keeps its four banks of finished check-node records in flops
  (4 x 6,912 bits at 384 lanes). They are a register bank read whole, not an
  inferred memory, but they are above the 4,096 bits that the layout flow
  accepts for one array and will need attention when the full engine is
  placed.
