Architecture
============

The block is one clock domain with one reset. Software-visible behaviour is
defined in the interface specification. This note describes how the units
divide the work and what passes between them.

Data flow
---------

.. code-block:: text

               APB              m_axi_sys AR/R                 m_axi_sys AW/W/B
                |                     |                               ^
          +-----v---------------------v---+  context    +-------------+------------+
          | wz_jobq  registers, rings,     |  ports and  | wz_out  reorder buffer,  |
          |          validation, job table |  slot state | desegmentation, TB CRC   |
          +-----+-----------^--------------+------------>+-------------^------------+
                | request   | response                                | hard bits, results
          +-----v-----------+----+                         +-----------+-----------+
          | wz_seg_arb, wz_seg   |                         | wz_engine | wz_engine |
          +----------------------+                         |  ctl, dp, |  ctl, dp, |
   s_llr  +------------+   +-------+   +--------------+    |  crc      |  crc      |
   ------>| wz_ingress |-->| wz_rr |-->| wz_dispatch  |--->+-----------+-----------+
          +------------+   +-------+   | 4 soft bufs  |
                                       +------^-------+
                                              | prefill, write-back reads
                                       +------v-------+
                                       | wz_harq      |<----> m_axi_harq
                                       +--------------+

    APB page 1                                                  m_axi_sys
          |                                                         ^
    +-----v-----+    +------------+    +---------+    +--------+    |
    | wz_dlq    |--->| wz_enc_src |--->| wz_enc  |--->| wz_rm  |----+
    | rings,    |    | TB and CB  |    | parity, |    | select,|
    | validation|    | CRC, filler|    | 2 cw    |    | inter- |
    +-----------+    +------------+    | buffers |    | leave  |
                                       +---------+    +--------+

We pass only tags between units. An uplink job lives in one place, the job
table in wz_jobq, and no other unit sees the table whole. Each consumer has
its own read port: it drives a slot and gets, one cycle later from a register
in wz_jobq, a context struct with only the fields it uses (``wz_ing_ctx_t``,
``wz_rr_ctx_t`` and so on in the package). The bits that change during a
job's life (busy, ready, accepted, abort, closing, the lap bit of the ring
index, takes-beats and the same-base HARQ wait) reach every consumer as
per-slot vectors in ``wz_slot_state_t``. Consumers latch the context when a
block or job starts. A block carries its tag (slot, ring index, block index,
last), its reorder entry, its soft buffer and the per-block state that ingress
measured (``wz_blk_info_t``).

The same-base wait is kept in wz_jobq as one mask per slot of the older jobs
in flight on the same 4 KB HARQ page. A mask is set when its job is accepted,
only from slots that are busy, accepted and not completing in that cycle.
Column j of every mask is cleared when slot j completes and when it is
fetched again, so a bit always names a live, older, accepted job. The wait of
slot s is its mask ANDed with busy, reduced by OR, and wz_harq samples it live
before every HARQ read and write of a block.

The downlink encode path follows the same scheme with its own job table of
four slots in wz_dlq and its own context ports. Its jobs pass through
wz_enc_src, wz_enc and wz_rm in ring order, one block at a time, as (slot,
block) tags with the block's data.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
   * - wz_jobq
     - APB registers and interrupt, descriptor fetch, validation, the job table,
       completion ring indices, abort, and in deadline mode the staging, the
       scheduler, the late scans and the LLR requests
   * - wz_seg
     - Segmentation and rate-matching parameters with one sequential divider
   * - wz_ingress
     - Stream policing, descrambling, block split, saturation and DTX metrics
   * - wz_rr
     - Row deinterleaving and saturating accumulation into the soft buffer
   * - wz_dispatch
     - Block sequencing, soft buffers with per-word valid bits, reorder-entry
       reservation, engine choice and port muxing
   * - wz_harq
     - HARQ prefill, integrity checks and write-back on the 256-bit master
   * - wz_engine
     - Layered offset min-sum decoder (wz_ldpc_ctl, wz_ldpc_dp) with the
       code-block CRC check
   * - wz_out
     - Reorder buffer, desegmentation, TB CRC, hard-bit, report and completion
       writes
   * - wz_dlq
     - Downlink registers (APB page 1), descriptor and completion rings,
       validation through the shared segmentation rules, abort
   * - Ring modules
     - Descriptor fetch, slot lifecycle, cross-slot rules, LDPC validation
       sequencer, page registers with a page per cell, and completion writer,
       shared by wz_jobq, wz_dlq and wz_ucq. wz_dlq and wz_ucq place them as
       one ring core, wz_ring_queue.
   * - wz_enc_src
     - Payload reads, TB CRC and CB CRC24B, code-block split with filler,
       systematic columns
   * - wz_enc
     - Parity at one circulant per cycle from the decoder's base-graph tables,
       two codeword buffers
   * - wz_rm
     - Bit selection from k0, bit interleaving, concatenation and coded-bit
       writes
   * - wz_sys_arb
     - Sharing of m_axi_sys by ID among the eight requesters

Ordering
--------

Jobs occupy slots round-robin (job *i* in slot *i* mod 8), and every unit
walks the jobs with its own sequence counter, so no unit needs a queue of job
identifiers. Blocks take reorder entries round-robin in global block order.
Dispatch reserves the entry before the block starts, so the oldest block
always has a place to land and two engines finishing out of order cannot
deadlock the reorder buffer. wz_out releases entries in order, which also puts
completions in ring order.

The system port is shared by wz_sys_arb. Each requester has its own AXI ID
(0 wz_jobq, 1 wz_out, 2 wz_dlq, 3 wz_enc_src, 4 wz_rm). AR and AW are granted
by round robin per burst, W follows AW order, and R and B return by ID through
two-entry slices, so no port input reaches a port output in the same cycle.
wz_seg serves both job queues through a round-robin request arbiter.

Back-pressure runs from the engines to the stream. When no soft buffer is
free, rate recovery stalls and ingress lowers TREADY. No LLR is dropped.

Deadline scheduling
-------------------

With MODE.DEADLINE set, the uplink serves up to four cells and picks the next
job by its deadline. This changes which job takes the next slot and leaves the
job sequence that every unit walks as it is. wz_top connects ``m_llr_req_o``
to the job queue and the stream progress of wz_ingress to wz_jobq.

* wz_jobq holds the cell pages, TIME and two staging entries per cell.
  It fetches round robin over the cells, validates in staging and moves one
  staged head into the next slot, no-stream heads first and then the earliest
  key. It issues requests and cancels on ``m_llr_req`` and scans the slots
  against TIME to raise the abort with a deadline cause.
* Each slot also records its cell and its ring index in the cell's rings.
  The cell and the requested, cancelled and deadline-abort bits reach the
  consumers in ``wz_slot_state_t``, and wz_out gets the ring index in its
  completion context.
* wz_ingress gives beats only to requested jobs, closes the others at once as
  aborted at entry, discards a cancelled job's beats up to its TLAST and
  reports the first beat and the TLAST of each requested stream to wz_jobq
  (``wz_ing_stream_t``).
* wz_harq needs no change. Blocks of a job aborted at entry pass the
  same-base wait as any aborted block, and a flush job writes its headers
  invalid.
* wz_engine kills a block in any phase within a few cycles of an abort (7 at
  worst in the unit bench, 40 asserted).
* wz_out writes each completion into its cell's ring, decides the DEADLINE
  status and the LATE flag, and reports a miss with each completion.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Instances
     - Organisation at 384 lanes
     - Wrapper
   * - Soft buffer
     - 4 buffers of 12 banks
     - 66 words of 256 bits per bank
     - wz_ram_1r1w
   * - Posterior
     - 1 per engine
     - 68 words of 3,840 bits
     - wz_ram_1r1w
   * - Check messages
     - 1 per engine
     - one record per row and lane
     - wz_ram_1r1w
   * - Reorder buffer
     - 1
     - 176 words of 384 bits
     - wz_ram_1r1w
   * - Job table
     - 1
     - 8 entries
     - flops
   * - Downlink job table
     - 1
     - 4 entries
     - flops
   * - Codeword buffer
     - 2
     - 68 words of 384 bits
     - wz_ram_1r1w

The RAM wrappers register their read data. Read data comes one cycle after an
enabled read and holds until the next read. A read of the address that is
written in the same cycle returns the old word.
