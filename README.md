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

Each figure names the command that measured it. Targets are the
requirements' figures.

| Result | Target | Measured | Command |
|---|---|---|---|
| Slot time, worst of RV0 to RV3 (BG1 Zc 384, C = 141, 8 iterations, ET off, 100-cycle latency) | 172,800 cycles | 154,998 at RV2 (RV0 83,553, RV1 149,953, RV3 105,444) | `make slot` |
| Low-rate slot (BG1 Zc 384, QPSK, rate 0.1, C = 4, E about 3.2 times the buffer, flush) | 172,800 cycles | 23,698 | `make slot` |
| Fault handling, 2,000 jobs with one injected fault each | 99 % with the model's status within the specified completion bound | 1,999 of 2,000 (99.95 %), no neighbour difference; the miss is listed below | `make faults` |
| Fixed-point loss at 10 % BLER against the best py3gpp decoder option (normalized min-sum) | at most 0.3 dB worse | 0.08 dB (BG1 rate 1/3), 0.02 dB (BG2 rate 1/5), 0.08 dB (RV0 plus RV2), 2,000 blocks per point | `make fxp` |
| Top-level suite (random initial state, back-pressure, errors, resets, aborts, one-engine build) | all pass | 69 of 69 runs pass | `make test-top` |
| Unit testbenches (seg, jobq, crc, ingress, rr, harq, engine, out) | all pass | all pass (seg 400, jobq 658, crc 603, ingress 21, rr 615, harq 23, engine 102, out 35 checks), one listed HARQ rate case | `make test-unit` |
| Line and branch coverage of `rtl/` (Verilator coverage points) | 90 % | 98.6 % of line points, 98.5 % of branch points, 70 of 70 cover points | `make coverage` |
| Formal proofs (FIFO, bit packer, divider, buffer ownership) | all proved | 4 proofs hold (3 unbounded; buffer ownership with two engines bounded at depth 20, unbounded with one engine) | `make formal` |
| Mutants killed | 30, at most two waived | 28 killed, 2 waived (M20 unreachable, M31 equivalent) | `make mutants` |
| Decoder cycles per iteration, BG1 Zc 384, RV2 (28 active rows) and all columns | | 259 and 377, the same with CRC early termination | `dv/unit/engine/run.sh measure` |
| Rate recovery, Zc 384, with and without repetition, Qm 1 to 8 | 16 LLRs per cycle | 15.98 to 16.00 LLRs per cycle | `dv/unit/rr/run.sh` |
| HARQ prefill, R channel busy from the first header to the last line, 100-cycle latency | 90 % | 98.0 % at Zc 384, 90.8 % at Zc 64 (66-column priors), 87.3 % at Zc 64 with 24-column priors | `dv/unit/harq/run.sh` |
| Synthesis and slow-corner timing at full size, 2,604 ps, before placement | no negative slack, no input-to-output path at `wz_top` | every unit meets, worst +250 ps (`wz_rr`), no input-to-output path at `wz_top`; per unit below | `make synth` |
| Layout per unit, ASAP7, 2,604 ps, slow and fast corners | routed, no DRC, no negative slack | `wz_crc`: routed, no DRC, 4,497 cells, setup +772 ps and hold +70 ps at WC, +1,303 ps and +42 ps at BC. `wz_seg` (earlier RTL): routed, no DRC, setup +1,085 ps, hold +27 ps | `make pnr` |
| Gate-level reset release from X (Icarus, `wz_top` at 32 lanes) | every control output known | all 13 outputs known (TREADY, every AXI VALID and READY, PREADY, irq) | `dv/gl/run.sh` |

Synthesis and timing per unit from `make synth` (Yosys and OpenSTA, ASAP7
RVT slow corner, 2,604 ps, before placement, RAM wrappers as black boxes with
the macro arcs). Each unit is synthesized on its own at full size. The top row
has both engines boxed with the arcs of their own port slacks.

| Unit | Cells | Worst setup slack | Worst path |
|---|---|---|---|
| `wz_engine` (384 lanes) | 605,219 | +550.9 ps | `wr_bank_q` to the column rotation register |
| `wz_top` (engines boxed) | 438,584 | +531.5 ps | `m_axi_sys` B response to the done counter |
| `wz_dispatch` | 134,341 | +688.4 ps | engine read valid to write-back read ready |
| `wz_rr` | 92,853 | +250.0 ps | row queue count to `beat_ready_o` |
| `wz_harq` | 66,529 | +981.4 ps | job table to the same-base wait |
| `wz_out` | 63,908 | +725.9 ps | registers to completion start |
| `wz_jobq` | 49,433 | +680.2 ps | completion done to the done counter |
| `wz_ingress` | 32,976 | +908.4 ps | DTX threshold register to its product |
| `wz_seg` | 9,791 | +1,086.6 ps | request to the B register |

## Known issues

Each line is a missed target, a check not run or a weakness found, with its
reason.

- Layout covers `wz_crc` and `wz_seg` only. The last layout of `wz_ingress` (32,149
  cells) was killed for memory at 16.5 GB in detailed routing, while other
  jobs shared the machine. `wz_jobq` (49,433 cells) and `wz_out` (64,837
  cells) are over the 35,000-cell budget of one layout on this machine,
  because their job-table and request ports alone need thousands of pins.
  `wz_rr`, `wz_dispatch`, `wz_harq` and the reduced engine were not started.
  `wz_crc` was placed before the reset release was timed in layout.
- `make faults` misses one job of 2,000 (batch 43, seed 1043, job 4, a
  foreign-tag fault at the end of the job's stream). Its status and bytes
  match the model, but it completes 2,207 cycles after its input against its
  bound of 1,789. The foreign beat waits at the head of the input buffer while
  fetched jobs are validated (2,199 cycles here), as the interface
  specification requires, and the beat that closes job 4 is already inside
  the two-beat input buffer, so the campaign's close time falls before the
  wait. The completion bound does not allow for this wait, and the registered
  TREADY moved the measured close ahead of it.
- The gate-level top-level test (`make gl`) fails: Verilator had not finished
  elaborating the 377,765-cell netlist of `wz_top` at 32 lanes after an hour
  at 10 GB, so the netlist has not run a model test. The start-from-X reset
  check passes on that netlist.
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
