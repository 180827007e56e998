Design review
=============

The plan was reviewed against the requirements before design work, by
reviewers who worked concrete cases through it. A second review of the plan
added cases R2-1 to R2-5. The later redesign of rate recovery with
repetition, CRC early termination and HARQ prefill was reviewed the same way
from its unit notes, which added R3-1 to R3-7. Rows S-1 to S-5 are faults
that synthesis and layout found later, and C-1 to C-3 come from a reading of
the engine, HARQ and CRC code after those changes and from the fault
campaign. Rows DR-14 to DR-18 come from the review of the per-unit job
context ports and the downlink encode path, and R4-1 to R4-6 from a reading
of the context port RTL and the model's policing. R4-7 to R4-9 are the
weaknesses found while those were fixed, and R4-10 to R4-16 were found later by
reading the ingress history against the model and the context port RTL, the
downlink and UCI queues and the HARQ unit against the interface
specification. R4-17 to R4-19 come from the downlink abort weaknesses listed
before release and from the encoder bench cases written for them. Rows DR-19 to DR-22 come
from the review of the polar UCI decode plan, whose units sit in wz_top
inside wz_uci, and DR-23 to DR-27 from the review of the deadline-scheduling
plan. R5-1 to R5-3 were found in the release RTL after its layout. Each
row gives the failing case, its severity, the
fix now in the design, and the test or run that covers it. "Not yet written"
means the covering test does not exist yet, and "planned" means that it is
being written and does not pass yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Combine job with five or more blocks and all buffers busy. The engine
       finishes loading block r, the buffer is reused for block r+4, and the
       write-back of block r, still waiting on a response, reads block r+4's
       data into block r's lines.
     - critical
     - A soft buffer is released only after both the engine load and the
       write-back's last line read.
     - Top test ``dr1_combine_load``, dispatch assertion on release
   * - DR-2
     - One-block flush job finishing early while its header-valid write is
       still pending. The slot is reused and the late write uses the new job's
       HARQ base, and a queued retransmission reads the old header.
     - critical
     - The reorder entry, report, completion and slot are held until the
       block's last HARQ write response. Per-block HARQ parameters are latched.
       HARQ accesses wait while an earlier job with the same base is in the job
       table.
     - Top test ``dr2_flush_then_retx``
   * - DR-3
     - One valid bit per column. A reused buffer with a row starting
       mid-column merges new LLRs onto the previous block's values in the
       column's other banks.
     - critical
     - One valid bit per 32-lane bank word, cleared at allocation and honoured
       by every reader.
     - Top test ``multi_block`` (Qm 8, C above 4)
   * - DR-4
     - Abort in the middle of a block. The block never completes, later blocks
       never reach the output, and the next job's LLRs fill the half block or
       the pipeline hangs.
     - critical
     - Abort closes the job as for an early TLAST and passes every remaining
       block as an empty marker, so every unit still sees all C blocks.
     - Ingress unit test (abort mid-block), top tests ``abort_before_stream``,
       ``abort_mid_block``, ``abort_mid_prefill`` and ``abort_mid_decode``,
       each followed by a clean job checked byte for byte, and
       ``abort_mid_writeback`` followed by a clean job on the same HARQ base.
       HARQ unit test ``abort_during_writeback``.
   * - DR-5
     - Tags A, B, A, B. A late beat of a timed-out job is taken by the next job
       with the same tag.
     - critical
     - Tags are unique in the job table (DUP_TAG). A beat for neither the
       current nor a later job is dropped and counted.
     - Top tests ``reject`` (DUP_TAG) and ``foreign_tag``
   * - DR-6
     - A flush transport block whose blocks are all DTX writes nothing, so the
       previous transport block's valid image is merged by the next combine
       retransmission.
     - critical
     - A flush block that writes no lines still writes its header invalid.
     - Top test ``dr6_dtx_flush``, HARQ unit test
   * - DR-7
     - A completion write gets SLVERR, the producer index still advances, and
       software reads a stale record.
     - major
     - The producer index advances only on OKAY. An error halts the rings,
       latches a fatal cause with the index, and the completion is written
       again after restart.
     - jobq unit test (completion error, HALTED, FATAL_INDEX, RESTART), top
       runs with ``+cmpl_fault`` in the suite
   * - DR-8
     - BG2 with Zc 2 is a required corner case but the TBS rules never reach
       it.
     - major
     - CRC type none: one block without CRC and B equal to TBS, so an 8-bit
       payload on BG2 gives Zc 2 with 12 filler bits.
     - seg unit test, top test ``small_zc``
   * - DR-9
     - Repetition with Qm 2. Contributions to one position arrive from two
       rows in a different order than rate matching, and saturation makes the
       result order-dependent.
     - major
     - Accumulation order is stream order with saturation after each addition,
       and the model follows the same rule.
     - rr unit test (saturating repetition cases), top test ``repetition``
   * - DR-10
     - Timeout of 1,024 cycles with 32 iterations. Back-pressure holds TREADY
       low for longer than the timeout and a healthy stream times out.
     - critical
     - The timeout counts only cycles with TREADY high and an empty input
       buffer.
     - Ingress unit test (timeout under back-pressure)
   * - DR-11
     - Two-block job where both blocks go to engine 0 while engine 1 idles.
     - major
     - Blocks go to the engine with the fewest assigned and unfinished blocks,
       ties to engine 0.
     - Top test ``engine_balance`` (one block on each engine, completion
       within a stated bound)
   * - DR-12
     - The slot as an RV2 retransmission activates 28 rows and misses the slot
       time with write-backs in read order.
     - critical
     - Addressed Q buffer and a schedule ROM that orders write-backs, and the
       target is the worst of RV0 to RV3.
     - ``make slot``
   * - DR-13
     - Serial HARQ write-back takes longer than the block period and stalls the
       stream.
     - major
     - wz_harq keeps two blocks of prefill and two of write-back in flight.
     - HARQ unit test (two blocks in flight), ``make slot``
   * - DR-14
     - A combine retransmission B is validated in the cycle its flush job A
       on the same HARQ base has its completion written. B's same-base mask
       takes the bit of A's slot while that slot is being freed, so the bit
       outlives A. Job D then takes the slot on another base, B waits for D,
       and D's completion waits behind B's in ring order, so the rings hang.
     - critical
     - The wait reaches wz_harq as a live per-slot vector, the mask ANDed
       with busy. A mask is set at acceptance only from slots that are busy,
       validated and not completing in that cycle, and column j of every
       mask is cleared when slot j completes and again when it is refilled.
     - Top test ``dr14_retx_same_cycle``, seeds 1 to 6 (A's completion
       response released 358 to 375 cycles after B's last descriptor beat,
       around B's validation). Job queue unit test (acceptance in the
       completion cycle), mask assertions and the ``hmask`` proof (a set bit
       names a busy, older job)
   * - DR-15
     - A flush job F on the HARQ base of a running combine job A is aborted
       right after acceptance. Its blocks become empty markers that write
       only the header with VALID 0. If that write skips the same-base wait,
       it lands before A's final header, and the retransmission R combines
       with A's image instead of reporting PRIOR_ABSENT.
     - critical
     - Every HARQ access of a block, read or write, marker headers included,
       waits while an older job on the same HARQ base is in flight.
     - Top test ``dr15_flush_abort_behind_combine`` (abort written after
       F's fetch and before A's completion)
   * - DR-16
     - The 1,000-bit port figure cannot hold for wz_jobq, which serves every
       consumer, nor for a segmentation response with 16 row start points.
     - minor
     - The figure applies to each consumer. wz_jobq carries the sum of the
       context ports.
     - Port bits per unit listed by ``make synth``
   * - DR-17
     - A payload beat holds the last bytes of block 0 and the first of block
       1 and returns SLVERR. Stopping at the next block boundary would encode
       block 0 from undefined data, write it and count it as written.
     - major
     - A block is encoded and written only if every beat that carries any of
       its bits returned OKAY, so the job stops before block 0.
     - Top test ``dl_payload_straddle``, encoder unit case ``bg1_c3_slverr``
   * - DR-18
     - The downlink plan left the sharing of m_axi_sys, the place of the
       downlink tests and the meaning of sharing the base-graph tables open.
     - minor
     - wz_sys_arb shares the port by ID, downlink correctness runs in ``make
       test``, and the encoder reads the decoder's generated table package
       through its own instance.
     - The downlink tests above, ``sys_arb`` proof
   * - DR-19
     - A PUSCH carries HARQ-ACK with its data. Scrambling runs over the
       multiplexed codeword, the demultiplexer upstream removes the UCI LLRs,
       and wz_ingress descrambles the data LLRs with the sequence counted
       contiguously from C_INIT. From the first UCI resource element on,
       about half the data LLRs get the wrong sign, and every block fails on
       a clean channel.
     - critical
     - The descriptor has a DESCR_OFF bit (word 0x00 bit 31, 0 by default,
       both values valid). With it set, wz_ingress passes the LLRs unchanged
       apart from the clamp of -128 to -127, and the demultiplexer
       descrambles the whole codeword before it splits it. A PUSCH without
       UCI is descrambled in the block as before.
     - Top test ``dr19_uci_demux`` (data decoded with DESCR_OFF 1, the same
       LLRs and the scrambled ones with DESCR_OFF 0 as the model predicts),
       ingress unit case ``descr_off``, the job queue bench (field decode,
       default 0, no rejection), model test of the demultiplexer, and top
       test ``uci_pusch_demux`` (three PUSCHs, the UL-SCH on the stream with
       DESCR_OFF 1 and the HARQ-ACK LLRs in memory for a UCI job, both
       decoded to the transmitted bits).
   * - DR-20
     - HARQ-ACK with A = 20, E = 1,024 and N = 256. LLRs arrive in triangle
       column order, so position 38 receives e_294, e_806, e_550 and e_38 in
       that order. Saturating after each addition, values -100, +100, +100
       and 0 give +100 in sequence order and +27 in arrival order. A
       first-write rule would also add a repetition onto the previous
       block's stale value.
     - major
     - Repetitions are accumulated at 16 bits with no saturation and
       saturated once as the decoder reads them. Each position has a written
       bit cleared when the buffer is taken for a segment, and unwritten
       positions read 0, or +127 for shortening.
     - Top tests ``uci_rep_saturating`` (repetition with sums past +127 and
       -127, compared with the model) and ``uci_buffer_reuse`` (back-to-back
       segments of different N and mode through one channel buffer), the
       wz_pol_src unit bench, cover point of a repetition sum past +127
   * - DR-21
     - The UE sends no HARQ-ACK, A = 16 (CRC6 with parity-check bits), with
       noise at normal scale, so the magnitude test does not fire. Accepting
       any of the 8 paths whose CRC6 holds passes about 12 % of such blocks
       as OK with random bits, and all-zero LLRs decode to the all-zero
       codeword and pass.
     - major
     - With CRC6 only the rank-0 path's CRC is checked. A segment whose LLRs
       are all zero is DTX whatever the threshold. The completion reports
       each segment's metric without normalization and its magnitude sum.
     - ``make fxp-uci`` DTX runs of noise-only blocks with CRC6 and CRC11,
       2,000 blocks each, false successes inside the binomial band at the
       CRC's rate; top tests ``uci_all_zero`` (all-zero segment reports DTX)
       and ``uci_dtx_thresh`` (the threshold on and off)
   * - DR-22
     - At an information bit where the 8th and 9th candidates tie, an RTL
       that keeps paths in place and a model that compacts them in rank
       order keep different survivors and write different payloads. The
       metric width, normalization, LLR widths and the sign of zero were
       also open.
     - major
     - The interface specification fixes survivor placement (rank order into
       slots 0 to 7, ties to the smaller candidate index), normalization
       (subtract the rank-0 survivor's metric), the 12-bit saturating metric,
       8-bit LLRs at every stage and zero as bit 0.
     - wz_pol_dec unit bench compared bit-exactly with the model over random
       noisy blocks, low-SNR blocks included; top tests ``uci_list_tie``
       (directed tie at a selection) and ``uci_low_snr`` (many CRC failures,
       the best-path rule); proofs of the 16-to-8 selection and the path
       pointers
   * - DR-23
     - Deadline mode, with the job table holding A (streaming), L1 (late at
       entry), L2 (rejected) and B (requested). After A's TLAST, ingress
       waits on L1 with L2 as its next job, so every beat of B is dropped as
       foreign. B is zero-filled after the timeout, or the block hangs with
       the timeout off.
     - critical
     - Jobs without a request take no beats. Ingress closes such a job as
       soon as it becomes current, and the next job is the next requested
       one, marked by a per-slot requested bit.
     - Top test ``sched_no_stream`` (late-at-entry, rejected and
       descriptor-error jobs between two requested jobs, timeout off, both
       requested jobs bit-exact). Planned, not yet passing.
   * - DR-24
     - TB2, a flush job on the base of a valid TB1 image, is late at entry
       and makes no HARQ access. Its combine retransmission then merges onto
       TB1's soft values and extends TB1's bitmap.
     - major
     - A job late or aborted at entry passes through as an aborted job whose
       stream never began. Its C empty markers reach wz_harq after the
       same-base wait, so a flush job writes its headers invalid.
     - Top test ``sched_late_flush_retx`` (the retransmission reports the
       prior absent and is bit-exact to a decode without a prior). Planned,
       not yet passing.
   * - DR-25
     - Under sustained load, cell 1's head is a descriptor error, has no
       deadline and sorts after every job with one, so it never moves.
       Cell 1's next job, due within one slot, waits behind it and misses.
     - major
     - Heads that need no stream move first, ahead of any compare. A job
       without a deadline is ordered by its staging time plus its cell's
       SLACK and is never late.
     - Top test ``sched_slack`` (four cells under load, a descriptor error
       and a deadline-free job at a head, both within their bounds and the
       next job of that cell on time). Planned, not yet passing.
   * - DR-26
     - Y is requested while X (43 RV2 blocks) streams, then Y becomes late,
       and its whole stream must still pass, at least 42,000 cycles past the
       bound. After an overloaded slot, two late streams of about 39,600
       beats each hold off the next slot's streams while the engines idle,
       and the next slot misses (about 501,000 against 480,000 cycles).
     - major
     - ``m_llr_req`` carries a cancel bit. A requested job aborted or late
       before its stream ends gets a cancel, and the source ends that stream
       with TLAST within 64 beats, or sends one TLAST beat if it has not
       begun. The completion bound counts from the later of the change of
       TIME and the previous job's completion.
     - Top test ``sched_cancel`` (cancels before the stream begins, in its
       first beat and in mid-stream), the overload case ``sched_overload``
       of ``make sched``, and the source model's check of one TLAST per
       requested stream. Planned, not yet passing.
   * - DR-27
     - The 64-cycle release adds up to 63 cycles with no read-after-write
       stall: 16 for detection, 2 for the abort vector, 19 circulants to the
       row boundary, 7 pipeline stages and 19 write-backs. A block still in
       its 66- to 68-column load is not covered and takes up to 86.
     - major
     - An abort, from software or a deadline, stops the engine's work on a
       block in any phase within 40 cycles. Reads stop, and the pipeline and
       pending write-backs are discarded.
     - Top test ``sched_preempt`` (deadlines expiring during load, mid-row,
       in the check-only pass and under CRC early termination, the engine
       free within 64 cycles each time and the next block bit-exact).
       Planned, not yet passing.
   * - R2-1
     - RV2 combine with every prior absent. Systematic columns stay at zero,
       the all-zero hard bits pass CRC24B and CRC24A, and software gets a false
       good block. A fully zero-filled stream does the same.
     - critical
     - A CRC pass on all-zero hard bits counts only if that iteration also
       converged. A block whose soft values are all zero (NO_DATA) never
       passes.
     - Engine unit test (NO_DATA and all-zero cases from the model)
   * - R2-2
     - A spurious TLAST closes job A, the rest of A's beats arrive and wait
       with TREADY low for a job that never comes, and job B behind them never
       completes.
     - major
     - Beats of the last eight jobs closed at the stream are dropped at once.
     - Ingress unit test (late beats), top test ``late_beats``
   * - R2-3
     - Two consecutive job streams are lost. Every later job's beats match
       neither the current nor the next job and are discarded.
     - critical
     - A beat that matches any later job in the job table closes the jobs
       before it as truncated and is kept for its own job.
     - Ingress unit test (lost streams), top test ``lost_streams``
   * - R2-4
     - Two flush jobs on one HARQ base. The second, DTX, writes its header
       invalid before the first job's late header-valid write, and a later
       retransmission combines with the first job's data.
     - major
     - Every HARQ access, read or write, waits while an earlier job with the
       same base is in the job table.
     - HARQ unit test (same-base wait on writes), top test
       ``r2_4_same_base_flush``
   * - R2-5
     - TBS 8,432 on BG1 gives C = 2 and 528.5 payload bytes per block, and the
       output packs the second block at the wrong bit position.
     - major
     - Validation rejects C > 1 unless TBS + 24 is a multiple of 8C, with its
       own status code (BAD_SEG_ALIGN).
     - seg and jobq unit tests, top test ``reject``
   * - R3-1
     - Qm 4 with E = 4L (row distance zero), Zc 384. Every row waits for the
       row before it and the 16-LLR beat room refuses two beats in ten, so
       rate recovery runs at 12.8 LLRs per cycle.
     - major
     - The beat room of each row is its own share of a beat, ceil(16/Qm).
     - rr unit test, distance-zero cases at Zc 384 (fail below 15 LLRs per
       cycle)
   * - R3-2
     - A row-distance table indexed by (x - y) mod Qm. With Qm 4 and
       E = 2L - 4, d(1,3) is 2 but d(3,1) is 25,286, so one of the two checks
       is lost and a position with prior +100 takes +100 and -100 in the wrong
       order (100 instead of 27).
     - critical
     - Distances are kept per signed row difference. The unit notes had the
       wrong rule and were corrected.
     - rr unit test, the failing case itself
   * - R3-3
     - Two tied rows in a buffer shorter than the reorder window. The pair a
       whole lap apart was left unchecked.
     - major
     - A tie counts as distance L and is checked like any other pair.
     - rr unit test, limited-buffer cases at Zc 3, window assertion
   * - R3-4
     - CRC early termination with a NO_DATA block, or an abort while the rows
       wait at the snapshot interlock. The rows wait for a check verdict that
       never comes and the engine hangs.
     - critical
     - A NO_DATA block never takes the interlock, and an abort releases it at
       once, so every wait ends.
     - Engine unit test, NO_DATA case with CRC early termination and an abort
       at the interlock
   * - R3-5
     - A CRC pass on iteration i arrives after iteration i+1 has already
       changed the posterior, so the syndrome flag and the hard bits come from
       the wrong iteration.
     - major
     - The snapshot holds every column of the iteration, and a pass restores it
       into the posterior before the check pass and the readout.
     - Engine unit test, CRC stops at the last, second-to-last and a converged
       iteration
   * - R3-6
     - Zc 64 with header read-ahead and short priors. Each header holds one of
       the 32 read slots for a round trip, so the R channel is busy on 87 % of
       cycles with 24-column priors, under the 90 % asked of it.
     - minor
     - None in wz_harq. The limit is stated in the unit notes.
     - HARQ unit test ``stream_zc64_24`` (listed as a known failure)
   * - R3-7
     - The prefill notes allowed only 31 reads outstanding where 32 are
       required.
     - minor
     - The tracking FIFO has 33 entries and reads are capped at 32.
     - HARQ unit tests ``two_blocks``, ``stream_zc384`` and ``stream_zc64``
       (exactly 32 outstanding)
   * - S-1
     - TREADY was decoded from TUSER in the same cycle, a combinational path
       from an input port to an output port of the block.
     - minor
     - A two-beat input slice drives TREADY from its own register at 16 LLRs
       per cycle.
     - Ingress unit test (rate with TVALID held high), port-path check of
       ``make synth``
   * - S-2
     - PREADY and PRDATA were decoded from PSEL, PENABLE and PWRITE in the same
       cycle.
     - minor
     - Both are registered in the setup phase.
     - jobq unit test, port-path check of ``make synth``
   * - S-3
     - The CRC polynomial select sat inside the 128-bit XOR network of the
       engine's CRC and failed timing by 851 ps at the slow corner.
     - major
     - Each polynomial has its own balanced XOR trees and the select picks the
       result.
     - ``make synth``, crc and engine unit tests
   * - S-4
     - A per-lane dynamic bank index on the finished check-node records made
       elaboration grow with the cube of the lane count, so the 384-lane
       engine never elaborated.
     - major
     - Records are written and read as whole rows.
     - ``make elab`` at 384 lanes
   * - S-5
     - A unit's reset release was a false path in layout, so recovery and
       removal were never checked.
     - major
     - The release is timed from placement on, after the reset net is
       buffered.
     - ``make pnr`` (reset paths in the layout report)
   * - C-1
     - A block above Zc 256 followed at once by a block of another Zc on the
       same engine (or, at smaller Zc, an ``hd_o`` stall of about 60 cycles).
       The packer took its word size from the datapath, which the next
       block's load changes while the readout FIFO still drains, so a
       correctly decoded block reported CRC_OK 0.
     - critical
     - The readout sink latches the word size at readout start, with the
       other sink parameters, and an assertion checks that it stays stable
       while the FIFO holds a word.
     - Engine unit overlap cases (five block pairs, two with a 60-cycle
       ``hd_o`` stall), top test ``readout_overlap`` on the one-engine build
   * - C-2
     - The engine's row flag rings hold eight rows behind 3-bit pointers, so
       more than eight rows in flight would wrap silently.
     - minor
     - Wide occupancy counts in simulation, with assertions on overrun and on
       a row finishing that never started.
     - Engine unit tests (the assertion fires on a copy with four-entry rings)
   * - C-3
     - A foreign beat at the head of the input buffer waits while fetched
       jobs are validated (up to 367 cycles a job), and the beat that closes
       the job before it can already sit in the two-beat input buffer, so
       the completion time measured from that beat's handshake includes the
       wait.
     - minor
     - None in the design, which follows the Stream section of the interface
       specification. The completion bound does not allow for the wait, and
       the miss is listed.
     - ``make faults`` (batch 43, job 4)
   * - R4-1
     - Job 0 receives its G LLRs without TLAST and stays in the overrun
       discard while the stream pauses. It completes, job 8 takes slot 0, and
       the extra beat then arrives. The OVERRUN flag for slot 0 lands on job
       8, whose stream was exact.
     - major
     - Stream flags carry the job's ring index and wz_jobq applies a flag
       only while the slot holds that job. The interface specification now
       says that an overrun beat taken after the record is formed changes no
       record. The fault was present before the context ports.
     - Top test ``overrun_slot_reuse``
   * - R4-2
     - Job 0 is held in the overrun discard while jobs 1 to 8, all
       descriptor errors, complete behind it and jobs 9 to 16 take every
       slot. With only the lap bit, job 9 at distance 8 looks older than job
       1, so ingress never skips the departed jobs and TREADY stays low for
       good.
     - critical
     - The slot state carries the fetch index, and ingress skips job *seq*
       once it has been fetched and its slot no longer holds it, with the
       full 16-bit index compared.
     - Top test ``vanished_eighth``
   * - R4-3
     - Job 0 gets its G LLRs without TLAST, and its extra beat is taken one
       cycle before the last write response of its hard bits and reports.
       The OVERRUN flag is written into the entry in the cycle before the
       record is formed, but the completion port read the entry a cycle
       earlier, so the record has no OVERRUN (``overrun_at_record`` seed 1,
       job flags 0x100 where the model has 0x102). TRUNCATED and TIMEOUT are
       raised before the job's last block leaves ingress, so only OVERRUN
       can arrive this late.
     - major
     - The completion read also takes a stream flag written in the cycle of
       the read. The interface specification now states the rule at the
       ports: a beat taken before the job's last hard-bit or report write
       response is flagged, one taken after the completion's write address
       changes no record.
     - Top test ``overrun_at_record``, seeds 1 to 6 (last write response 1
       to 6 cycles after the beat). Job queue unit check of a completion read
       at the edge of a flag write
   * - R4-4
     - Job 0 overruns and completes while its discard waits for more beats.
       Jobs 1 to 7 are descriptor errors, job 8 refills slot 0 and is aborted,
       and job 9 reuses job 0's tag. The abort bit of slot 0 ended job 0's
       discard, so job 0's last beats went to job 9, which completed as
       DECODE_FAIL with TRUNCATED and wrong hard bits. An abort of job 0
       itself during its discard did the same. With the discard fixed, the
       ingress case found a second path: while the skip walked over the
       departed jobs, a beat of job 9 matched job 0's tag in the history and
       was dropped, because from a departed job *seq* the seven later jobs
       compared stop one short of the table.
     - critical
     - No abort ends an overrun discard. ``JOB_IDLE`` drops a beat by rule 3
       only with a fresh snapshot and job *seq* in the table or not yet
       fetched.
     - Top test ``overrun_refill_abort``, ingress unit cases
       ``overrun_abort_refill`` and ``overrun_abort_own``
   * - R4-5
     - A rejected job and a descriptor-error job on the HARQ base of a later
       combine job, behind a job decoding 32 iterations on another base. The
       combine job's mask held both, so its prior read waited until they
       completed behind the long job (cycle 6,202, after that job's completion
       address at 6,125). The descriptor-error job's HARQ base may not even
       have been read. The wait was harmless to data and could not hang,
       because the waited-on jobs complete in ring order behind older jobs,
       none of which waits on the combine job, but it cost a decode time.
     - minor
     - A mask row is set only when validation accepts the job, and only from
       accepted slots. The mask assertions and the ``hmask`` proof now state
       that a set bit names a busy, older, accepted job.
     - Top test ``same_base_rejected`` (first HARQ read now at cycle 1,202,
       before the long job's completion address at 6,141), job queue unit
       case, ``hmask`` proof
   * - R4-6
     - Job 0 is clean, jobs 1 to 8 are rejected without streams, and job 9's
       stream arrives after jobs 1 to 8 have completed and left the table.
       The model kept job 1 current and looked only at jobs 2 to 8 for rule
       2, so it counted all 592 beats of jobs 9 and 10 as stray and expected
       both to time out with TRUNCATED, TIMEOUT and NO_DATA, while the block
       rightly gave them their beats.
     - major
     - The model's rule 2 looks at every later job up to seven past the first
       accepted job at or after the current one, which cannot have left the
       table. The model's vectors of every other top test are unchanged.
     - Top test ``rejected_run_late_beats``
   * - R4-7
     - Job 0 takes its G LLRs and one extra beat without TLAST, and the
       stream stops for good. Jobs 1 to 3 have no beats, TIMEOUT is 3,000 and
       job 2 is aborted while job 1 waits. Ingress stayed in job 0's overrun
       discard, so job 1 never became current, and neither its timeout nor
       job 2's abort acted. Jobs 1 to 3 never completed, where the model
       closes jobs 1 and 3 by the timeout and job 2 by its abort
       (``overrun_stream_stop`` seed 1, abort written at cycle 1,053, cycle
       watchdog at 127,950 cycles).
     - critical
     - A job that takes its G LLRs without TLAST closes at the stream at
       once, and the next job is current. The discard keeps the departed
       job's tag, slot and ring index and takes its later beats in every
       state, ahead of the current job, and the first sends OVERRUN for the
       departed job. A discarded beat advances the next job's tail guard, as
       a rule-3 drop does, and not its timeout (R5-1). The interface
       specification states both. The
       discard state is gone, and with it mutant M31.
     - Top test ``overrun_stream_stop``, ingress unit case ``overrun_stop``
   * - R4-8
     - Job 0 overruns, and its stream waits after one extra beat until
       rejected jobs 1 to 8 have left the table. Job 9's first beat ended the
       discard, and ingress skipped jobs 1 to 8 without entering their tags
       in the late-beat history, so a beat of job 6 inside job 9's stream
       counted as stray where the model drops it silently
       (``rejected_departed_late`` seed 1, CNT_DROPPED 1 and IRQ_STATUS 0x48
       against 0 and 0x40).
     - minor
     - With R4-7 no state holds the stream at a job that has left, and the
       top test passes on that fix alone. The skip stays as a guard and now
       enters the job's tag in the history. Each slot keeps a copy of its tag,
       written while it holds job *seq* + k, because the slot may hold the job
       eight later by the time of the skip. The ingress case, which frees two
       rejected jobs while an earlier job streams, counted two stray beats on
       the R4-7 RTL. The interface specification now says that a job that
       left the table closes at the stream when the stream passes it.
     - Top test ``rejected_departed_late``, ingress unit case
       ``rejected_departed``
   * - R4-9
     - Job 0 is clean, jobs 1 to 7 are rejected, and job 8 reuses job 1's
       tag. Job 8's last descriptor beat is held until 20 cycles after job 1's
       completion response (config ``meet``), so job 1 has left the table
       when job 8 is validated. The block accepted job 8, but the model
       counted the seven jobs before it as in the table and expected DUP_TAG,
       so job 8's first HARQ write (0x43000000) fell outside every allowed
       range (``dup_tag_departed`` seed 1).
     - minor
     - The model's validation leaves out the jobs that the test has made
       leave the table first (``validate_after`` in the generator sets both
       the meet and the model's count) and descriptor-error jobs, which have
       no tag, as the job queue does. The interface specification now says
       when a job leaves the table. The model's vectors of every other
       generator test are unchanged at seed 1.
     - Top test ``dup_tag_departed``
   * - R4-10
     - Job 1 is a descriptor error, and after job 0's stream come one beat
       with tag 0 and one with job 1's descriptor tag. The job queue reads a
       DESC_ERR job's tag as 0, and ingress entered that 0 in the late-beat
       history, so the tag-0 beat was dropped silently; the model entered the
       descriptor's tag, which the block never holds, and dropped the other.
       Both counted one stray beat, each a different one
       (``desc_err_late_tags`` seed 1, CNT_DROPPED 1 where the rule gives 2).
       The model also let a later DUP_TAG or DESC_ERR job claim a beat by
       rule 2, which ingress never did.
     - minor
     - A job that takes no beats takes its place among the last eight jobs
       closed at the stream but enters no tag, in ingress (its history entry
       is pushed with the valid bit clear, and the per-slot copy used when a
       departed job is skipped keeps the takes-beats bit beside the tag) and
       in the model, which also leaves such jobs out of rule 2. The interface
       specification now says so.
     - Top test ``desc_err_late_tags``, ingress unit cases ``rejected`` and
       ``silent_departed``, model test ``test_policing_silent_jobs_hold_no_tag``
   * - R4-11
     - Job 0 closes at the stream and leaves the table, and job 1 reuses its
       tag, which the specification allows. Job 1's beats arrive while it
       waits for validation (about 370 cycles). They matched job 0's tag in
       the late-beat history, and rule 3 dropped them silently in
       ``JOB_IDLE``, because only a stray beat waited for a validation, and
       job 1 lost its stream or its first beats, which shifts its LLRs (a
       combine job writes them into its HARQ image). The same drop hit a
       beat for a later unvalidated job while the current job streamed
       (``tag_reuse_unvalidated`` seed 1, TIMEOUT 3,000: CNT_BLK_FAIL 1
       where the model has 0, and the run did not finish within the cycle
       watchdog of 100,462 cycles).
     - critical
     - Rule 3 waits, as rule 4 did, while a job in the table has been
       fetched but not validated, in every state of ingress. The interface
       specification now says that a beat not matched by rules 1 and 2
       waits for the validation.
     - Top test ``tag_reuse_unvalidated``, ingress unit case
       ``reuse_unvalidated``
   * - R4-12
     - A block decodes all its iterations with ET off and its job's abort
       arrives after the last row boundary, in the check-only pass or while
       the final readout is in the sink. The abort cleared the result
       (NOT_DECODED, SYN_OK and CRC_OK 0), but the report had no ABORTED
       flag, where the specification reports NOT_DECODED and ABORTED for a
       block whose decoding the abort stopped.
     - minor
     - The decoder control sets ABORTED whenever the live abort clears the
       result, and the result stage sets it when the abort lands during
       the readout.
     - Engine unit bench cases 1004 (abort in the check-only pass) and 1005
       (abort during the final readout)
   * - R4-13
     - A downlink or UCI completion write fails because DL_CMPL_BASE (or
       UCI_CMPL_BASE) points at unmapped memory. Software writes a valid base
       and RESTART. The shared completion writer kept the address latched
       for the first attempt, so the record was written again at the old
       base, failed again and halted again, and only ``rst_n`` got the ring
       out. The uplink forms the address again on every attempt.
     - major
     - The writer takes the address again from the completion base and the
       unmoved completion head when it leaves the halt. The interface
       specification now says that the record written again goes to the
       current base.
     - Downlink queue unit bench: every second halt moves the completion
       ring and keeps the failed position at the old base failing (the bench
       failed with the record written again at the old base); the UCI queue
       uses the same writer
   * - R4-14
     - A downlink job stops early (payload error or abort) after blocks
       whose coded bits fill whole bursts, for example one block of E =
       8,192 from a 256-byte aligned OUT_ADDR. The rate matcher's end marker
       carries no bits, and the write stage had already issued every burst,
       so no burst was left to mark as the job's last. The job never reached
       its completion, and the write stage refused the next job's first
       item, so the downlink path hung (``dl_payload_err_burst_edge`` seed 1
       ran into the cycle watchdog).
     - critical
     - The write stage closes a job whose end it has seen with no beat left
       to issue, with the bursts already issued, and an assertion states
       that a job's end is seen only while the job is open.
     - Top test ``dl_payload_err_burst_edge``, rate matcher unit case
       ``bg1_z384_qm4_abort_burst_edge``
   * - R4-15
     - A flush block that is DTX or an empty abort marker, or a combine
       block with an integrity failure, writes only the VALID 0 header, and
       that write returns SLVERR. The HARQ unit flags the block HARQ_WR_ERR,
       as specified, but the model dropped the result of those header-only
       writes and expected no flag (``harq_wr_err_dtx_header`` seed 1 on the
       earlier model: CNT_HARQ_ERR 1 and IRQ_STATUS.HARQ_ERR against 0).
     - minor
     - The model flags HARQ_WR_ERR on every failed HARQ write of a block.
       The RTL is unchanged.
     - Top test ``harq_wr_err_dtx_header``
   * - R4-16
     - A combine job's prior line has a correct CRC-32 and meta word and a
       nonzero reserved word (2 to 7) in its meta beat. The HARQ unit fails
       the line (reserved words are covered by no CRC, so a nonzero one shows
       a damaged image), but the interface
       specification named only the CRC and meta word, and the model combined
       (``harq_meta_reserved`` seed 1 on the earlier model: CNT_HARQ_ERR 1
       against 0). The specification also said that every unusable header is
       PRIOR_ABSENT, where the unit and the model give HARQ_INTEGRITY alone for
       a CRC failure under a good magic, and that a combine block flagged
       ABORTED writes nothing, where only an empty abort marker does.
     - minor
     - The specification now states the reserved-word check, the split
       between PRIOR_ABSENT and HARQ_INTEGRITY, and which aborted combine
       blocks keep their image; the model checks the whole meta beat. The
       RTL is unchanged.
     - Top test ``harq_meta_reserved``; the header CRC rule by the HARQ unit
       case ``header_crc_bad`` and the ``stale_header_crc`` jobs of ``make
       faults``, the aborted combine block by the top test
       ``abort_mid_writeback``
   * - R4-17
     - A downlink job is aborted while the job ahead still has payload reads
       open, so its reader has not started it. When the reader takes it, it
       issues one payload burst before it looks at the abort bit
       (``dl_abort_queued`` seed 1: a 16-beat read at job 1's payload
       address at memory cycle 2815; encoder bench case
       ``bg1_c3_abort_first``).
     - minor
     - The payload source samples the job's abort bit, a register of the
       downlink queue, when it starts the reader, and starts an aborted job
       with no beat to read. The interface specification now says that a
       job aborted before its reader starts it reads and writes nothing.
     - Top test ``dl_abort_queued``, encoder bench case
       ``bg1_c3_abort_first``
   * - R4-18
     - A downlink job is aborted while block n is read, and the reader, up to
       128 beats ahead, already holds an error response for a beat of block
       n + 1. The beat is drained with the read and the job ends ABORTED
       without PAYLOAD_ERR, while the model gave PAYLOAD_ERR. The
       specification did not decide.
     - minor
     - The specification now says that beats drained by an abort drop their
       error responses, so PAYLOAD_ERR applies only to a failed beat of a
       block the reader started before the abort was taken. The model lists
       both legal outcomes when the failed block is the one the job stops at.
       The RTL is unchanged.
     - Top tests ``dl_abort_payload_err``, ``dl_abort_payload_err_drop`` and
       ``dl_abort_payload_err_same_block``, encoder bench case
       ``bg2_c6_abort_readahead``
   * - R4-19
     - SLVERR on the second beat of block 5 of a job while the encoder's
       buffer wait holds the payload reader back. The reader stops its
       bursts at the error response, but the payload former waited for the
       rest of the failed block, whose beats were never requested, and the
       downlink path hung (encoder bench case ``bg1_c8_err_late``: timeout,
       152 beats never requested).
     - critical
     - The reader reports when no beat is left to arrive, and from then on
       the former counts a missing beat as failed and finishes the block
       without it, so the job ends with PAYLOAD_ERR as specified.
     - Top test ``dl_payload_err_held``, which checks that the error
       response comes before the end of block 5 is requested (at seeds 1
       and 2, 346 and 334 of the 395 beats up to it; the RTL before the fix
       runs into the watchdog at both), encoder bench case
       ``bg1_c8_err_late``, which reaches the stalled state at some seeds
       only
   * - R5-1
     - In-order mode, TIMEOUT 200. Job A stalls after 8 beats and is closed
       by the timeout, then the source sends the rest of A's stream back to
       back and at once jobs B and C. A's late beats, dropped by rule 3 one a
       cycle, advanced B's timeout, so B closed with TIMEOUT, TRUNCATED and
       NO_DATA and decoded zeros (status 0x22, flags 0x085). An overrun tail
       of 600 beats and the rest of a stream after an ABORT did the same.
     - critical
     - Dropped and discarded beats, cancelled streams included, neither
       advance nor restart the inactivity counter. They advance a tail guard
       that closes the current job as the timeout does after 2^20 of them,
       so a source that never stops sending beats of closed jobs still
       cannot hold a job open.
     - Top tests ``tail_stall``, ``tail_overrun`` and ``tail_abort``,
       ingress unit cases ``late_tail``, ``overrun_tail``, ``abort_tail``,
       ``late_tail_validate``, ``tail_guard`` and ``tail_guard_overrun``
   * - R5-2
     - BG2, CRC16, TBS 160 (Zc 30, 124 filler bits), ET CRC, MAX_ITER 17,
       noisy QPSK. A filler posterior drifts below zero through the
       saturation of P, and its sign reached the CRC, so every check failed
       and the decoded block ended DECODE_FAIL after 17 iterations, where the
       check with filler as 0 passes after 10.
     - major
     - Filler positions are forced to 0 where hard decisions enter the ET
       CRC, the final CRC check and the readout. The posterior arithmetic
       and the syndrome are unchanged.
     - Top tests ``filler_crc_pass`` and ``filler_iterations``, engine bench
       case 45 of the 16-lane run on seed 4
   * - R5-3
     - Uplink, downlink and UCI jobs write at once and the memory raises
       AWREADY in about 15 % of cycles. While the AW of a 9-beat coded-bit
       burst waited in the arbiter's output slice, its 9 W beats and 2 of the
       next granted burst were accepted, so W ran ahead of an earlier AW.
     - major
     - The arbiter counts AW and WLAST handshakes at the port and holds W
       while a whole W burst has gone out ahead of its AW. The W of the burst
       in flight may still lead its own AW. The HARQ master and the other
       writers already issue a burst's W only after the previous AW was
       taken.
     - Top test ``uci_sys_aw_slow`` with the write-data monitor on both AXI
       ports in every top test, sys_arb unit run ``slow_aw``, sys_arb proof
