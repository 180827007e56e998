wz_ingress
==========

wz_ingress takes the LLR stream, decides for every beat which job it belongs
to, descrambles the LLRs and hands rate recovery one block at a time as
block-aligned ``wz_beat_t`` beats. It follows the jobs with its own 16-bit
sequence counter. Job *seq* is current once its slot (*seq* mod 8) is busy,
validated and holds job *seq*, and it stays current until it closes at the
stream. The job table itself stays in wz_jobq. We see it through the
per-slot state vectors, the eight job tags and two context read ports.

The unit has eight modules and a package.

* ``wz_ingress`` is the beat path. It places the input slice, the policing,
  the scrambling generator, the issue register, the clamp and descrambler,
  the chunk FIFO, the packer and the statistics.
* ``wz_ingress_police`` runs the job sequence and the job state machine,
  polices every head beat, and keeps the tag history, the overrun discard,
  the inactivity timeout, the tail guard, the stream flags and the stream
  progress reports.
  It issues one chunk of 16 job-aligned LLRs per cycle.
* ``wz_ingress_snap`` is the registered view of the job table as seen from
  job *seq*.
* ``wz_ingress_cancel`` discards the rest of each cancelled stream up to its
  TLAST (deadline mode only).
* ``wz_ingress_skid`` is the two-beat input slice that drives TREADY from a
  register.
* ``wz_ingress_gold`` produces 16 bits of the scrambling sequence per cycle.
* ``wz_ingress_pack`` cuts the chunks into blocks with a carry register and a
  16-lane rotator.
* ``wz_ingress_stats`` adds the saturation count, magnitude sum and DTX
  decision and holds the output queue.
* ``wz_ingress_pkg`` holds the chunk kinds (data, fill, abort) and the chunk
  type.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``llr_req_i`` / ``llr_rsp_o``
     - in / out
     - AXI4-Stream, TUSER is the tag
   * - ``slots_i``
     - in
     - Per-slot busy, ready, accepted, abort, closing, lap, takes_beats,
       requested and cancelled, the head index and MODE.DEADLINE, same cycle
       as the table
   * - ``tags_i``
     - in
     - The eight job tags, same cycle as the table
   * - ``ctx_slot_o`` / ``ctx_i``
     - out / in
     - Context of the current job (G, C_INIT, DESCR_OFF), one cycle after the slot
   * - ``pack_ctx_slot_o`` / ``pack_ctx_i``
     - out / in
     - Context of the packer's job (ring index, C, E0, E1, N_E0), one cycle after the slot
   * - ``regs_i``
     - in
     - DTX_THRESH and TIMEOUT
   * - ``beat_o`` / ``beat_valid_o`` / ``beat_ready_i``
     - out / out / in
     - Block-aligned beats to wz_rr, block info on the last beat
   * - ``ing_flags_o`` / ``ing_flags_valid_o``
     - out
     - One pulse per TRUNCATED, OVERRUN or TIMEOUT event of an accepted job
   * - ``ing_stream_o`` / ``ing_stream_valid_o``
     - out
     - Stream progress of a requested job (``wz_ing_stream_t``, first beat
       taken and TLAST taken), deadline mode only
   * - ``stray_o``
     - out
     - One pulse per beat dropped because its tag matched nothing

TREADY, ``beat_valid_o`` and the pulses are low in reset. wz_top connects the
progress port to wz_jobq.

Pipeline
--------

.. code-block:: text

   stream --> input slice (2) --> policing --> issue reg --> clamp, descramble --> chunk FIFO (4)
          --> pack reg --> magnitudes --> beat sums --> block sums --> DTX
          --> output FIFO (8) --> wz_rr

The input slice has a head register and a spare register. Port TREADY is a
flop that is high while the spare is empty, so no input reaches it in the
same cycle. The
policing decides on the head beat and pops it with its own ready, which is
combinational from the head. It compares TUSER with the current tag, the
tags of up to seven later jobs and the eight history tags, all held in
registers, so the path is one 16-bit compare and a small OR tree. The slice
moves one beat per cycle when the policing pops every cycle, so the rate is
unchanged and every decision comes one cycle after the beat was taken.

The snapshot of the job table is registered relative to the sequence counter.
A slot holds job *seq* + k when its lap bit equals bit 3 of *seq* + k. Job
*seq* has left the table when the head index in the slot state (the sequence
of the next job to take a slot) is past *seq* and its slot no longer holds it,
and it is then skipped. The full 16-bit index is compared, because a run of
departed jobs could be longer than the eight slots. Jobs complete in sequence
order and no state holds *seq* at a job that has left, so this is a guard
rather than a case we expect. A later job is compared with the head beat only
when it takes a stream, which in deadline mode means that its stream was
requested. After the counter moves we wait one cycle for a fresh snapshot, and
a job then spends one cycle in ``JOB_LOAD``. The context port is driven with
the slot of *seq* at all times, and since *seq* holds still from ``JOB_IDLE``
into ``JOB_LOAD``, G, C_INIT and DESCR_OFF have arrived when the job loads.
Between the last beat of one job and the first beat of the next, the policing
takes no beat for three cycles, and the slice absorbs two of them before
TREADY falls.

The issue register holds the raw beat and its 16 sequence bits. The next
stage clamps -128 to -127, negates the lanes whose bit is 1 and writes the
chunk FIFO. Fill chunks carry zeros and bypass the descrambler. DESCR_OFF is
latched at job load. For a job with DESCR_OFF set the sequence bits enter the
issue register as zeros, so its lanes are only clamped. The gate is one AND in
front of that register, and the generator keeps stepping as usual.

The stages after the pack register never stall. The output FIFO gives credit
for everything in flight, and the packer emits only while
occupancy plus the beat in its own register is below the FIFO depth. So
``beat_ready_i`` reaches no further back than the FIFO, and back-pressure
reaches the stream through the chunk FIFO count, which gates the policing's
ready and, once the slice is full, TREADY.

Throughput is one stream beat per cycle. The packer emits one output beat per
cycle, and a block costs ceil(E_r / 16) beats, so a job needs at most one
extra cycle per block over its ceil(G / 16) input beats. The chunk FIFO
absorbs most of these cycles.

Scrambling sequence
-------------------

The generator keeps the x1 and x2 windows x(m) to x(m + 30) of TS 38.211
clause 5.2.1, with x(m) in bit 0. At job load x1 takes a constant (the window
after 1600 steps from 1) and x2 takes M times C_INIT, where column j of the
31 x 31 GF(2) matrix M is the window after 1600 steps from 2^j. Both
constants come from elaboration-time functions, and the run-time load is an
XOR of up to 31 columns. A 16-step advance needs only bits 0 to 18 of the old
window, so each new bit is an XOR of two (x1) or four (x2) old bits. The
sequence advances only on beats the current job consumes, so n counts the
job's received LLRs and beats are always job-aligned.

Block alignment
---------------

Chunks arrive aligned to the job, and block r starts at job position S_r.
The packer keeps the last chunk in a carry register with a pointer to its
first pending lane. An output beat takes the pending carry lanes followed by
the low lanes of the chunk at the head of the FIFO, which is a rotation of the
32-lane pair by the pointer. The head chunk is popped only when the beat
needs lanes from it, and lanes past the block end are zero. When a block ends
inside the carry, the next block starts from the same carry at the new
pointer, so blocks shorter than 16 LLRs cost one cycle each.

At the first chunk of a job the packer spends one cycle loading the ring
index, C, E0, E1 and N_E0 from its own context port. While a job is loaded
(and while the chunk FIFO is empty) the port reads the slot after the last
job, so the context of the next job in ring order is already there when its
first chunk reaches the head. A chunk of any other slot is read first and
loads one cycle later, which happens only when the job before it in ring
order sent no chunks. After reset the read-ahead slot is 0, where the first
job is placed. The job unloads with its last
block, and the carry is dropped there because the last chunk of a job holds
G mod 16 valid lanes.

Block statistics
----------------

Four stages follow the pack register. The first forms lane magnitudes, the
saturation flags (magnitude 127) and pair sums, and multiplies DTX_THRESH by
E_r. The second adds the beat, the third accumulates the block and the fourth
compares MAG_SUM with the product. Fill lanes are zero, so they add nothing.
An abort marker is never flagged DTX.

Policing state machine
----------------------

.. list-table::
   :header-rows: 1

   * - State
     - Job
     - Beats
   * - ``JOB_IDLE``
     - None current, or the snapshot is stale
     - Beats of history tags are dropped once the snapshot is fresh, job
       *seq* has not left the table and no fetched job is unvalidated,
       others wait
   * - ``JOB_LOAD``
     - Job *seq* becomes current, sequence and counters load. A job that takes
       no stream closes here (see Deadline mode).
     - Wait
   * - ``JOB_STREAM``
     - Accepted, still expects LLRs
     - Rules 1 to 4, timeout, tail guard
   * - ``JOB_REJECT``
     - Rejected, until TLAST, another job's tag, the timeout or the tail guard
     - Rules 1 to 4, timeout, tail guard, no output
   * - ``JOB_FILL``
     - Closing with zero fill, one chunk per cycle
     - History tags dropped, others wait
   * - ``JOB_ABORT``
     - Closing by abort, one abort chunk
     - History tags dropped, others wait

A rejected job that completes between the snapshot and ``JOB_LOAD`` has
left its slot by then, and ``JOB_LOAD`` skips it like a departed job, with
the tag and takes-beats bit of the slot's copy, rather than reading the
slot's live state.

In every state a beat of a history tag waits, like a stray one, while a
job in the table has been fetched but not validated: that job may reuse the
tag (tags need be unique only among the jobs in the table) and then claims
the beat by rule 1 or 2 once it is validated.

DUP_TAG and DESC_ERR jobs close in ``JOB_LOAD`` without taking a beat. Every
job that closes takes a place in the 8-entry history, these two included,
because they also close at the stream, but a job that takes no beats enters
no tag: its entry is pushed with its valid bit clear. A DESC_ERR job's tag
reads as 0 from the job queue and is no tag of the job, and a DUP_TAG job's
tag is that of an older job, whose own entry covers its late beats. A job
skipped because it has left the table is pushed as well. Its slot may by then
hold the job eight later, so each slot keeps a copy of its tag and of whether
its job takes a stream, written while the slot holds job *seq* + k (the head
index lies 1 + k to 8 + k past *seq*).

An accepted job that takes its G LLRs without TLAST closes at once and opens
the overrun discard, which holds its tag, slot and ring index. The next job
becomes current in the same step, so its abort and its timeout act even if
the stream stops there. In every state a head beat with the discarding tag is
taken by the discard, ahead of the current job, and the first one sends
OVERRUN for the departed job. TLAST on such a beat, or a head beat with
another tag, ends the discard, and that other beat is then judged as usual.
If the current job sends a flag in the same cycle (its abort or its timeout),
the first discarded beat waits one cycle so that both flags go out.

While job *seq* has left the table the later jobs compared stop one short of
the table, whose oldest job may be *seq* + 1, so a beat of job *seq* + 8
matches no later job. ``JOB_IDLE`` therefore drops nothing by rule 3 until
the skip has reached a job in the table or one not yet fetched, and not in
the stale cycle after a step either. Otherwise such a beat that reuses the tag
of a recently closed job (legal once that job has left the table) would be
lost.

A beat that matches a later job while the current job still expects LLRs
takes TREADY low for that cycle and closes the current job (truncated and
zero-filled if accepted). The beat is judged again once the next job is
current, so a run of lost streams closes one job after another until the
beat's own job takes it. Beats with no match wait while any job in the table
is fetched but not validated, and are dropped with ``stray_o`` otherwise.

The inactivity counter runs in ``JOB_STREAM`` and ``JOB_REJECT`` in every
cycle with no head beat and TREADY high. TREADY in ``JOB_STREAM`` is then the
chunk FIFO credit, so back-pressure alone cannot advance it. A head beat
dropped by rule 3 or 4 or taken by the overrun or cancel discard advances the
tail guard instead. Its limit is the parameter ``TAIL_LIMIT``, which defaults
to ``TAIL_GUARD_BEATS`` of ``wz_ingress_pkg`` (2^20, the beats of the largest
G). Both counters clear at job load and at every consumed beat, both are off
with TIMEOUT 0, and a beat held back advances neither. The tail guard closes
the job in the cycle after its count reaches the limit. The decision then
rests on the registered count alone, so its 21-bit compare sits beside the tag
compares rather than behind them.

An abort of the current accepted job sends one abort chunk. The packer treats
it as zeros up to the end of the block in progress (a block is in progress
once any of its LLRs has been received) and then emits an empty marker for
every remaining block (count 0, first and last set, BF_ABORTED). A job
aborted before it becomes current gets markers for all C blocks.

Deadline mode
-------------

With MODE.DEADLINE set, a job takes beats only when the requested bit of its
slot is set. The bit must be final by the time the job is validated in its
slot, which ``wz_ingress_police`` asserts. ``JOB_LOAD`` decides as follows:

.. list-table::
   :header-rows: 1

   * - Job at load
     - Outcome
   * - DESC_ERR or DUP_TAG
     - Closes without beats, as in in-order mode
   * - Rejected
     - Closes at once without beats. Rejected jobs never have a request, so
       ``JOB_REJECT`` is not used in this mode.
   * - Accepted, and without a request, aborted or cancelled
     - TRUNCATED flag and one abort chunk, so all C blocks leave as empty
       markers with BF_ABORTED. A requested job also opens a cancel entry.
   * - Accepted and requested
     - ``JOB_STREAM`` as in in-order mode

A job without a request still takes its place in the tag history, but enters
no tag, and it is never compared as a later job. A beat with its tag is
therefore stray.

In ``JOB_STREAM`` the cancelled bit of the slot acts like the abort bit. The
job sends TRUNCATED and its abort chunk, and its tag opens a cancel entry that
records whether its stream had begun.

``wz_ingress_cancel`` has two entries, oldest first, each with the tag, slot,
sequence and begun bit of a cancelled stream. In any state a head beat whose
tag matches an entry is taken by the oldest such entry, after the overrun
discard, which keeps priority. Such a beat is neither stray nor dropped, but
while a job is current it counts towards that job's tail guard, as an overrun
beat does. An entry ends with its TLAST. Streams arrive in request
order, so when the current requested job takes a beat, every entry is
dropped. A third cancel while two entries are open pushes out the oldest,
whose late beats then fall to the tag history. Only a source that breaks the
TLAST rule gets there, and the timeout stays the guard against such a source.

Stream progress is reported for requested jobs only:

* ``first`` when the first beat of the stream is taken, by the job itself or
  by its cancel entry when the stream had not begun,
* ``last`` when its TLAST is taken, by the job, by its overrun discard or by
  its cancel entry.

A report is sent only while the job still holds its slot, because a
cancelled job can complete before its TLAST arrives. Reports are registered
and leave in the cycle after the policing takes the beat. In in-order mode no stream is cancelled and no progress is
reported, both asserted, and the snapshot asserts that the jobs taking beats
are exactly those with ``takes_beats``.

Settled points
--------------

The interface specification leaves a few cases open. We settled them as
follows, and the testbench model follows the same choices.

* OVERRUN is flagged at the first beat with the job's tag after its G LLRs,
  not when the G-th LLR arrives without TLAST.
* A rejected job is closed by a beat of a later job (rule 2), by TLAST, by
  the timeout, by the tail guard or by an abort. A foreign beat is dropped by rule 4 and does not
  close it.
* An abort of an accepted job that has not received G LLRs reports TRUNCATED,
  even when no zero fill was needed. The zero-filled block in progress gets
  BF_TRUNCATED, not BF_ABORTED.
* An abort that arrives after the job closed at the stream (including during
  its zero fill and its overrun discard) changes nothing at the stream. No
  abort ends the discard, because the abort bit of the slot may belong to the
  job that refilled it once the discarding job has completed, and ending the
  discard there would hand the rest of its beats to a later job with its tag.
* Rule-3 drops are not signalled. ``wz_events_t`` has one stream event, which
  is used for STRAY, so CNT_DROPPED sees only rule-4 drops.
* A job in ``JOB_REJECT`` whose slot no longer holds it is closed, and in
  ``JOB_IDLE`` a missing job *seq* is skipped once it has been fetched. This
  covers a rejected job completed by wz_out before its stream ends.
* Stream flags carry the job's ring index, and wz_jobq drops a flag whose job
  has left its slot. An overrun beat that arrives after its job completed
  therefore sets no flag on the job that refilled the slot.

The unit expects every fetched job, DESC_ERR included, to reach ``ready``,
and ``accepted`` to stay set after an abort.

Verification
------------

The testbench in ``dv/unit/ingress`` keeps a hand-built job table, derives
the slot state and tags from it in the same cycle and answers both context
reads from a register one cycle after the slot. It drives the stream from a
case file, with random source gaps and random ``beat_ready_i``
back-pressure, and checks every output beat, every block info, every flag
pulse, every stream progress report and the stray count. The deadline-mode
cases set MODE.DEADLINE in the slot state and raise the requested and
cancelled bits as wz_jobq would. The bench sets ``TAIL_LIMIT`` to 256, so that
a case reaches the tail guard in a few hundred beats, and every case file
states the limit it was written for. ``gen_cases.py`` writes the cases and their
expected results from a model written against the specification, with the
scrambling sequence taken from py3gpp's ``nrPRBS``. ``run.sh``
builds into ``build/ingress`` and runs every case.

.. list-table::
   :header-rows: 1

   * - Case
     - Checks
   * - back_to_back
     - Five jobs, E not a multiple of 16, blocks of 1 to 251 LLRs
   * - g_not_multiple
     - G mod 16 nonzero, no gaps and no back-pressure
   * - saturation
     - -128, -127 and 127 inputs, SAT_CNT
   * - descr_off
     - Jobs with DESCR_OFF 1 and 0 back to back, extreme values passed through
       with the clamp only, a truncated DESCR_OFF job with zero fill
   * - early_tlast
     - TLAST before G, zero fill, later beats of the job dropped silently
   * - overrun
     - Extra beats ended by TLAST, and by another job's tag
   * - foreign_tag
     - Unknown tags inside and between jobs, STRAY count
   * - late_beats
     - Beats of a closed job with no job current and inside the next job
   * - lost_streams
     - Two lost streams closed by a later job's beats
   * - timeout
     - Gaps shorter than TIMEOUT, then a timeout of an accepted and a rejected job
   * - late_tail
     - A job timed out and zero-filled, then the rest of its stream back to
       back, more beats than TIMEOUT, dropped by rule 3 while the next job is
       current. The next two jobs take their own beats.
   * - overrun_tail
     - 150 overrun beats back to back with TIMEOUT 60, then two clean jobs
   * - abort_tail
     - The rest of an aborted job's stream, more beats than TIMEOUT, then a
       clean job
   * - late_tail_validate
     - As abort_tail, with the late beats waiting at the head until the next
       job is validated
   * - tail_guard
     - Stray beats one short of the tail guard, then a beat of the current
       job, then stray beats up to the guard, which closes the job with
       TIMEOUT before its next beat. A rejected job meets the same run, which
       only the assertions check, since it has no output.
   * - tail_guard_overrun
     - An overrun discard longer than the tail guard closes the next job
       before its beats arrive, and the job after it takes its own
   * - backpressure
     - TIMEOUT 8 with the sink held for 300 cycles, no timeout
   * - abort
     - Abort mid-block, at a block boundary, before the job is current, of a rejected job
   * - overrun_abort_refill
     - Job 0 overruns and completes in its discard, job 8 refills its slot and
       is aborted, job 9 takes job 0's tag, then job 0's last beats and job
       9's stream
   * - overrun_abort_own
     - The same with job 0 itself aborted in its discard
   * - overrun_stop
     - Job 0 overruns by one beat and the stream stops for good. The next
       job and a rejected one time out, an aborted one closes by its abort
       and the last one times out
   * - rejected_departed
     - Two rejected jobs leave the table while job 0 streams, so both are
       skipped. Beats of their tags inside the next job's stream are dropped
       silently
   * - dtx
     - MAG_SUM exactly at and one below DTX_THRESH times E_r
   * - rejected
     - Rejected job's beats discarded, DUP_TAG and DESC_ERR take no beats
   * - wait_validation
     - A later job's beat waits until that job is validated
   * - recycle
     - 14 jobs through 8 slots
   * - throughput
     - No gaps, one beat per cycle plus at most one cycle per block
   * - rejected_silent, rejected_then_silent
     - A rejected job between two accepted ones, closed by the timeout, and a
       silent job timed out behind it
   * - silent_departed
     - DESC_ERR and DUP_TAG jobs skipped after leaving the table, a later beat
       with tag 0 is stray
   * - reuse_unvalidated
     - Beats of a reused tag wait for the unvalidated job that owns them
   * - dl_no_stream, dl_no_stream_lead
     - Deadline mode: a job without a request, a rejected job, a DESC_ERR
       job, an aborted job without a request and a DUP_TAG job between two
       requested jobs with the timeout off, and the same with the first
       requested job after them
   * - dl_cancel_before
     - Cancels of two streams that have not begun, each answered by one TLAST
       beat
   * - dl_cancel_first, dl_cancel_mid
     - Cancel after the first beat and in mid-stream, the rest discarded up
       to TLAST
   * - dl_cancel_two
     - Two cancelled streams discarded at once, one begun and one not
   * - dl_overrun_cancel
     - An overrun discard open while a stream that has not begun is
       cancelled
   * - dl_progress
     - First and last reports for single-beat, early-TLAST, whole and
       overrun streams
   * - dl_guard
     - A requested stream timed out, and a cancelled stream without TLAST
       ended by the next stream, its late beat falling to the history
   * - dl_cancel_long
     - A cancel discard longer than TIMEOUT back to back, after which the next
       job takes its own beats
   * - dl_foreign
     - Beats with the tag of a job without a request and of a rejected job
       are stray
   * - random_*
     - Three random job sets, about one job in three with DESCR_OFF

The seed is set with ``SEED``. The bench stops with a failure after 200,000
cycles. At seed 1 ``run.sh`` reports 45 passed, 0 failed.
