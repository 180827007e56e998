Ring fetch and registers
========================

The uplink, downlink and UCI queues run their descriptor rings by the same
rules, so the parts that do not depend on the descriptor layout or the job
table live once in ``rtl/common``. Each queue keeps its own table, validation,
descriptor field decode and page-specific registers.

* ``wz_ring_fetch`` compares the doorbell, issues the descriptor read, counts
  its beats, gathers the read error and records which slots hold a stored
  descriptor.
* ``wz_ring_regs`` is the register structure of a ring page: the APB slave,
  the ring bases and indices, halt and restart, the abort request, IRQ_STATUS
  and IRQ_ENABLE, CNT_DONE, CNT_REJECTED and the interrupt.
* ``wz_ring_cmpl`` writes one 32-byte completion record and holds it for the
  rewrite after a completion write error. The uplink writes its completions
  in wz_out instead.

The fetch drives only the read channels of its ``axi_req_o`` and the writer
only the write channels, so a queue forms its system port as the OR of the
two.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Module
     - Parameter
     - Use
   * - ``wz_ring_fetch``
     - ``SLOTS``, ``DESC_W``, ``ID``, ``axi_req_t``, ``axi_rsp_t``
     - Job slots, descriptor bits (whole beats), AXI ID of the reads, system
       port structs
   * - ``wz_ring_regs``
     - ``PAGE``, ``ID_VALUE``, ``SLOT_IDX_W``, ``IRQ_W``, ``apb_req_t``,
       ``apb_rsp_t``
     - Offset of the page's ID register, its reset value, slot index bits (the
       busy count has one more), IRQ_STATUS bits
   * - ``wz_ring_cmpl``
     - ``ID``, ``axi_req_t``, ``axi_rsp_t``
     - AXI ID of the completion writes, system port structs

Fetch
-----

A fetch starts when the page is running, DESC_HEAD differs from DESC_TAIL,
the slot DESC_HEAD mod SLOTS is free and DESC_HEAD - CMPL_TAIL is below the
ring size. ``fetch_o`` is high in that cycle, and the queue marks the slot
busy while the page advances DESC_HEAD. The read address
DESC_BASE + DESC_W / 8 (DESC_HEAD mod size) is registered, and the read is one
INCR burst of DESC_W / 128 beats. One read is outstanding at a time into a
reserved slot, so RREADY stays high from the address handshake to the last
beat and the read never holds the shared R channel.

Each beat is presented with its slot, its index and its data, and the queue
decodes its own fields from it in the same cycle. ``beat_err_o`` is the OR of
the error responses of the beats so far, so with ``beat_last_o`` it gives the
descriptor error. The stored and descriptor-error flags of a slot are cleared
by its fetch and set by its last beat, and ``stored_idx_o`` counts the
descriptors received, so validation can follow in ring order.

Registers
---------

The shared registers sit at the same offsets from the page base on every page
(0x000 uplink, 0x800 downlink, 0xC00 UCI). Any other offset of the page reads
``page_rdata_i``, which the page wrapper drives from ``page_addr_o``, and page
writes are seen on ``page_wr_o``. The wrapper also forms ``irq_set_i`` from its
events. Read data and PREADY are registered in the setup phase, so PADDR never
reaches PRDATA or PREADY in the same cycle. A cause raised in the cycle of its
write-one-to-clear stays set. A completion write error sets HALTED and records
the ring index of the failed completion, and RESTART clears HALTED.

Assertions
----------

* AR held and stable until ARREADY, read data only while a read is
  outstanding, with the unit's ID and RLAST on the last beat, beats only for a
  busy slot not yet stored, at most one descriptor between fetch and store,
  read channel quiet in reset.
* PREADY only in the access phase, PSLVERR never, the setup phase followed by
  its access phase, the busy count equal to DESC_HEAD - CMPL_HEAD, never a
  completion both written and failed, PREADY and ``irq_o`` low in reset.
* AW and W held and stable until ready, W after AW, BREADY with a write
  outstanding, write responses with the unit's ID, no new record while a
  failed one waits.

Verification
------------

The modules have no bench of their own. They are exercised through the
uplink, downlink and UCI queue benches (``dv/unit/jobq``, ``dv/unit/dlq``,
``dv/unit/ucq``) and the top-level tests that run rings. Mutant rows M16 and
M38 name lines of ``wz_ring_fetch``.
