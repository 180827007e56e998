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
          +-----v---------------------v---+  job table  +-------------+------------+
          | wz_jobq  registers, rings,     |------------>| wz_out  reorder buffer,  |
          |          validation            |  (by slot)  |  desegmentation, TB CRC  |
          +-----+-----------^--------------+             +-------------^------------+
                | request   | response                                | hard bits, results
          +-----v-----------+----+                         +-----------+-----------+
          | wz_seg  divider      |                         | wz_engine | wz_engine |
          +----------------------+                         |  ctl, dp, |  ctl, dp, |
   s_llr  +------------+   +-------+   +--------------+    |  crc      |  crc      |
   ------>| wz_ingress |-->| wz_rr |-->| wz_dispatch  |--->+-----------+-----------+
          +------------+   +-------+   | 4 soft bufs  |
                                       +------^-------+
                                              | prefill, write-back reads
                                       +------v-------+
                                       | wz_harq      |<----> m_axi_harq
                                       +--------------+

We pass only tags between units. A job lives in one place, the job table in
wz_jobq, which every unit reads by slot. A block carries its tag (slot, ring
index, block index, last), its reorder entry, its soft buffer and the
per-block state that ingress measured (``wz_blk_info_t``).

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
   * - wz_jobq
     - APB registers and interrupt, descriptor fetch, validation, the job table,
       completion ring indices, abort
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

Ordering
--------

Jobs occupy slots round-robin (job *i* in slot *i* mod 8), and every unit
walks the jobs with its own sequence counter, so no unit needs a queue of job
identifiers. Blocks take reorder entries round-robin in global block order.
Dispatch reserves the entry before the block starts, so the oldest block
always has a place to land and two engines finishing out of order cannot
deadlock the reorder buffer. wz_out releases entries in order, which also puts
completions in ring order.

Back-pressure runs from the engines to the stream. When no soft buffer is
free, rate recovery stalls and ingress lowers TREADY. No LLR is dropped.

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
