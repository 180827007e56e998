# Wildspitze-LDPC

Wildspitze-LDPC is a 5G NR PUSCH decode and PDSCH encode subsystem in
SystemVerilog. The uplink takes demapped 8-bit LLRs on an AXI4-Stream port,
descrambles, rate-recovers, combines them with the HARQ soft buffer, decodes
on two 384-lane layered offset min-sum engines and returns checked transport
blocks. The downlink reads transport blocks from memory and writes their coded
bits back after CRC attachment, segmentation, LDPC encoding and rate matching.
Polar-coded UCI (HARQ-ACK and CSI on the PUSCH) is decoded from LLRs in memory
by a CA-SCL list decoder of list size 8. There is one clock (384 MHz in the
ASAP7 reference flow), two AXI4 masters and APB4 registers.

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

- Descriptor rings in memory with a doorbell, validation of every field with
  one status code per rule, and one completion per descriptor in ring order.
- Both base graphs, every lifting size up to 384, Qm 1 to 8, 1 to 4 layers,
  RV0 to RV3, limited-buffer rate matching, and CRC24A, CRC16 or no CRC.
- Gold-sequence descrambling at 16 LLRs per cycle (off per job when UCI shares
  the PUSCH and the codeword was descrambled upstream), stream policing (early
  TLAST, overrun, foreign tags, lost streams, inactivity timeout), saturation
  counts and a DTX metric per code block.
- Rate recovery at up to 16 LLRs per cycle (slower at lifting sizes that are
  not multiples of 32) with saturating accumulation of repetitions, bit-exact
  with the reference model for every Qm.
- HARQ soft combining or flush, with CRC-32 checks on the header and every
  line and write-back of the touched lines only. A HARQ access waits on older
  jobs with the same HARQ base.
- Two decoder engines (one in the reduced configuration), 1 to 32 iterations,
  early termination by syndrome or by code-block CRC, and a min-sum offset per
  job.
- A reorder buffer across the engines, the transport-block CRC check, hard-bit
  output, a 16-byte report per code block and a 32-byte completion record.
- The job table stays in the job queue, and each unit reads its own fields
  through a registered context port. No unit has more than about 1,000 port
  bits apart from its data buses.
- A downlink encoder (APB page 1) with its own rings and four job slots: TB
  and CB CRCs, segmentation with filler, parity at one circulant per cycle
  from the decoder's base-graph tables, rate matching and bit interleaving at
  16 coded bits per cycle for Zc of 16 and above (except Zc 36 with Qm 1), and
  a specified outcome for every error and abort.
- Polar UCI decoding (`wz_uci`, APB page 3) with its own rings and four job
  slots: TS 38.212 code parameters (N by section 5.3.1), one or two segments,
  CRC6 or CRC11, parity-check bits, code construction, a DTX test per segment,
  rate recovery at about two LLRs per cycle and bit-exact CA-SCL decoding with
  list 8.
- One system port for eight requesters (five uplink and downlink, three UCI),
  each with its own AXI ID, with AR and AW by round robin per burst and W in
  AW order.

Ports and registers are specified in the Interface specification, and the C
register header is `include/wz_regs.h`. The repository layout is in Running
the flows.

## Running

CI runs `.ci/run`, which installs the tools and Python packages and then calls

```
make ci
```

for lint, elaboration, the model, unit and top-level suites with coverage, the
formal proofs and the mutants. The other targets, the tool versions and the
layout flow are described in Running the flows.

## Measured results

Release 1.0 is commit 0dddcaa. The tree has changed since in the deadline
scheduling, the stream tail rule of `wz_ingress`, the filler decisions of the
engine, the W order of `wz_sys_arb` and the layout port constraints, and its
own layout round has two misses, so no release is named on it (Sign-off,
Layouts of the tree). The slot, fault and gate-level rows are of 4307fba and
5f80ad4, whose RTL and synthesis flow are the tree's. The conditions of
every row are in Results and known issues, Conditions.

| Result | Target | Measured | Commit | Command |
|---|---|---|---|---|
| Uplink slot, worst of RV0 to RV3 in either HARQ mode | 172,800 cycles | 170,091 at RV2 in flush mode (RV0 83,544 combine, RV1 164,129 flush, RV3 114,497 flush; RV2 in combine mode 154,989) | 4307fba | `make slot` |
| Low-rate slot | 172,800 cycles | 23,701 | 4307fba | `make slot` |
| Downlink slot | 172,800 cycles | 79,883 | 4307fba | `make slot` |
| Downlink slot beside the uplink RV2 slot | both within 172,800 cycles | uplink 170,449, downlink 79,884 (flush); uplink 155,353, downlink 79,888 (combine) | 4307fba | `make slot` |
| UCI slot beside both slots | all three within 172,800 cycles | uplink 170,453, downlink 79,881, UCI 86,780 (flush); uplink 155,359, downlink 79,881, UCI 86,781 (combine) | 4307fba | `make slot` |
| UCI job alone, HARQ-ACK and largest | 4,000 and 24,000 cycles | 1,731 (1,307 for A = 12 with E_UCI 256) and 15,766 | 4307fba | `make uci-latency` |
| Fault handling, 2,000 jobs | 99 % with the model's status within the completion bound | 1,998 of 2,000 (99.90 %), two misses | 5f80ad4 | `make faults` |
| Fixed-point loss at 10 % BLER | at most 0.3 dB | 0.08 dB (BG1 rate 1/3), 0.02 dB (BG2 rate 1/5), 0.08 dB (RV0 plus RV2) | not rerun on this tree | `make fxp` |
| UCI fixed-point loss at 10 % BLER (A = 12, 64, 400) | at most 0.3 dB | 0.03, 0.09 and 0.08 dB, 2,000 blocks per point after a 200-block pilot, 2 h 40 min on three processes | 369df3e | `make fxp-uci` |
| UCI DTX false successes, 2,000 blocks per case | near the CRC's rate | CRC6 35 and 37 (A = 12, 16), CRC11 8 and 12 (A = 20, 400) | 9cfe328 | `make fxp-uci FXP_UCI_FLAGS="--configs= --resume"` |
| Top-level suite | all pass | 178 runs pass, 12 scheduling runs listed known failures, each stopping on its listed first failing line | 7c7140a | `make test-top` |
| Unit benches and reference model | all pass | 435,702 checks, no listed known failure, model 159 of 159 | 7c7140a | `make test-unit`, `make test-model` |
| Lint and elaboration | clean | pass | 7c7140a | `make lint`, `make elab` |
| Line and branch coverage, cover points | 90 %, every cover point hit | lines 98.9 % (3,311 of 3,347), branches 98.1 % (2,441 of 2,489), 130 of 137 cover points, 7 scheduling points listed known unhit | 7c7140a | `make ci` |
| Formal proofs | all proved | 21 passed, the four scheduling proofs bounded at depths 16 to 26 | 7c7140a | `make formal` |
| Mutants (80 rows) | survivors killed or proved equivalent, at most two waived | 75 killed, 3 waived (M20, M85, M89, one over the target), 2 proved equivalent (M51, M55) | 7c7140a | `make mutants` |
| CI time | inside two hours on two cores | 67 min 53 s on 7c7140a pinned to two cores beside three layouts on the other six, with the layouts swapping (unit benches 1,909 s, top-level suite 787 s, mutants 1,326 s, formal 1,150 s); 44 min 39 s on 5f58ca7 on eight cores beside three layouts; about 57 min on two cores on 7065eb7 | 7c7140a, 5f58ca7 | `.ci/run` |
| Synthesis, slow corner, 2,604 ps | no negative slack, no input-to-output path at `wz_top` or `wz_engine` | `wz_top` +434.3 ps, `wz_engine` +569.6 ps, worst other unit +468.6 ps (`wz_sys_arb`), `wz_jobq` +680.1 ps, no input-to-output path | 9042e4c (`wz_top`, `wz_engine`), 61cfbbf (`wz_jobq`), 9ff14ad and 483f98e (other units) | `make synth` |
| Synthesis of the deadline-scheduling RTL | as above | `wz_top` +512.5 ps (883,545 cells), `wz_engine` +575.0 ps, `wz_jobq` +326.0 ps (eight slots, four cells, 161,003 cells), no input-to-output path | 0d56537 | `SYNTH_UNITS="wz_engine wz_jobq wz_top" make synth` |
| Synthesis of the units changed by the tail, filler and W-order fixes | as above | `wz_engine` +591.4 ps (606,545 cells), `wz_ingress` +735.2 ps (30,594 cells), `wz_sys_arb` +420.3 ps (9,338 cells), `wz_top` +486.0 ps (891,702 cells, engines boxed), no input-to-output path | 4307fba | `SYNTH_UNITS="wz_engine wz_ingress wz_sys_arb wz_top" make synth` |
| Layout per unit, ASAP7, release 1.0 | every unit routed, no DRC, no negative slack | all 36 layouts routed clean, worst setup +26.6 ps (`wz_rr_rest`), worst hold +11.5 ps (`wz_ldpc_dp`), no DRC | layouts of 9042e4c, checked on 0dddcaa | `make pnr`, `make pnr-release` |
| Layout per unit, ASAP7, this tree on the new port constraints | every unit routed, no DRC, no negative slack | 34 of 36 layouts routed clean, worst setup +16.3 ps (`wz_rr_rest`), worst hold +3.8 ps (`wz_ldpc_dp`), no DRC; two misses: `wz_pol_llr_st` routed with -5.9 ps fast-corner hold, `wz_jobq` 133,550 cells, over the 40,000-cell budget | 87c60da, eed9d7e, 5f58ca7, 899b35a, 159ea0d and a7a93b0, checked on 1484dc3 | `make pnr`, `make pnr-release` |
| Engine stop on an abort, every phase | 40 cycles | 7 cycles at 384 and 16 lanes | 5f58ca7 | `make test-unit` (engine bench) |
| Deadline scheduling, seed 1 | every request the earliest eligible key, no misses in the mixed case, no misses after the overloaded slot, engine free within 64 cycles | order 2 violations in 104 checked requests, mixed 0 of 50 misses (in-order mode 0 of 50), overload 1 miss of the jobs due after the overloaded slot, preemption 12 cycles for the block in an engine, up to 81 cycles for blocks started after their job was late | fd5afde, before later scheduler fixes | `make sched` |
| Gate level at 32 lanes | outputs known after reset, top-level tests pass | port lists of the reset bench and the stand-in top checked against the RTL top and the netlist, reset check 896 of 896 (14 control outputs, `m_llr_req_o.tvalid` included), `small_zc`, `dl_zc2` and `uci_n32` pass, cell models 192 of 192 | 5f80ad4 | `make gl` |

## Known issues

The detail of each issue is in Results and known issues, Known issues.

- Deadline scheduling across four cells is in the RTL and wired to `m_llr_req`, but most top-level scheduling runs fail and are listed known failures. Requests do not follow the earliest key when heads are validated one after another (about 360 cycles each through the shared segmentation unit), blocks of a job that was already late when they started take up to 81 cycles to leave their engine, an ABORT write that meets the deadline reads ABORT_STATUS 2, and a reset test stalls. Their cover points are listed as known unhit, `wz_jobq`, which holds the staging and the scheduler, is not laid out (below), and no scheduling test runs at gate level. In-order mode, the reset mode, behaves as before.
- The layout round of this tree, on the new port constraints (input minimum delay 0, a driving cell and a load), has two misses: 34 of its 36 layouts are routed clean and recorded, and `wz_pol_llr_st` and `wz_jobq` missed after two attempts each (below; Sign-off, Layouts of the tree). `make pnr-release` fails on them, so no release is named on this tree.
- The budgets that the assembled top must meet at unit cuts and on the reset release are stated in Sign-off, not timed by any run.
- The slot's worst case, the uplink at RV2 in flush mode beside the downlink and UCI slots, leaves 1.4 % of margin (170,453 of 172,800 cycles).
- The tail guard of the stream is simulated at its real limit of 2^20 beats nowhere. The ingress bench runs it at 256, and a guard that closes a rejected job is checked only by assertions.
- The top-level memory model accepts write data ahead of its address only in `uci_sys_aw_slow`, so the write-data monitor can fire only in that run, and never on the HARQ port.
- The late scans of the job queue visit each staged job and slot once every 8 cycles, so a `TIME` written past a deadline and back within 8 cycles can go unseen.
- `wz_rr_rows` routes only with a port-budget exception, and `wz_rr` is not laid out whole.
- `wz_ldpc_dp` is laid out at 16 lanes with its own clock-tree option, and its hold slack (+3.8 ps at the fast corner on this tree) is under the repair margin.
- `wz_pol_llr_st`, the polar LLR store banks, misses fast-corner hold on this tree by -5.9 ps after two attempts, with the whole buffer share, its own clock-tree options and a 16 ps margin. Its 23 macros are its only clock sinks, with clock skew of up to 290 ps, and with input minimum delay 0 its input hold paths need more buffers than the repair may insert. The polar LLR unit is laid out apart from its banks.
- `wz_jobq` is not laid out on this tree: at four job slots it has 133,550 cells in the flow's synthesis, past the 40,000-cell budget, and its deadline-scheduling staging alone, which holds eight whole descriptors in flops, has 106,416. Two attempts (whole, and split into staging, scheduler, table and the rest) stopped at the size check.
- `wz_jobq` accepts 2, 4 or 8 job slots, and its bench runs at 8 and 4 only.
- The rate matcher's write FIFO is in flops past the 4,096-bit array limit, so the layout check is raised for `wz_rm`.
- The engine keeps its finished check-node records in flops, also past 4,096 bits.
- Synthesis timing is before placement, with RAMs and engines boxed as timing arcs.
- The gate-level run is at 32 lanes and without cell timing.
- CI time on two cores varies widely between runs (67 min 53 s on this tree beside three layouts), so the half hour wanted is not met or assured.
- A `foreign_tag` job of the fault campaign misses its completion bound, which leaves out a foreign beat held during validation.
- A `lost_stream` job misses the uplink completion bound, which leaves out UCI traffic on the system port.
- The read-channel load that the four HARQ prefill contexts allow in case `stream_zc64_24` is estimated by hand, not measured.
- Rate recovery runs below 16 LLRs per cycle at lifting sizes that are not multiples of 32, because a row writes one bank word, never across a column, every second cycle (9.2 at Zc 36 with Qm 1, `make test-unit`). The requirement's slot at Zc 384 is not affected.
- Downlink rate matching runs below 16 bits per cycle under Zc 16, at Zc 36 with Qm 1, and for short jobs.
- The downlink payload reader waits for the previous job's reads to drain.
- Aborted downlink and UCI jobs write n or n + 1 blocks or segments, as specified.
- A downlink job aborted in the cycle its reader starts it can still read one burst, and no test aims at that cycle.
- Mutants M20, M85 and M89 are waived, one more than the target of two, and M31 was waived by reading. M89 is seen only in the job queue's completion context, and a bench check for it failed on the unmodified design in a way that was not traced.
- Mutants M65, M66, M67 and M72 are killed only by assertions, not by bench outputs.
- Verilator never counts two `return` arms in `wz_rm` as hit.
- `uci_pusch_demux` places HARQ-ACK on the PUSCH, but not CSI.
- The top runs the polar decoder at list size 8 only, and the full selection proof holds at four paths.
- `wz_seg` validates one job at a time for both queues, so a downlink validation can delay an uplink one.
- A block offered to an idle engine waits two cycles for its context.
- `wz_dispatch`, `wz_harq`, `wz_rr` and `wz_out` have a combinational port-to-port path.
- `wz_pol_cons` can hold a block with N below 128 for about 130 cycles while it builds the masks.
