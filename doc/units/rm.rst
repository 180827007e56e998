Rate matcher
============

wz_rm takes the encoded blocks of wz_enc in job order, selects the E_r coded
bits of each block from its circular buffer, interleaves them over Qm rows and
writes the G bits of the job to OUT_ADDR on the AW, W and B channels of the
system port (ID 4). After the last write response of a job it reports the job
to wz_dlq. The unit has four files:

* ``wz_rm`` takes the blocks, sets up each job, schedules the column reads and
  merges the rows into 16 output bits per cycle.
* ``wz_rm_row`` is one interleaver row with its column pointer, its bit budget
  and a 128-bit queue.
* ``wz_rm_wr`` packs the output bits into 128-bit beats, issues the bursts and
  counts the write responses of each job.
* ``wz_rm_pkg`` holds the constants and the item type they share.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``cw_i`` / ``cw_valid_i`` / ``cw_ready_o``
     - in / out
     - Encoded block or end marker, with its codeword buffer
   * - ``cw_rd_valid_o`` / ``cw_rd_buf_o`` / ``cw_rd_col_o``
     - out
     - One codeword column read per cycle, columns 2 to 67
   * - ``cw_rd_data_i``
     - in
     - Column data, lane 0 in bit 0, CW_RD_LAT (2) cycles after the request
   * - ``cw_free_valid_o`` / ``cw_free_buf_o``
     - out
     - Pulse when a codeword buffer is no longer read
   * - ``ctx_slot_o`` / ``ctx_i``
     - out / in
     - Job context (``wz_dl_rm_ctx_t``), one cycle after the slot
   * - ``axi_req_o`` / ``axi_rsp_i``
     - out / in
     - AW, W and B of the system port, AR and R unused
   * - ``done_o`` / ``done_valid_o`` / ``done_ready_i``
     - out / in
     - Slot, blocks written, end cause and write error of a finished job

Type parameters carry the AXI structs and the context struct. ``CFG.lanes``
sets the width of the column shifter, and lanes above it are never read.

Job setup
---------

A hand-over is taken into a one-entry register as soon as that register is
free. The first block of a job waits until the previous job has left the rows
and the merge, then the context is latched from ``ctx_i`` and four sequential
dividers (``wz_seg_div``) run in parallel. They give K' div Zc and Ncb div Zc,
which become the last column before the filler and the last column of the
circular buffer together with the lanes used in each, and E0 / Qm and E1 / Qm,
the number of bits each row takes from a block. The setup costs about 30 cycles
per job and nothing per block. No row ever divides.

The column walk of a row follows three rules:

* After the last lane of the column before the filler, the row continues at
  column 22 (BG1) or 10 (BG2), lane 0, because K is a whole number of columns.
  When K' is a multiple of Zc, the column before K' is the last one used.
* After the last lane of the last buffer column, the row continues at column 2,
  lane 0. With limited-buffer rate matching this column can be partial.
* Every other column is used from lane 0 to Zc - 1.

Block flow
----------

A block of an open job is dispatched once every active row has taken its
previous start point. Each row then holds the new start point
(``row_start[e_sel][row]`` of the context, e_sel = blk >= N_E0) and its budget
as pending, and switches to it when its budget for the current block reaches
zero. The rows can therefore fetch the next block while the merge still drains
the current one, and the only cost of a block boundary in steady state is one
cycle of the merge. Up to four blocks and end markers wait in a merge queue in
job order.

End markers hold no codeword buffer and go straight to the merge queue. When
an end marker reaches the head, the partial beat of the job is completed with
zeros and written, and the job is reported with the blocks merged so far.

Row streams
-----------

Each row keeps its column, lane, lanes left in the column and the next column
with its lane count, so a column change never waits for a comparison. A read
request for a row carries min(32, lanes left, budget) lanes. A row asks for a
read while its budget is nonzero and its queue has room for 32 more bits,
counting the bits in flight, so a queue of 128 bits never overflows.

One read per cycle is granted round robin over the rows that ask. The request
is registered, the column arrives CW_RD_LAT cycles later, the lanes of the
request are shifted down to bit 0 and the chunk is appended to the row queue in
the next cycle. A budget of exactly E_r / Qm per row means that no bit is
fetched twice and the queues hold the next block's bits behind the current
one's.

A buffer is freed when every active row has fetched its last chunk from it and
no read of it is left in the pipeline. wz_enc reuses a buffer only after the
free.

Merge
-----

Output bit t of a block comes from row t mod Qm, element t div Qm. With a
phase p = (bits merged) mod Qm, bit j of a 16-bit word comes from row
(p + j) mod Qm at offset (p + j) div Qm, less one if that row is below p. The
phase stays 0 for Qm 1, 2, 4 and 8 and steps through 0, 4 and 2 for Qm 6. A
word is merged when every row holds its share, and the last word of a block
carries E_r mod 16 bits (or 16). The divisions by Qm in this table are of loop
constants, so they are fixed tables.

Output
------

The merged words go to ``wz_rm_wr``, which packs them least significant bit
first into 128-bit beats with no gap between blocks, and mirrors each byte on
W, so bit t of the job lands at bit 7 - (t mod 8) of byte OUT_ADDR + t / 8. At
the end of a job the partial beat is written with zeros above the last bit and
strobes up to byte ceil(bits / 8) - 1 of the beat. A job with no bits writes
nothing.

Beats wait in a 32-beat FIFO. A burst is 16 beats, shorter only where it ends
at a 4 KB boundary or at the end of the job, and gets its address only when all
of its beats are buffered. The testbench fails a job that has a burst after a
short one. W is offered together with AW, and AW can run two bursts ahead of W.
The burst queue, W beat counter and byte mirror are the common ``wz_w_issue``.
Its bursts carry only their length, because the strobes travel with each beat.
A new job starts packing only after every burst of the previous one has its
address, so the buffered beats always belong to one job.

The job's report is queued (four entries) with its number of bursts when its
last address is issued. Write responses count against the oldest unreported
job. Once that job has all of them, B is held off for the cycle in which the
report is taken. A response with SLVERR or DECERR sets ``out_err`` and the job
goes on with its remaining writes.

Measured rate
-------------

Rates are from the ``measure`` run of the testbench (no back-pressure, seed
1). Bits per merging cycle count the cycles in which a block is being merged,
including the first fill of the rows. The job figure runs from the job's first
hand-over, or from the previous job's last bit, to the job's last bit, and
includes the job setup.

.. list-table::
   :header-rows: 1

   * - Case
     - Bits per merging cycle
     - Bits per cycle over the job
   * - BG1 Zc 384 Qm 8, 10 blocks, E 8,920 and 8,928
     - 15.96
     - 15.85
   * - BG1 Zc 384 Qm 8, 3 blocks, E 8,928
     - 15.89
     - 15.58
   * - BG1 Zc 384 Qm 1 and 6, 2 or 3 blocks
     - 15.84 to 15.92
     - 15.41 to 15.52
   * - BG2 Zc 208 and 288, Qm 1 and 2
     - 15.61 to 15.82
     - 14.00 to 14.95
   * - BG1 Zc 16, Qm 1, 2 and 8, one block of 3,200 bits
     - 15.09 to 15.61
     - 13.17 to 13.56
   * - BG1 Zc 8, Qm 8
     - 7.72
     - 7.02
   * - BG2 Zc 2, Qm 1, 2 and 8
     - 1.75 to 1.94
     - 1.03 to 1.63

In steady state the rate is 16 bits per cycle for Zc of 16 and above, except
at Zc 36 with Qm 1, where the one row reads each column as 32 bits and then 4
and falls below 16 bits per cycle. No case of the bench covers Zc 36. The
shortfall of short jobs is the first fill of the rows (about 12 cycles, one
read per row plus the read latency) and the job setup. Below Zc 16 a read
returns at most one column, so the rate is at most Zc bits per cycle. At Zc 16
the reads that start inside a column or end at the filler or at Ncb return
fewer than 16 bits, which costs a few percent.

For the downlink slot (141 blocks of about 8,900 bits at Zc 384) the job takes
about 78,800 cycles, 16 bits per cycle with one cycle per block boundary
and the first fill.

Verification
------------

The testbench (``dv/unit/rm``) plays wz_enc with two codeword buffers and
checks that every read and free names a buffer the unit owns. It answers the
context port one cycle after the slot, and it has an AXI write slave that
checks IDs, burst length, the 4 KB rule, WLAST, that every byte is written
once, and that the beats of a burst are all offered once its address is taken.
After the run every output byte is compared and no byte outside the expected
output may have been written. ``run.sh`` builds into ``build/rm`` and prints
``N passed, M failed``.

``gen_cases.py`` writes 24 jobs. The expected bits come from the reference
model (``rm.rate_match`` with ``seg.validate``), which must agree with a
per-bit walk written from the interface specification for every block, and
with py3gpp ``nrRateMatchLDPC`` for the 16 complete one-layer jobs without
limited buffer. Every lane of a codeword column is random, filler and lanes
above Zc included, so a misplaced read changes the output. The jobs cover:

* Qm 1, 2, 4, 6 and 8, BG1 and BG2, RV 0 to 3, Zc 384, 288, 208, 64, 28, 16, 8
  and 2, one to ten blocks, and two and three layers.
* Repetition (E above Ncb at Zc 28, 16 and 2) and filler (Zc 2, BG2, F 12).
* Limited-buffer rate matching with Ncb 19,000 at Zc 384 (a partial last
  column) and Ncb 300 at Zc 28 with repetition.
* Three blocks with E 3,000, 3,000 and 3,001 at Qm 1, so blocks meet inside a
  byte, and a job whose last beat holds 125 bits.
* End markers after one block (payload error), before the first block and
  after two blocks (abort), and after one block at Zc 384.
* SLVERR on the first or second burst of a job, and OUT_ADDR near a 4 KB
  boundary.

.. list-table::
   :header-rows: 1

   * - Run
     - Stimulus
     - Result
   * - ``stall``
     - 30 % hand-over gaps, AW ready 60 %, W ready 70 %, B after 0 to 40
       cycles, done ready 50 %
     - 24 passed, 0 failed
   * - ``heavy_stall``
     - 70 % gaps, AW ready 25 %, W ready 30 %, B after 0 to 200 cycles, done
       ready 10 %
     - 24 passed, 0 failed
   * - ``measure``
     - No back-pressure
     - 24 passed, 0 failed

Lint (Verilator ``-Wall`` and slang) of the unit alone is part of the run.
