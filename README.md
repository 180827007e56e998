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
(`.ci/run` installs the Python packages). Other targets: `make slot`,
`make faults`, `make fxp` and `make pnr`.

## Measured results

Each figure names the command that measured it. Targets are the
requirements' figures.

| Result | Target | Measured | Command |
|---|---|---|---|
| Slot time, worst of RV0 to RV3 (BG1 Zc 384, C = 141, 8 iterations, ET off, 100-cycle latency) | 172,800 cycles | 172,615 at RV2 (RV0 83,567, RV1 160,971, RV3 108,424) | `make slot` |
| Fault handling, 2,000 jobs with one injected fault each | 99 % with the model's status within the bound | 2,000 of 2,000 (100 %), no neighbour difference | `make faults` |
| Fixed-point loss at 10 % BLER against py3gpp's decoder | at most 0.3 dB worse | model ahead of py3gpp by 0.90 dB (BG1 rate 1/3), 0.90 dB (BG2 rate 1/5), 0.91 dB (RV0 plus RV2), 2,000 blocks per point | `make fxp` |
| Top-level suite (random initial state, back-pressure, errors, resets, aborts) | all pass | 54 of 54 runs pass | `make test-top` |
| Unit testbenches (seg, jobq, crc, ingress, rr, harq, engine, out) | all pass | all pass (seg 400, jobq 658, crc 603, ingress 20, rr 407, harq 15, engine 90, out 35 checks) | `make test-unit` |
| Line and branch coverage of `rtl/` (Verilator coverage points) | 90 % | 99.7 % of line points, 98.3 % of branch points, 67 of 70 cover points | `make coverage` |
| Formal proofs (FIFO, bit packer, divider, buffer ownership) | all proved | 4 proofs hold (3 unbounded; buffer ownership with two engines bounded at depth 20, unbounded with one engine) | `make formal` |
| Mutants killed | 30, at most two waived | 26 killed, 4 waived as equivalent or unreachable | `make mutants` |
| Decoder cycles per iteration, BG1 Zc 384, 28 active rows (RV2) | | 290 | `dv/unit/engine/run.sh measure` |
| Rate recovery, Zc 384 without repetition | 16 LLRs per cycle | 15.98 LLRs per cycle | `dv/unit/rr/run.sh` |
| Layout of wz_seg alone, ASAP7, 2,604 ps | routed, no DRC, no negative slack | routed with no DRC violation, 11,712 instances, worst setup slack +1,085 ps and worst hold slack +27 ps over the slow and fast corners | `make pnr` |


## Known issues

Each line is a missed target, a check not run or a weakness found, with its
reason.

- `make synth` (the full-size design synthesized and timed) has not been run.
  Timing at 384 MHz is measured only for `wz_seg` in layout. Paths that unit
  notes name as likely long (TREADY from TUSER in `wz_ingress`, the row arbiter
  and byte rotate of `wz_rr`, the 3,840-bit shifter stage and write-back issue
  chain of the engine, 48-bit address adds in `wz_out`) are untimed.
- `make pnr` places `wz_seg` alone. No other unit has been laid out, and the
  synthesized-netlist top-level test and the Icarus start-from-X check have
  not been run.
- `make elab` reads the whole design at 64 lanes, because Yosys did not finish
  the 384-lane engine within 20 minutes. The structure does not depend on the
  lane count, but the 384-lane netlist is not checked.
- Slot time meets its bound at RV2 by 185 cycles only.
- The engine's readout FIFO (24 words of 384 bits) is a flop array above the
  4,096 bits that the layout flow accepts without a RAM macro, so placing the
  engine needs it behind the RAM wrapper.
- Rate recovery with repetition (E above Ncb minus filler) and Qm above 1 runs
  at about one LLR per cycle, because it applies LLRs in exact stream order.
- CRC early termination stalls the rows for the CRC check of each iteration
  (about 80 cycles) instead of overlapping it with the next iteration.
- HARQ prefill reads the next block's header only after the current block's
  line reads are issued, so the read channel idles about one latency per
  combine block.
- `wz_seg` takes 361 cycles per job and validation is one job at a time, which
  limits very short jobs.
- Four mutants are waived where two are allowed: M19 and M28 (reset values in
  the engine readout control) and M31 (TREADY while no beat is presented in
  the discard state) survive and are argued equivalent without an eqy proof,
  and M20 is unreachable for accepted jobs. The reasons are in
  `dv/mutants/waivers.tsv`.
- Top-level tests do not yet reach a HARQ write error, a DTX combine block, a
  full reorder buffer, an abort during HARQ write-back, or an abort of a
  rejected job. The one-engine configuration is built by no testbench.
- The fault campaign's completion bound (500 cycles per iteration plus a
  4,000-cycle drain) is a chosen constant, not one derived from the
  specification.
- The fixed-point comparison uses py3gpp's default layered min-sum, which has
  no scaling or offset, so the margin overstates the loss against a tuned
  floating-point decoder.

