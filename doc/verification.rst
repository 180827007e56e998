Top-level verification
======================

The top-level testbench drives ``wz_top`` at its ports only, on the uplink
decode path and on the downlink encode path. It is written from the interface
specification and reads the vector files that the reference models write (see
*Vector files*). Every expected value comes from the models. The uplink model
is ``dv/model/wz_model/top.py`` and the downlink model is
``dv/model/wz_model/dl.py``, whose CRC, segmentation, encoding and rate
matching are checked against py3gpp in ``dv/model/tests/test_dl.py``. The
testbench never looks inside the design, except that the engine balance check
and the preemption time watch engine handshakes (see Engine balance and
Deadline scheduling).

Testbench
---------

The testbench is module-based SystemVerilog with tasks and runs on Verilator
with ``--timing --assert``. It is built into ``build/top/obj`` from
``rtl/wz.f`` and the files below. A second build in ``build/top/obj_engines1``
sets the testbench parameter ``ENGINES`` to 1, which gives ``wz_top`` a
configuration with ``CFG.engines`` = 1. Runs with ``+engines=1`` use it.

.. list-table::
   :header-rows: 1

   * - Module
     - File
     - Role
   * - ``wz_tb``
     - ``dv/tb/wz_tb.sv``
     - Top: ``wz_top`` with the default configuration, the models, the reset
       sequences, register programming, completion polling and the watchdog
   * - (include)
     - ``dv/tb/wz_tb_dl.svh``
     - Downlink side of ``wz_tb``: ring programming, polling, aborts,
       loopback, monitors and register checks
   * - (include)
     - ``dv/tb/wz_tb_uci.svh``
     - UCI side of ``wz_tb``: ring programming, polling, memory map and
       register checks
   * - ``wz_apb_master``
     - ``dv/bfm/wz_apb_master.sv``
     - ``apb_read`` and ``apb_write`` tasks
   * - ``wz_llr_source``
     - ``dv/bfm/wz_llr_source.sv``
     - Replays ``stream.txt`` on ``s_llr``
   * - ``wz_axi_mem``
     - ``dv/bfm/wz_axi_mem.sv``
     - AXI4 slave memory, one for the system port (128 bits) and one for the
       HARQ port (256 bits)
   * - ``wz_cmpl_checker``
     - ``dv/bfm/wz_cmpl_checker.sv``
     - End-of-run memory comparison and completion order
   * - ``wz_dl_checker``
     - ``dv/bfm/wz_dl_checker.sv``
     - Downlink descriptor, payload and completion reads and writes, coded
       bits of stopped jobs, loopback beats
   * - ``wz_uci_checker``
     - ``dv/bfm/wz_uci_checker.sv``
     - UCI descriptor and LLR reads, completion order, completion words and
       payload bytes
   * - ``wz_sva_top``
     - ``dv/tb/wz_sva_top.sv``
     - Concurrent assertions on the ``wz_top`` ports, bound into the design
   * - ``wz_tb_pkg``
     - ``dv/tb/wz_tb_pkg.sv``
     - Shared types and file readers

A run proceeds as follows:

#. ``config.txt`` is read, both memories are preloaded from ``mem_init.txt``,
   and the faults, the HARQ ranges and the stream are loaded. A missing or
   malformed file fails the run.
#. Reset is applied for eight cycles and released. ID is read in the first
   cycle after the synchronized release, then CTRL.
#. ID, an unmapped offset (0x0FC) and STATUS are read. The ring bases,
   RING_LOG2, DTX_THRESH and TIMEOUT are written, then CTRL with RING_EN and
   CMPL_IE. RING_LOG2 and TIMEOUT are read back.
#. The stream is enabled and DESC_TAIL is written with the job count. When
   the vectors hold ABORT writes, a second thread issues them during the
   polling below (see Job aborts).
#. The testbench waits for ``irq_o`` or 200 cycles, reads CMPL_HEAD and
   STATUS, and repeats until CMPL_HEAD equals the job count. A HALTED ring is
   restarted by clearing IRQ_STATUS.FATAL and writing RESTART.
#. CMPL_TAIL is written, and ``irq_o`` must be low four cycles later.
   IRQ_STATUS.CMPL, DESC_HEAD, CNT_DONE and STATUS are checked.
#. Both memories must go idle within 2,000 cycles. The counters and
   IRQ_STATUS are compared with the values implied by the expected
   completions. With every cause enabled ``irq_o`` must follow IRQ_STATUS,
   and it must drop after the causes are cleared.
#. The completion order, the descriptor reads, the write order and the
   memory contents are checked.

When the vectors hold downlink jobs (``dl_jobs.txt``), the downlink job set
runs beside the uplink one from step 4 on (see Downlink). The drain of step 7
then also waits for the last downlink completion.

The run prints one ``PASS`` or ``FAIL`` line. A failing run exits through
``$fatal``, so its exit status is nonzero.

Models
~~~~~~

The LLR source offers a beat in a cycle with probability ``100 - gap_pct``
percent and holds it while TREADY is low. Idle cycles carry random TDATA,
TUSER and TLAST. Beats that are never taken are reported as a note and are
not an error, because the specification lets a beat with no job wait forever.

Each AXI memory accepts up to 16 bursts per direction (48 on the HARQ port)
and answers them in order. Every burst draws a latency from
``[lat_min, lat_max]`` of its port. AWREADY, WREADY, ARREADY and RVALID are
each high with probability ``axi_ready_pct`` (80 by default). WREADY is held
low until the burst's address has been accepted. With ``sys_aw_ready_pct`` in
``config.txt`` AWREADY of the system memory is drawn with its own
probability, and with ``sys_w_before_aw`` the system memory also raises WREADY
while no write address is open. It then keeps the beats and gives them to the
next addresses in W order. A burst that holds a
``faults.txt`` address is answered with SLVERR on its first access only. An
errored read returns random data, and an errored write still stores its data,
as the model assumes for HARQ lines. With ``sys_write_hold N`` in
``config.txt`` the system memory holds AWREADY and WREADY low and raises no
write response for N cycles, counted from the first write address the block
offers.

Memory is a sparse byte array. Every burst is recorded with its address, beat
and byte counts, response and the cycles of its address handshake and, for
writes, of its response.

The system memory has four further controls, which the downlink tests,
``dr14_retx_same_cycle`` and ``overrun_at_record`` use:

- An ID map gives the expected read and write ID of every address range. The
  downlink rings, each job's payload and each job's coded-bit buffer are
  entered from the vectors. Addresses outside the map expect read ID 0 and
  write ID 1.
- ``slverr_beat ADDR`` in ``faults.txt`` answers only the read beat that holds
  ADDR with SLVERR, once, while the rest of its burst returns OKAY.
- A read hold stops R beats inside a range after a given count until the
  testbench releases it.
- A pair of gates holds the read beat at one address and the write response of
  the burst that holds another address. The ``meet`` steering of the
  testbench opens them in a chosen order (see Tests). An opened read gate
  presents its beat at once, without the random ready draw. The
  ``flag_meet`` steering arms the write gate at the first hard-bit or report
  write of a job, so that all of the job's write responses queue behind it.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - Outputs low while ``rst_n`` is low and for the two synchronizer cycles
       (TREADY, PREADY, ``irq_o``, every AXI VALID and READY)
     - ``wz_tb`` and ``wz_sva_top``
   * - ID reads 0x575A0100 in the first cycle after release, and CTRL reads 0
     - ``wz_tb``
   * - PREADY high in the first access cycle, PSLVERR never set
     - ``wz_apb_master`` and ``wz_sva_top``
   * - Stream beat held stable while TREADY is low
     - ``wz_llr_source`` and ``wz_sva_top``
   * - AR, AW and W held stable until READY
     - ``wz_axi_mem`` and ``wz_sva_top``
   * - INCR bursts of full width, no 4 KB crossing, aligned address, zero
       AxLOCK, AxCACHE, AxPROT and AxQOS
     - ``wz_axi_mem`` and ``wz_sva_top``
   * - AXI IDs: on the HARQ port read ID 0 and write ID 1. On the system port
       reads carry 0, 2 or 3 and writes 1, 2 or 4, and each burst carries the
       ID of the requester that owns its address range (job queue 0, output 1,
       downlink queue 2, payload reader 3, rate matcher 4)
     - ``wz_sva_top`` (ID sets) and ``wz_axi_mem`` (ID per range)
   * - WLAST on the last beat and only there
     - ``wz_axi_mem``
   * - On both ports, no W beat while the completed W bursts (WLAST
       handshakes) outnumber the AW handshakes, an AW in the same cycle
       counted, so W leads its address by the burst in flight at most
     - ``wz_tb``
   * - Partial strobes only on the last beat of a system write, full strobes
       on HARQ writes
     - ``wz_sva_top``
   * - BREADY high with a response pending on both ports, HARQ RREADY high
       with read data pending, system RREADY low for one cycle at most
     - ``wz_sva_top``
   * - Every HARQ write inside a range of ``harq_allowed.txt``
     - ``wz_axi_mem``
   * - CMPL_HEAD never decreases, never passes the completions written with
       OKAY, and ``irq_o`` is high once it passes CMPL_TAIL
     - ``wz_tb``
   * - Completion entries filled with OKAY in ring order, exactly 32 bytes
       each, none beyond the job count
     - ``wz_cmpl_checker``
   * - Memory equal to ``expect.txt`` byte by byte (only the bits of
       ``expect_mask.txt`` where a byte is listed there), no byte written on
       both ports, no written byte outside ``expect.txt``
     - ``wz_cmpl_checker``
   * - Uplink system reads only inside the descriptor ring, every descriptor
       up to the job count read exactly once (reads of downlink rings and
       payloads are taken out first)
     - ``wz_cmpl_checker``
   * - Hard-bit, report and HARQ write responses of an accepted job before its
       completion address is issued (ranges shared by two accepted jobs are
       skipped)
     - ``wz_cmpl_checker``
   * - CNT_DONE, CNT_REJECTED, CNT_BLK_FAIL and CNT_HARQ_ERR equal to the
       counts in the expected completions and reports, CNT_DROPPED equal to
       the beats the model drops by policing rules 3 and 4
     - ``wz_tb``
   * - IRQ_STATUS causes DESC_ERR, STRAY, HARQ_ERR, OUT_ERR and REJECT set
       exactly when the expected completions call for them, FATAL clear
       after a restart
     - ``wz_tb``
   * - ``irq_o`` equal to the OR of the set causes with IRQ_ENABLE at 0x7E,
       and low after write-one-to-clear
     - ``wz_tb``
   * - ABORT_STATUS 0 before the first abort, and 1 (found) or 2 (ignored)
       as expected after every ABORT write
     - ``wz_tb``
   * - Both engines start one block of a two-block job, and the job completes
       within the bound of Engine balance
     - ``wz_tb``, ``engine_balance`` only
   * - Run finished within ``max_cycles``
     - ``wz_tb`` watchdog
   * - Every completion address within the completion-time bound of its job,
       in runs that keep to the conditions of the bound
     - ``run_top.sh`` with ``python3 -m wz_model.faults bound``

A mismatch names the first ten wrong bytes with their address, the expected
and actual value, the port that wrote the byte and the record it belongs to.
The record is found from the descriptors in the preloaded ring: completion
entry and field, hard-bit byte and code block, report word, HARQ header word,
line lane or meta word. The model leaves hard-bit and report ranges out of
``expect.txt`` when one of their writes was faulted, so a system write inside
a job's hard-bit or report range is not reported as unexpected.

The dropped beat counts are taken from the model's ``# dropped beats`` comment
in ``expect.txt``. CNT_DROPPED and STRAY are skipped when that line is missing
or the stream was not fully taken. OUT_ERR is skipped when a job was aborted,
because ABORTED takes precedence over OUTPUT_ERR in the status. CNT_HARQ_ERR is
skipped when a report of an accepted job is left out of ``expect.txt``.

Reset test
----------

With ``+reset_mid_traffic`` the testbench picks a beat number at random on the
seed and asserts ``rst_n`` a few cycles after that beat is taken. Reset is
held for 3 to 20 cycles while the outputs are checked. After release, ID and
CTRL are read in the first cycle after the synchronized release. The memories
and the stream are then reloaded from the vector files and the whole job set
is run again and checked as above. The seed also selects the job set under the
reset (``back_to_back``, ``dr2_flush_then_retx``, ``multi_block`` or
``combine``).

Verilator starts every flop from a random value (``+verilator+rand+reset+2``).
A flop with an asynchronous reset keeps that value until the first clock edge
if its reset input starts low and never falls. The testbench therefore turns
assertions off at time zero and back on after two clock edges of reset, and
its own output check during reset also starts at the third edge.

Job aborts
----------

The effect of an abort depends on where the job is when the write lands, so
every abort is tied to observable events and the model predicts the outcome
for the whole window. The stream source can be held at a beat position
(``hold`` in ``aborts.txt``). An abort is then written once the held stream
has reached that position and its own trigger holds: a number of beats taken,
a number of HARQ read requests in the job's images, or a number of HARQ write
responses in them. For a ``beats`` trigger the testbench also waits until
DESC_HEAD has passed the job and the slowest descriptor read could have
returned, because an abort only finds a fetched job. After the write
ABORT_STATUS is read back, and once every abort is written the stream is
released. Beats of the aborted job that follow are dropped by the block.

Where the outcome depends on timing that the model cannot know, only those
bits are masked. This is the ITERATIONS field of a block stopped in an engine
and the job's largest ITERATIONS in its completion. SYN_OK, CRC_OK, flags,
hard bits, statistics and HARQ images are compared in full. The readings the
model takes where the specification is silent are listed in the model notes.
Each abort test ends with a clean job whose outputs are compared byte for
byte, and a model test checks that this job is predicted exactly as in a run
without the abort.

Engine balance
--------------

The ``engine_balance`` test decodes one job of two BG1 blocks at Zc 384 with
32 iterations and ET off. With ``engine_balance 1`` in ``config.txt`` the
testbench counts the start handshakes (``start_valid_i`` and
``start_ready_o``) of ``u_dut.g_engine[0].u_engine`` and
``u_dut.g_engine[1].u_engine`` and times each block from its start to its
result handshake. Each engine must start exactly one block. The job's
completion address handshake must come less than T_stream + 1.5 T_block
cycles after its first beat, where T_stream runs from the first to the last
beat taken and T_block is the longer of the two block times. Both blocks on
one engine would need about T_stream / 2 + 2 T_block.

Downlink
--------

The downlink job set runs in its own thread beside the uplink one. DL_ID
(0x575AD100), the unmapped offset 0xFFC and DL_STATUS are read. The ring
bases and DL_RING_LOG2 are written with DL_IRQ_ENABLE at 0, then DL_CTRL with
RING_EN. DL_RING_LOG2 and DL_STATUS are read back and DL_DESC_TAIL is written
with the job count. The thread reads DL_CMPL_HEAD every 100 cycles until it
equals the job count. A HALTED ring must show DL_IRQ_STATUS.FATAL and a
DL_FATAL_INDEX equal to DL_CMPL_HEAD, and it is restarted by clearing FATAL
and writing DL_RESTART. The run must need exactly the restarts that
``dl_restarts`` gives.

The downlink interrupt terms stay disabled until the end of the run, so
``irq_o`` follows the uplink alone during the uplink checks. The downlink
terms are checked last, with the uplink causes already cleared.

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - DL_ID, the unmapped offset and DL_STATUS after reset, DL_RING_LOG2 and
       RUNNING after programming
     - ``wz_tb_dl.svh``
   * - DL_CMPL_HEAD never decreases and never passes the downlink completions
       written with OKAY or the job count. DL_DESC_HEAD equals the job count
       at the end.
     - ``wz_tb_dl.svh``
   * - Every downlink descriptor up to the job count read exactly once, none
       beyond
     - ``wz_dl_checker``
   * - Every payload beat read at most once, every beat of a job that ends
       with OK or OUTPUT_ERR read, nothing read for a rejected or DESC_ERR job
     - ``wz_dl_checker``
   * - No job requests more payload beats than the limit in ``dl_jobs.txt``,
       which is 0 for a job aborted before its payload reader took it
     - ``wz_dl_checker``
   * - Every failed payload beat of ``faults.txt`` requested by the block
     - ``wz_tb_dl.svh``
   * - No payload read of a job issued after its failed beat (see below)
     - ``wz_tb_dl.svh``
   * - A named later beat of the failed block not yet requested at the
       failed beat's error response (see below)
     - ``wz_tb_dl.svh``
   * - Completion entries filled once each with OKAY, in index order, none
       beyond the job count, no write straddling the ring
     - ``wz_dl_checker``
   * - Completion records, and the coded bytes of every accepted job whose
       BLOCKS_WRITTEN does not depend on timing, equal to ``expect.txt`` byte
       by byte
     - ``wz_cmpl_checker``
   * - Coded bits of an aborted job inside its window (see Downlink aborts)
     - ``wz_dl_checker``
   * - DL_CNT_DONE, DL_CNT_REJECTED, and DL_CNT_BLOCKS equal to the sum of
       BLOCKS_WRITTEN over the jobs
     - ``wz_tb_dl.svh``
   * - DL_IRQ_STATUS with CMPL set, FATAL clear, and DESC_ERR, PAYLOAD_ERR,
       OUT_ERR and REJECT set exactly when the statuses call for them (the
       recorded status for a window job). DL_STATUS RUNNING and IDLE at the
       end.
     - ``wz_tb_dl.svh``
   * - ``irq_o`` high four cycles after DL_CTRL.CMPL_IE is set, low after
       DL_CMPL_TAIL catches up, equal to the OR of the set causes with
       DL_IRQ_ENABLE at 0x3E, and low after write-one-to-clear
     - ``wz_tb_dl.svh``

Payload reads after an error
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A monitor follows every payload read (ID 3) beat by beat and maps each beat
to its job. The first beat of a job answered with an error records its cycle.
A later payload AR of that job fails the run when it was first presented more
than four cycles after that beat. An AR presented earlier, or within the four
cycles, may still be accepted, because the reader can have decided on it
before the error reached it. The ``dl_payload_straddle`` test fails
the beat that holds the end of block 1 and the start of block 2, so the job
must stop after block 0 with PAYLOAD_ERR.

The system memory also logs the cycle of every read beat answered with an
error. A ``dl_error_before_request`` line in ``config.txt`` names a failed
beat and a later beat of the same block, and at the end of the run the
testbench takes the payload bursts of the job whose address was accepted up
to the cycle of the error response, an AR in that cycle included. The run
fails unless the later beat lies beyond them, so the block was still missing
beats that the reader would never request. The check prints the beats
requested by then and the coded-bit beats of the job whose address had been
taken. ``dl_payload_err_held`` uses it with ``sys_w_ready_pct``, which draws
WREADY of the system memory a second time, so that coded-bit writes are slow
and the encoder's buffer wait holds the payload reader back. At seeds 1 and 2
the reader is held as far back with WREADY unthrottled (346 and 334 beats
requested at the error response), so at this E the downlink path's own pace
already reaches the state, and the slow writes add margin.

Downlink aborts
~~~~~~~~~~~~~~~

An abort is tied to the payload reads of its job. ``dl_aborts.txt`` gives the
tag, a beat count n_b and a quiet time, which the generator sets to 2,000
cycles. The system memory holds the job's payload beats after n_b. The
testbench waits until n_b beats have returned and DL_DESC_HEAD has passed the
job, then for the longest system latency plus 64 cycles, and then until no
coded-bit address or beat has been taken for the quiet time. It writes DL_ABORT,
expects DL_ABORT_STATUS 1 and releases the hold.

The model counts the blocks whose payload lies wholly inside the first n_b
beats. Once coded-bit traffic has been quiet these n blocks are written. The
block being read when the abort lands may still finish, so BLOCKS_WRITTEN is
accepted anywhere from n to n + 1 (at most C). The model lists every legal
pair of BLOCKS_WRITTEN and status in ``dl_jobs.txt``. ``expect_mask.txt``
masks byte 4 of the record (BLOCKS_WRITTEN), and byte 2 (status) as well when
more than one status is legal. The rest of the record is compared as usual.
The downlink checker reads both back from the record, checks that the pair
is listed, and compares the coded bits of that many blocks with the model's
(``dl_coded.txt``), with a zero tail in the last byte. Every byte of that
prefix must have been written, and no byte of the job's buffer beyond it.
The buffer is left out of the check for bytes written outside
``expect.txt``, and DL_CNT_BLOCKS uses the value read back. Each aborted job
prints ``cover: downlink job N stopped after B blocks, K coded bits, status
S``, and each abort write prints how many payload beats of the job had been
requested by then.

A failed payload beat of an aborted job is judged by the first block f that
touches it. For w blocks written, f > w needs ABORTED and no PAYLOAD_ERR
cause, because the beat was drained with the abort. f = w allows PAYLOAD_ERR
or ABORTED, with DL_IRQ_STATUS.PAYLOAD_ERR set exactly with PAYLOAD_ERR. A
block that touches a failed beat is never written, so w is at most f. The
payload error tests hold one faulted job each, so the cause bit at the end of
the run belongs to that job.

A queued abort (``dl_abort_queued`` in ``dl_aborts.txt``) names the aborted
job, the job ahead of it and a beat count. The testbench waits until the
aborted job's descriptor has returned in full and the job ahead has returned
that many payload beats. It then holds the remaining payload beats of the job
ahead and waits until a payload burst of that job is open. DL_ABORT is written
while the burst is open, so the payload reader cannot have taken the aborted
job, and the hold is released after DL_ABORT_STATUS reads 1. The aborted job
must complete with ABORTED, ABORT_SEEN and BLOCKS_WRITTEN 0, request no
payload beat and write no coded bit. Its record is compared in full.

Downlink reset and loopback
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dl_reset`` runs with ``+reset_mid_traffic``, and ``dl_reset_writes`` moves
the reset to 0 to 31 cycles after the given number of coded-bit beats (40).
DL_ID is then the access in the first cycle after release. The job set is replayed
and checked as in the uplink reset test.

In ``dl_loopback`` each listed uplink job takes the coded bits of a downlink
job. Once that downlink completion is written with OKAY, the testbench reads
the coded bits from the system memory, scrambles them with the uplink job's
C_INIT, maps them to LLRs of +16 and -16 and appends the beats with the uplink
job's tag to the stream. The model builds the uplink job's stream from its own
coded bits, so the uplink job decodes as expected only when the design's coded
bits equal the model's.

``dv/unit/dl_bfm`` checks these testbench parts on model vectors before they
are trusted at the top: the single-beat fault, the read hold and the ID map of
the memory model, the downlink checker on a correct prefix and on prefixes
with a flipped bit, an extra byte or a BLOCKS_WRITTEN outside the window, the
completion order check, and the loopback beats against the model's uplink
stream.

UCI
---

A ``uci_`` test takes its vectors from ``python3 -m wz_model.gen_uci``. The
generator draws each job's payload and LLR bytes from the seed, runs them
through the UCI job model (``uci_job.run``) and adds to the usual files the
UCI lines of ``config.txt`` (ring bases and size, UCI_DTX_THRESH, job count,
expected counters and interrupt causes) and of ``mem_init.txt`` (descriptors
and LLRs), ``uci_jobs.txt`` (one line per job with its status, segments read,
E_r and buffers) and ``uci_expect.txt`` (every completion record and payload
byte). A test may also hold uplink and downlink jobs, built by the ``gen_top``
and ``gen_dl`` classes. LLR and payload buffers start at a random beat of
their 4 KB page.

The testbench programs the UCI page with the UCI interrupt disabled, rings the
doorbell once with the job count and polls UCI_CMPL_HEAD until it reaches the
count, restarting the rings when they halt. For an abort, the system memory
holds the LLR beats of one job after a given count inside its segment 0, so
that no segment starts. The testbench waits for the hold and for the aborted
job's fetch plus the longest latency and 64 cycles, writes UCI_ABORT, and
releases the hold after the last abort. A later abort waits for the job's last
LLR beat, or holds the system writes from the job's first payload address
until UCI_ABORT_STATUS has been read. The run passes only after every expected completion has arrived and
matched. The watchdog allows each segment twice E_r plus 16 N plus 4,000
cycles on top of the uplink and downlink allowances.

Two more ``config.txt`` lines change when UCI descriptors are rung and when a
UCI job is aborted. Both count memory-model cycles and beats of the system
port.

.. list-table::
   :header-rows: 1

   * - Line
     - Effect
   * - ``uci_submit JOB AFTER DELAY``
     - The first doorbell stops before descriptor JOB. Descriptor JOB is rung
       DELAY cycles after the OKAY write response of completion AFTER. The
       lines are in ring order and their descriptors follow each other.
   * - ``uci_abort JOB BEATS``
     - UCI_ABORT with the go bit and the job's tag is written once BEATS LLR
       beats of job JOB have been requested (counted per accepted burst)

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - UCI_ID, an unmapped UCI offset and UCI_STATUS after reset,
       UCI_RING_LOG2, UCI_DTX_THRESH and RUNNING after programming
     - ``wz_tb_uci.svh``
   * - UCI_CMPL_HEAD never decreases and never passes the UCI completions
       written with OKAY or the job count. UCI_DESC_HEAD equals the job count
       at the end.
     - ``wz_tb_uci.svh``
   * - Descriptor reads with ID 5, LLR reads with ID 6, payload writes with
       ID 7, completion writes with ID 5
     - ``wz_axi_mem`` ID map
   * - Every UCI descriptor up to the job count read once, none beyond.
       Every LLR beat of a segment read once per segment that holds it (twice
       for a beat shared by the two segments), no other beat of the buffer
       read, nothing read for a rejected job. The segment that meets an LLR
       read error may be read in part, and the segments after it not at all.
     - ``wz_uci_checker``
   * - Completion entries filled once each with OKAY, in ring order, none
       beyond the job count. The one completion whose first write is made to
       fail has exactly one failed write before it.
     - ``wz_uci_checker``
   * - UCI HALTED with FATAL and UCI_FATAL_INDEX equal to UCI_CMPL_HEAD,
       cleared by UCI_RESTART, as many restarts as failed completions
     - ``wz_tb_uci.svh``
   * - Every word of every completion record and every payload byte equal to
       the model's (written with OKAY, or written at all in a job with a
       failed payload write). No byte of the payload buffer past ceil(W/8)
       written.
     - ``wz_uci_checker``
   * - The completion address of a job after the response of every payload
       write of that job
     - ``wz_uci_checker``
   * - No system write outside the expected uplink and downlink records, the
       UCI completion ring and the UCI payload buffers
     - ``wz_cmpl_checker``
   * - UCI_CNT_DONE, _REJECTED, _BLOCKS, _CRC_FAIL and _DTX, and
       UCI_IRQ_STATUS, against the model's counts and causes. UCI_STATUS
       RUNNING and IDLE at the end.
     - ``wz_tb_uci.svh``
   * - UCI_ABORT_STATUS 0 before the first abort and 1 after each
     - ``wz_tb_uci.svh``
   * - ``irq_o`` high with UCI_CTRL.CMPL_IE set, low after UCI_CMPL_TAIL
       catches up, equal to the OR of the set causes with UCI_IRQ_ENABLE at
       0x3E, and low after write-one-to-clear
     - ``wz_tb_uci.svh``

Each run prints ``uci slot time``, the cycles from the first UCI descriptor
read to the last UCI completion response, in memory-model cycles. The
``uci_bound`` key of ``config.txt`` turns it into a check.

``dv/unit/uci_bfm`` runs the UCI checker on the vectors of ``uci_buffer_reuse``
and ``uci_segments`` with the traffic of a correct design, which must pass,
and with single faults, each of which must be reported: a payload, metric or
cookie bit flipped, a byte past ceil(W/8) written, a completion byte
missing, two completions swapped, one written twice, one beyond the job
count, one missing or answered with SLVERR, a payload response after the
completion address, a descriptor beat read twice, an LLR beat missed or read
again, an LLR read of a rejected job, and the beat shared by two segments
read once. With ``uci_errors`` it also checks the relaxed reads of a job
stopped by an LLR error and the failed write of a halted completion.

Deadline scheduling
-------------------

A ``sched_`` test takes its vectors from ``python3 -m wz_model.gen_sched`` in
the format of *Vector files*, Deadline scheduling vectors, and ``run_top.sh``
passes ``+sched``. The block starts from reset with every cell disabled and in
in-order mode, and one process executes ``commands.txt`` line by line. Every
register write, the doorbells included, comes from the script, so the
testbench programs nothing of its own. The run ends when the script is done
and every cell has written the completion records of its ``cell`` line with
OKAY, and both memories must then go idle within 2,000 cycles.

In a ``sched_`` run ``wz_llr_req_source`` drives ``s_llr`` in place of
``wz_llr_source``, in both modes. The ring-order source keeps driving the port
in every other test, and the new source then holds TREADY of ``m_llr_req`` low
and draws no random numbers, so those runs keep their random sequence.

.. list-table::
   :header-rows: 1

   * - Module
     - File
     - Role
   * - (include)
     - ``dv/tb/wz_tb_sched.svh``
     - Scheduling side of ``wz_tb``: file readers, the command script, the
       end-of-run checks and the figures
   * - ``wz_llr_req_source``
     - ``dv/bfm/wz_llr_req_source.sv``
     - Answers ``m_llr_req`` and sends the streams of ``streams.txt``
   * - ``wz_sched_checker``
     - ``dv/bfm/wz_sched_checker.sv``
     - Order and cancel checks at the ports

Request-following source
~~~~~~~~~~~~~~~~~~~~~~~~

The source holds one queue of streams. The ``ring`` streams enter it at the
start, and each request appends the ``req`` stream of its cell and tag.
Streams leave the queue in order and never interleave. Each waits a latency
drawn from ``[source_lat_min, source_lat_max]`` before its first beat, and
beats then follow with ``gap_pct`` percent of idle cycles, which carry random
TDATA, TUSER and TLAST. TREADY of ``m_llr_req`` is high with probability
``axi_ready_pct``.

A cancel of a stream that has not begun turns it into one TLAST beat with
zero data. A cancel of a stream that has begun ends it with TLAST after a
number of further beats drawn from 0 to ``cancel_beats_max``, and a beat
already offered counts against the 64 beats of the specification. A stream
held by ``source.txt`` answers its cancel with TLAST at once. A cancel of a
stream that has ended is counted and changes nothing.

The source fails the run when:

- ``m_llr_req`` has TVALID high in reset or in in-order mode (after each MODE
  write the testbench reads MODE back to know the mode),
- TDATA, TDEST or TUSER change while TVALID is held with TREADY low,
- a request names a cell other than tag bits [15:14], asks again for a tag
  whose stream is open, or has no ``req`` stream,
- a cancel names a tag that was never requested, or comes twice,
- a beat taken at ``s_llr`` is not from the stream at the head of the queue,
- a requested stream has not ended with exactly one TLAST at the end of the
  run, or a cancelled one took more than 64 beats after its cancel.

Order checker
~~~~~~~~~~~~~

The checker watches APB, the descriptor reads (ID 0) and completion
addresses on ``m_axi_sys``, ``m_llr_req`` and ``s_llr``. From the APB writes
it takes each cell's ring bases and size, SLACK, the ABORT writes and a copy
of TIME, restarted at every write of TIME or TIME_DIV and pulled onto the
register at every read of TIME. A descriptor counts as fetched with its fourth
read beat, and its tag, DEADLINE_VALID and DEADLINE are taken from the read
data. The checks run at the end of the run and at every reset, over the
records since the reset before.

- Every request names a fetched, unrequested job of its cell, and a cell's
  requests come in ring order.
- No request leaves while the previous requested job, not cancelled, has had
  no beat taken.
- No request names a job whose deadline TIME had passed by more than 36
  ticks (20 for the cancel, 16 of margin).
- Against every other cell whose head was surely eligible, the request's key
  must not be later than that head's key. A head counts as surely eligible
  when its descriptor's last read beat came at least 416 cycles before the
  request (the 400-cycle staging bound and 16 of margin), every requested job
  ahead of it in its cell was requested at least 16 cycles before, every job
  ahead of it without a request had its completion address taken at least 16
  cycles before, and the head itself is requested later. A key is DEADLINE,
  or the copy of TIME at the last read beat plus SLACK, taken with 4 ticks of
  margin. Equal keys are not judged, because the round robin decides them.
- A requested job whose stream has not ended gets its cancel within 36
  cycles of the cycle its deadline passed, or within 24 cycles of an ABORT
  write naming it, plus the cycles TREADY held the port off. A cancel of a job
  that is neither late nor named by an ABORT write fails.

Requests within 416 cycles after a write of TIME or TIME_DIV are not judged
against other heads, and a cancel within 16 cycles of such a write is not
judged either. The checker prints the requests it saw and checked, the head
comparisons, the cancels timed and the violations.

End-of-run checks
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - Every script ``rd`` and ``irq`` line
     - ``wz_tb_sched.svh``
   * - Transfers on ``m_llr_req`` equal to ``requests.txt``, when given
     - ``wz_tb_sched.svh``
   * - Each cell's completion ring filled with OKAY in ring order up to its
       job count, 32 bytes per record, nothing beyond
     - ``wz_tb_sched.svh``
   * - Memory equal to ``expect.txt`` since the last reset, as in the other
       tests, with the ranges of ``outcomes.txt`` left to the next check
     - ``wz_cmpl_checker``
   * - Every block of a ``preempt`` or ``any`` job in a legal form, its hard
       bits, report and the record compared under their masks, and the
       record's failed-block count equal to the cut blocks plus the decoded
       blocks that did not pass
     - ``wz_tb_sched.svh``
   * - Request order, waiting request, late request and cancel timing
     - ``wz_sched_checker``
   * - Engine free within 64 cycles of the TIME change that made its job late,
       and the job's completion address within 1,000 cycles of the later of
       that change and the last completion address of the job before it (a
       rewrite after RESTART counts)
     - ``wz_tb_sched.svh``

The preemption time is the one check of these that looks inside the design.
It takes each engine result handshake with ``decoded`` low
(``u_dut.res_valid``, ``u_dut.res_ready`` and ``u_dut.res``), finds the job
from the block's sequence number, which is the job's position in the
completion order, and times it from the first cycle at which the checker's
TIME reached the job's deadline. A block whose start handshake came after that
cycle is timed from its start instead and reported apart, against the same
bound. Jobs named by an ABORT write are left out.
Because the copy of TIME may be one tick off, the check allows 66 cycles and
the figure is the measured time. The gate-level stand-in of ``wz_top`` has no
such nets, so ``run_top.sh`` builds the probe with ``WZ_DESIGN_PROBES``.

A job misses its deadline when its record has status DEADLINE or the LATE
flag, or when its completion address was taken at or after its deadline by
the checker's TIME. The last rule also counts misses in in-order mode, where
the block ignores deadlines.

Scheduling tests
~~~~~~~~~~~~~~~~

All runs are at seed 1 unless noted, and every one is in
``dv/tests/cases/top_suite.txt``.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - State
   * - ``sched_order``
     - Four cells with random deadlines, every request against the order
       checker and ``requests.txt``
     - Known failure
   * - ``sched_slack``
     - Keys of jobs without a deadline, a descriptor error and a deadline-free
       job at the heads of a loaded cell, the next job of that cell on time
       (DR-25)
     - Known failure
   * - ``sched_no_stream``
     - Late-at-entry, rejected and descriptor-error jobs between two requested
       jobs with TIMEOUT 0, both requested jobs bit-exact (DR-23)
     - Known failure
   * - ``sched_late_flush_retx``
     - Flush job late at entry on a valid image, the combine retransmission
       reports the prior absent and matches a decode without a prior (DR-24)
     - Known failure
   * - ``sched_cancel``
     - Cancels before the stream, at its first beat and in mid-stream, one
       TLAST per requested stream (DR-26)
     - Passing
   * - ``sched_preempt``
     - Deadlines passing in load, mid-row, in the check-only pass and under
       CRC early termination, engine free within 64 cycles, the next job
       bit-exact (DR-27)
     - Known failure
   * - ``sched_late_stages``
     - Deadlines passing in HARQ prefill, in write-back and while the
       completion waits (LATE flag)
     - Known failure
   * - ``sched_abort_tie``
     - ABORT write and deadline in one TIME write (ABORTED wins), abort of a
       staged job
     - Known failure
   * - ``sched_time``
     - TIME written forward and back, TIME wrapping, BAD_DEADLINE, BAD_CELL
     - Known failure
   * - ``sched_mode``
     - MODE written while idle and while busy (ignored, MODE_ERR)
     - Known failure
   * - ``sched_cmpl_fault``
     - Failed completion write in one cell halts every cell, FATAL_CELL, the
       rewrite on restart
     - Passing
   * - ``sched_shared_base``
     - One HARQ base used by two cells, no deadlock
     - Known failure
   * - ``sched_reset``
     - Reset in four-cell traffic, APB read in the first cycle after it, a
       clean run after
     - Known failure
   * - ``sched_random``
     - Random four-cell traffic with faults, seeds 1 to 3
     - Seeds 2 and 3 passing, seed 1 a known failure
   * - ``sched_mixed``
     - The deadline-mode mixed case of ``make sched`` below, with every check
       above
     - Passing
   * - ``sched_overload``
     - The overload case of ``make sched`` below, with every check above
     - Known failure
   * - ``sched_mixed_inorder``
     - The in-order comparison case of ``make sched``
     - Passing

The first failing line of each known failure, on the design of commit
87c60da, is given in ``dv/tests/cases/known_failures.txt`` (see Status). A
run stopped by the watchdog names the script line it waited on in its next
error line.

``make sched``
~~~~~~~~~~~~~~

``make sched`` runs ``dv/tb/run_sched.sh``, which runs ``sched_order``,
``sched_mixed``, ``sched_mixed_inorder`` and ``sched_overload`` at seed
``SEED`` (1 by default), two at a time, and prints four figures from their
logs. The order and preemption figures are taken over all four runs. A figure
from a failed run is printed with that note, and the script fails when a run
fails.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
   * - Order: requests checked and violations
     - No violation
     - 104 checked, 2 violations (in ``sched_order``)
   * - Mixed deadlines: misses in deadline mode
     - No miss
     - 0 of 50
   * - Mixed deadlines: misses in in-order mode, for comparison
     - None
     - 0 of 50
   * - Overload: misses of the jobs predicted on time, which are those of the
       slot after the overloaded one
     - No miss
     - 1 of 60 jobs (31 misses in all), run failed
   * - Preemption: worst cycles from the TIME change to the engine free
     - 64 cycles
     - 12 (one block in an engine at the change), and 81 from the start for
       30 blocks that started after their job was late

The results are from seed 1 on the design of commit fd5afde.

Tests
-----

Every test of ``python3 -m wz_model.gen_top --list`` runs at seed 1, and
``dv/tests/cases/top_suite.txt`` adds further seeds, back-pressure settings,
the reset test, the downlink tests and the UCI tests. ``run_top.sh`` takes the
vectors of a test whose name starts with ``dl_`` from ``python3 -m
wz_model.gen_dl`` and of one that starts with ``uci_`` from ``python3 -m
wz_model.gen_uci``.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``smoke``
     - One single-block job
   * - ``qm_layers_rv``
     - Every QM with several layer counts and RVs
   * - ``multi_block``
     - One job of several code blocks with CRC early termination
   * - ``back_to_back``
     - Six jobs of both base graphs and mixed sizes in a row
   * - ``small_zc``
     - CRC type none, lifting sizes down to 2, filler
   * - ``repetition``
     - E above the circular buffer, saturating accumulation order
   * - ``lbrm_rv3``
     - Limited-buffer rate matching with RV3 and a combine retransmission
   * - ``crc16_single``
     - CRC16 transport blocks with CRC early termination
   * - ``reject``
     - One job per validation code, DUP_TAG, rejected jobs between good ones
   * - ``combine``, ``dr1_combine_load``, ``qm_change_retx``
     - HARQ combine against a prior, under HARQ latency and with a QM change
   * - ``dr2_flush_then_retx``, ``dr6_dtx_flush``
     - Flush followed by its retransmission, DTX flush invalidating an image
   * - ``trunc``, ``overrun``, ``foreign_tag``, ``late_beats``,
       ``lost_streams``, ``timeout``
     - Stream policing: early TLAST, overrun, foreign and late tags, jobs
       without beats, inactivity timeout
   * - ``tail_stall``
     - TIMEOUT 200, no stream gaps. Job 0 (BG2, G 6,800) takes 8 beats and
       the stream is held for 600 cycles, so it completes with TIMEOUT and
       TRUNCATED. Jobs 1 and 2 (BG2 Zc 8, TBS 32, CRC16, G 792, QM 8, three
       layers, RV1, MAX_ITER 3, ET CRC in job 1 only) are rung after the
       stall (``ring`` in ``aborts.txt``), and once they are fetched the rest
       of job 0's stream follows, then theirs. The 417 rule-3 drops must not
       advance job 1's inactivity counter, so jobs 1 and 2 decode as in a
       clean run
   * - ``tail_overrun``
     - TIMEOUT 200, no stream gaps. Job 0 takes its G LLRs without TLAST and
       600 more beats with its tag, TLAST on the last, then job 1's stream
       follows. Job 0 reports OVERRUN, and the discarded beats must not time
       out job 1
   * - ``tail_abort``
     - TIMEOUT 200, no stream gaps. ABORT of job 0 after its 40th beat, with
       ABORT_STATUS 1. The source sends the other 385 beats of job 0 and then
       job 1's stream, and the rule-3 drops must not time out job 1
   * - ``filler_crc_pass``
     - One BG2 CRC16 block, TBS 160 (K' 176, Zc 30, 124 filler bits), QM 2,
       G 1,780, MAX_ITER 17, ET CRC, OFFSET 1, DESCR_OFF 1, LLRs of a noisy
       QPSK channel. The model decodes it in 10 iterations with filler
       decisions 0. A filler posterior is below zero (down to -213) from
       then on, so with the filler signs every CRC check up to MAX_ITER
       fails
   * - ``filler_iterations``
     - One BG2 CRC16 block, TBS 48 (K' 64, Zc 11, K 110), QM 2, G 1,048,
       MAX_ITER 23, ET CRC, OFFSET 1, DESCR_OFF 1. A filler posterior falls
       to -137, and the block passes after 9 iterations with filler
       decisions 0 and after 10 with the filler signs
   * - ``dtx``
     - DTX detection with a threshold
   * - ``slverr_harq``, ``slverr_out``, ``desc_err``
     - SLVERR on HARQ, output and descriptor accesses
   * - ``random``
     - Random job mix
   * - ``abort_before_stream``
     - Three-block flush job aborted once fetched and before its first beat,
       behind a clean job: every block an empty marker
   * - ``abort_mid_block``
     - Three-block flush job aborted twice half way through block 0: zero fill
       and write-back of block 0, markers for blocks 1 and 2
   * - ``abort_mid_prefill``
     - Combine job against a valid prior, HARQ latency 300 to 500, aborted
       after its third HARQ read with its stream held after 4 beats
   * - ``abort_mid_decode``
     - Single-block flush job at Zc 384 with 32 iterations and ET off, aborted
       once all its HARQ writes are answered, so during decoding
   * - ``abort_unknown_tag``
     - ABORT of a tag that no job holds, half way through a job: ignored and
       nothing changes
   * - ``r2_4_same_base_flush``
     - Two single-block flush jobs on one HARQ base and HARQ_ID, the second
       DTX, HARQ write latency 100, then a combine retransmission of the
       second that must report PRIOR_ABSENT
   * - ``dr14_retx_same_cycle``
     - Three rounds of a flush job and its combine retransmission on one HARQ
       base, six fillers and a flush job on another base in the freed slot 0.
       The flush job's completion response is released 358 to 375 cycles
       after the retransmission's last descriptor beat (config ``meet``), one
       offset per round, so seeds 1 to 6 take each offset once. The
       retransmission's next stream beat follows that descriptor beat by 371
       cycles, a few cycles after its validation, so the window holds the
       validation cycle. The testbench holds both handshakes with the memory
       gates until both are due and then opens them the given number of
       cycles apart. A pair that is not due together within 200,000 cycles
       fails the run.
   * - ``dr15_flush_abort_behind_combine``
     - Three-block combine job against a valid prior, HARQ latency 300 to
       500, a flush job on the same base aborted before any completion, then
       a combine retransmission that must report PRIOR_ABSENT on every block.
       Odd seeds hold the stream at the flush job's first beat, even seeds at
       the combine job's fourth beat, so that the abort comes about 100
       cycles after the flush job's fetch.
   * - ``dr19_uci_demux``
     - A 1,600-bit BG2 transport block at Qm 4 on two layers shares a PUSCH
       (14 symbols, DMRS on symbols 2 and 11, 48 subcarriers) with 560 random
       HARQ-ACK bits. The generator places them as TS 38.212 clause 6.2.7
       does (all of symbol 3, then 22 REs of symbol 4 at a step of 2),
       scrambles the whole multiplexed codeword with C_INIT and adds noise.
       Its demultiplexer model (``wz_model.uci_mux``) descrambles the whole
       codeword, removes the HARQ-ACK LLRs and streams the data LLRs as job
       0 with DESCR_OFF 1, which must decode to the transmitted bits. Job 1
       takes the same LLRs with DESCR_OFF 0, and job 2 the data LLRs left
       scrambled with DESCR_OFF 0 (the case of design review row DR-19).
       Both fail the CRC, and their status, reports and hard bits are
       checked against the model like any other job.
   * - ``overrun_slot_reuse``
     - Job 0 gets its G LLRs without TLAST, and its extra beat with TLAST is
       held until job 9 is fetched. Job 1 is rejected without beats, and jobs 2
       to 9 are small BG2 jobs, so job 8 takes slot 0 after job 0 completes.
       Job 9 is aborted once fetched, which releases the beat. No job may
       report OVERRUN (design review row R4-1).
   * - ``vanished_eighth``
     - Ring of 32. Job 0 gets its G LLRs without TLAST and the stream is held
       there until job 16 is fetched. Jobs 1 to 8 fail their descriptor reads
       and have no beats, so they complete and leave while jobs 9 to 16 take
       every slot. Ingress must skip the departed jobs and take job 9's beats,
       which close job 0 (design review row R4-2). Job 16 is aborted once
       fetched, which releases the stream.
   * - ``overrun_at_record``
     - One small BG2 job gets its G LLRs without TLAST, and its extra beat
       with TLAST is held. Its write responses are held from the first one
       (config ``flag_meet``) until all are due, then the beat is released and
       the responses 0 to 5 cycles later, one offset per seed, so seeds 1 to 6
       take the last response 1 to 6 cycles after the beat. The record is
       formed two cycles after that response, so the OVERRUN flag reaches the
       job queue in each of the cycles before it. The model expects OVERRUN
       (design review row R4-3).
   * - ``overrun_refill_abort``
     - Job 0 takes its G LLRs and one extra beat, and the rest of its beats
       are held. Jobs 1 to 7 fail their descriptor reads, job 8 refills slot
       0 without a stream and is aborted once fetched, and job 9 reuses job
       0's tag. The stream is released 1,500 cycles after job 9's fetch, so
       job 0's last beats arrive with job 9 validated and job 9's stream right
       behind them. Job 0's late beats must be discarded and jobs 8 to 10
       must equal the model (design review row R4-4).
   * - ``same_base_rejected``
     - A 32-iteration job on one HARQ base, then a rejected job and a
       descriptor-error job (HARQ base beat read intact) on the base of a
       later combine job. The combine job's first HARQ read must come before
       the first job's completion address (config ``harq_before_cmpl``),
       which it did not while its mask held the two (design review row R4-5).
   * - ``rejected_run_late_beats``
     - A clean job, then eight rejected jobs without streams, which complete
       and leave the table. The stream is held until job 9 is fetched, nine
       jobs past the first rejected one. Job 9 is cut at 80 % by TLAST and its
       late beats fall inside job 10's stream. TIMEOUT is 20,000 (design
       review row R4-6).
   * - ``overrun_stream_stop``
     - TIMEOUT 3,000. Job 0 takes its G LLRs and one extra beat without
       TLAST, and the stream stops for good. Jobs 1 to 3 have no beats, and
       job 2 is aborted once fetched, while job 1 waits. Jobs 1 and 3 must
       complete by the timeout with zero fill and job 2 by its abort, and job
       0 must report OVERRUN (design review row R4-7).
   * - ``rejected_departed_late``
     - Job 0 overruns, and its stream is held after one extra beat until
       rejected jobs 1 to 8 have left the table (1,500 cycles after job 9's
       fetch). A beat of job 6 inside job 9's stream must be dropped
       silently, with no STRAY and no CNT_DROPPED (design review row R4-8).
   * - ``dup_tag_departed``
     - Jobs 1 to 7 are rejected and job 8 reuses job 1's tag. Job 8's last
       descriptor beat is held until 20 cycles after job 1's completion
       response (config ``meet``, negative offset), so job 1 has left the
       table and job 8 must be accepted (design review row R4-9).
   * - ``desc_err_late_tags``
     - Job 1 is a descriptor error (SLVERR on its second descriptor beat)
       with no stream. After job 0's stream come one beat with tag 0 and one
       with job 1's descriptor tag, before job 2's stream. Job 1 closes at
       the stream with no tag, so both beats must be stray: CNT_DROPPED 2 and
       STRAY set (design review row R4-10).
   * - ``tag_reuse_unvalidated``
     - TIMEOUT 3,000. Job 1 reuses job 0's tag, and its last descriptor beat
       is held until 20 cycles after job 0's completion response, so its
       beats, which match job 0's tag in the late-beat history, arrive while
       it waits for validation. They must wait and be taken by job 1, which
       decodes cleanly (design review row R4-11).
   * - ``engine_balance``
     - Two-block job split over both engines, completion time bound
   * - ``harq_wr_err_line``, ``harq_wr_err_header``
     - Three-block flush job with SLVERR on a line write or on the first header
       write of block 1, so block 1 reports HARQ_WR_ERR and ends with an
       invalid header. A combine retransmission then finds no prior for
       block 1 (PRIOR_ABSENT) and combines blocks 0 and 2.
   * - ``harq_wr_err_dtx_header``
     - DTX flush block whose only HARQ write, the VALID 0 header, returns
       SLVERR. The block must carry HARQ_WR_ERR and the job its flag, with
       CNT_HARQ_ERR and IRQ_STATUS.HARQ_ERR (design review row R4-15)
   * - ``harq_meta_reserved``
     - Combine job whose prior has a nonzero byte in a reserved word (2 to
       7) of one line's meta beat. The block must be flagged HARQ_INTEGRITY
       and decoded from its new LLRs alone (design review row R4-16)
   * - ``combine_dtx``
     - Three-block combine job against a valid prior whose block 1 is DTX. The
       block is not decoded and its image is kept, and a second retransmission
       combines with that image.
   * - ``combine_dtx_unusable``
     - Three three-block combine jobs whose every block is DTX, then a clean
       job. The first has valid priors, the second a header CRC failure in
       block 0 and a line CRC failure in block 1, and the third has no image
       in block 0, a VALID 0 header in block 1 and another HARQ_ID in block
       2. Each block reads its prior, reports HARQ_INTEGRITY or PRIOR_ABSENT
       as a decoded block would and writes nothing.
   * - ``combine_abort_marker``
     - A clean job, then a three-block combine job against a valid prior that
       is aborted once fetched and before its first beat, so every block is an
       empty marker. The markers read their priors and write nothing. The
       combine retransmission behind them and a clean job on another base must
       equal a run without the aborted job.
   * - ``combine_abort_marker_integrity``
     - As ``combine_abort_marker`` with a header CRC failure in block 0, a
       line CRC failure in block 1 and SLVERR on the read of the last line of
       block 2. Every marker reports HARQ_INTEGRITY and keeps its image, so
       the retransmission finds the failures of blocks 0 and 1 and combines
       block 2, whose read error the marker has taken.
   * - ``combine_abort_marker_absent``
     - As ``combine_abort_marker`` without the retransmission, and with no
       image in block 0, a VALID 0 header in block 1 and another HARQ_ID in
       block 2. Every marker reports PRIOR_ABSENT, and a HARQ write by any of
       them falls outside the allowed ranges.
   * - ``rob_full``
     - Twelve-block job with the system write channel held for 30,000 cycles
       from its first address, so finished blocks take every reorder entry
       before any output leaves. Order and content are checked after release.
   * - ``abort_mid_writeback``
     - Single-block flush job at 32 iterations aborted once its first header
       write is answered, with its line writes in flight. A combine job on the
       same HARQ base follows and must find the image complete.
   * - ``abort_rejected``
     - A job rejected with BAD_QM, aborted after 3 of its 10 beats while the
       job before it decodes. It keeps its status, gets ABORT_SEEN, and its
       remaining beats are dropped without counting.
   * - ``readout_overlap`` (also with ``+engines=1``)
     - An 8,192-bit job at Zc 384 followed by a 1,000-bit BG2 job at Zc 104 on
       one engine, so the second block loads while the first block's readout
       still drains (on the one-engine build, and on the default build when
       both jobs land on one engine). Hard bits, CRC_OK and the block counters are checked.
   * - ``+engines=1`` on ``smoke``, ``dr1_combine_load`` and ``abort_mid_block``
     - The one-engine build: a single block, a three-block combine job under
       HARQ latency and an abort in mid-block
   * - ``reset_mid_traffic``
     - Reset during traffic, then a clean replay
   * - ``+incremental`` on tests with complete streams
     - Doorbell rung one to three jobs at a time, CMPL_TAIL written as
       completions arrive, beats waiting for a job that is not yet fetched
   * - any test with ``+cmpl_fault=N``
     - SLVERR on the first write of completion N: HALTED, FATAL and
       FATAL_INDEX, RESTART, and the same completion written again

The blocks of the two ``filler_*`` tests come from ``python3 -m
wz_model.filler_search``, which decodes candidate blocks with the filler
decisions at 0 and with their posterior signs. Blocks whose outcome differs
sit near the Eb/N0 at which a block starts to decode, so for each seed the
search finds that point on a 0.25 dB grid and scans the step below it. A CRC
pass on wrong bits does not count. The generator keeps the seed,
Eb/N0 and LLR amplitude of each block and checks the difference again when
it writes the vectors. The ``tail_*`` tests send their streams without gaps,
because idle cycles inside a run of dropped beats add up on the inactivity
counter.

The downlink tests run at seed 1, and the suite adds seed 2 of ``dl_basic``,
``dl_payload_err_held``, ``dl_abort``, ``dl_abort_queued``,
``dl_abort_payload_err`` and ``dl_reset`` and seeds 2 and 3 of ``dl_mixed``.
Payload and coded-bit buffers start at a random beat of their 4 KB page, so bursts split
at the page boundary.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``dl_basic``
     - Nine jobs: every Qm, both base graphs, every RV, one to four layers,
       limited-buffer rate matching on both graphs, and a job rejected with
       BAD_QM
   * - ``dl_repeat``
     - E above the circular buffer, with and without limited-buffer rate
       matching
   * - ``dl_zc2``
     - BG2 at Zc 2 with CRC type none and filler, every RV
   * - ``dl_crc16``
     - Single-block jobs with CRC16, down to TBS 24
   * - ``dl_c152``
     - The largest transport block, 152 code blocks at Qm 8 and four layers
   * - ``dl_e_odd``
     - Qm 1 and one layer with odd E, up to 80,001 bits
   * - ``dl_mixed``
     - Four uplink and five downlink jobs together, system latency 5 to 120
       cycles, 20 % stream gaps and 60 % ready (40 % at seed 3)
   * - ``dl_payload_straddle``
     - SLVERR on the payload beat shared by blocks 1 and 2, so only block 0
       is written and the job ends with PAYLOAD_ERR
   * - ``dl_payload_err_burst_edge``
     - Two blocks of E = 8,192 from a 256-byte aligned OUT_ADDR, SLVERR on
       the last payload beat, so only block 0 is written, in four whole
       bursts, and the job's end comes with no burst left to issue. The job
       must end with PAYLOAD_ERR and BLOCKS_WRITTEN 1, and the next job must
       run (design review row R4-14)
   * - ``dl_payload_err_held``
     - BG1 job of eight blocks at Qm 8, system latency 4 to 12 cycles and
       WREADY at 10 % on top of the 80 % ready, with SLVERR on the second
       beat of block 5. The error response must come before the last beat
       of block 5 is requested. The job must end with PAYLOAD_ERR and the
       coded bits of blocks 0 to 4, and the two jobs after it must be
       bit-exact (design review row R4-19)
   * - ``dl_out_err``
     - SLVERR on a coded-bit write of job 0 (OUTPUT_ERR, every block still
       written), then SLVERR on the descriptor read of job 1 (DESC_ERR)
   * - ``dl_cmpl_err``
     - SLVERR on the first write of completion 1: HALTED, FATAL, DL_RESTART
       and the record written again
   * - ``dl_abort``
     - Job 0 aborted before its first payload beat returns, job 2 half way
       through the payload of block 2
   * - ``dl_abort_queued``
     - Job 1 aborted once at least 16 payload beats of job 0 have returned,
       with the later payload reads of job 0 held open. Job 1 must read no payload and
       write nothing, and jobs 0, 2 and 3 must be bit-exact
   * - ``dl_abort_payload_err``
     - Five-block job aborted four beats before the end of block 1, with
       SLVERR on the second beat of block 2. BLOCKS_WRITTEN 1 needs ABORTED,
       and 2 allows PAYLOAD_ERR or ABORTED
   * - ``dl_abort_payload_err_drop``
     - Five-block job aborted four beats before the end of block 0, with
       SLVERR on the second beat of block 2, which the read-ahead requests.
       The job must end with ABORTED and no PAYLOAD_ERR cause
   * - ``dl_abort_payload_err_same_block``
     - Five-block job aborted in the middle of block 1, with SLVERR eight
       beats later in block 1. BLOCKS_WRITTEN must be 1, with PAYLOAD_ERR
       or ABORTED
   * - ``dl_reset``
     - Two uplink and two downlink jobs, reset after 40 coded-bit beats, then
       the whole run again
   * - ``dl_loopback``
     - The coded bits of two downlink jobs decoded as uplink jobs

The UCI tests run at seed 1, and the suite adds seed 2 of some of them. Normal cases run at an
Eb/N0 of 4 dB over the K bits, with the Es/N0 of an LLR kept at -8 dB or
above, and decode. Every case, decoded or not, is compared bit for bit with
the model. The rules are those of the interface specification, section UCI
decoder, and of the design review rows named.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
     - Rule
   * - ``uci_pc``
     - A = 12, 16 and 19 with parity-check bits, E_r - K + 3 on both sides of
       192 (193 and 192 at A = 19), and K + n_PC close to E_r
     - Code parameters (n_PC, n_PC^wm), code construction
   * - ``uci_segments``
     - A = 20, 359 (one segment at E_UCI 1,100), 360 at E_UCI 1,087 and
       1,088, 1,013, 1,705 and 1,706, odd A with two segments (filler bit),
       odd E_UCI with two segments (last LLR unread), and A = 1,706 at
       E_UCI 1,750 (shortening near rate 1)
     - Code parameters (C, A', K), UCI payload, LLR reads
   * - ``uci_repeat``
     - E much larger than N, up to 32 repetitions
     - Rate recovery (repetition, accumulation)
   * - ``uci_puncture``
     - Puncturing with 16 K <= 7 E_r, E_r above and below 3N/4 (the extra low
       indices), N up to 1,024, and shortening
     - Code construction (Q_F,tmp), rate recovery
   * - ``uci_n32``
     - N = 32 with shortening, E_r = N and repetition, K + n_PC = E_r
     - Code parameters (n_min)
   * - ``uci_e_max``
     - E_r = 8,192, with two segments, one segment at Es/N0 -10 dB, and odd
       E_UCI 16,385
     - Validation limit, rate recovery
   * - ``uci_buffer_reuse``
     - Thirteen jobs back to back of N 32 to 1,024 and every mode, with four
       rejected descriptors (UCI_SMALL_A, UCI_BAD_E, UCI_K_GT_E, BAD_ALIGN)
       between them
     - DR-20 (written bits cleared per segment), UCI validation
   * - ``uci_rep_saturating``
     - Repetition with inputs of magnitude 90 to 128, -128 included, whose
       sums pass 127 in both signs
     - DR-20
   * - ``uci_list_tie``
     - E_r = N with decoder inputs of magnitude 1, drawn until the 8th and
       9th candidates of some selection have equal metrics
     - DR-22
   * - ``uci_low_snr``
     - Eb/N0 from -2 to 1 dB: CRC6 and CRC11 failures, and CRC11 segments
       whose output is a passing path that is not the rank-0 path (drawn
       until one occurs)
     - DR-22, choice of the output path
   * - ``uci_all_zero``
     - UCI_DTX_THRESH 0: all-zero segments (DTX), noise-only segments
       (decoded, CRC fail or a false pass), a two-segment all-zero job
     - DR-21
   * - ``uci_dtx_thresh``
     - UCI_DTX_THRESH 8: MAG_SUM one below and equal to 8 E_r, noise above
       and below the threshold, an all-zero segment, a DTX second segment
       after a decoded first
     - DR-21, DTX rule
   * - ``uci_mixed``
     - Five UCI jobs beside two uplink and two downlink jobs on the shared
       system port
     - UCI system port
   * - ``uci_sys_aw_slow``
     - Three uplink, three downlink and four UCI jobs at once. The system
       memory raises AWREADY in 15 % of cycles, takes W beats before their
       address, keeps every other ready high and answers in 2 to 10 cycles.
       Every output must match the models and no W beat may lead its address
       by more than the burst in flight
     - AXI usage
   * - ``uci_errors``
     - SLVERR on an LLR beat of segment 1, on the beat shared by the two
       segments and on the first beat of a job (UCI_LLR_ERR with W of A/2, 0
       and 0), on the first and the last payload beat (OUTPUT_ERR), on a
       descriptor read (DESC_ERR), and on the first write of completion 1
       (HALTED, FATAL, UCI_FATAL_INDEX, UCI_RESTART and the record written
       again)
     - UCI errors, UCI rings
   * - ``uci_abort``
     - The LLR reads of a two-segment job held inside its segment 0. UCI_ABORT
       of that job (segment 0 written, W = A/2) and of a fetched job behind it
       (nothing read or written, W = 0), both ABORTED with ABORT_SEEN and
       UCI_ABORT_STATUS 1, then the hold released and the other jobs decoded.
       A job aborted after its last LLR beat (while it decodes) and one
       aborted at its first payload address with the system writes held
       (while it writes) write every segment and still report ABORTED.
     - UCI errors (abort at a segment boundary, ABORTED whenever an abort
       finds the job)
   * - ``uci_target_harq_ack``, ``uci_target_largest``
     - One job on an idle path (A = 20 with E_UCI 1,024, and A = 1,706 with
       16,384), system memory answering after 100 cycles and always ready.
       The run fails when the completion response comes more than 4,000
       (24,000) cycles after the first descriptor read.
     - UCI throughput
   * - ``uci_validation``
     - One descriptor for each validation rule (A of 0, 11, 1,707 and 2,047,
       E_UCI of 0, E_r of 8,193 with one and two segments, E_UCI of
       2^32 - 1, K + n_PC one above E_r with and without parity-check bits
       and with two segments, LLR_ADDR and PAYLOAD_ADDR off by 1 to 15
       bytes), four that break two rules, and accepted jobs at the bounds
       (A of 12 and 1,706, E_r of 8,192, K + n_PC = E_r) between them
     - UCI validation, its precedence
   * - ``uci_abort_stages``
     - UCI_ABORT once every LLR beat of a one-segment job and of a
       two-segment job is requested (the last segment in recovery or
       decode), and with the system writes held after the first payload
       burst of two jobs, each writing every segment and reporting ABORTED
       with ABORT_SEEN. UCI_ABORT of a finished job's tag and of a tag no job
       holds, both ignored (UCI_ABORT_STATUS 2)
     - UCI errors (abort), UCI_ABORT_STATUS
   * - ``uci_reset``
     - Runs with ``+reset_mid_traffic``. The block is reset once 2 to 4 of
       seven UCI completions are written (the seed picks the number). The
       system port must stay quiet and the UCI registers read their reset
       values for 4 sys_lat_max + 2,000 cycles, then the rings are
       programmed again and every job decodes
     - Reset, UCI rings
   * - ``uci_pusch_demux``
     - Three PUSCHs carrying a UL-SCH transport block and HARQ-ACK (A of 20,
       400 in two segments, and 12), multiplexed as TS 38.212 section 6.2.7
       places it and scrambled whole. The demultiplexer model descrambles,
       the UL-SCH LLRs go on the stream with DESCR_OFF 1 and the HARQ-ACK
       LLRs to memory for a UCI job, and both parts must decode to the
       transmitted bits
     - DR-19

Cover points
~~~~~~~~~~~~

Every run prints at least three ``cover:`` lines. We look at them when a test is added
or a model setting changes, to see that the traffic reaches the case it is
meant for.

.. list-table::
   :header-rows: 1

   * - Counter
     - Meaning
   * - stream gaps
     - Cycles without a beat while beats remain
   * - TREADY stalls
     - Cycles with a beat offered and TREADY low
   * - reads open, writes open
     - Most bursts outstanding at once, per port and direction
   * - SLVERR
     - Faults injected, per port
   * - R stalls
     - Cycles with RVALID high and RREADY low on the system port
   * - restarts
     - RESTART writes after a halted ring
   * - reset at cycle
     - Cycle of the injected reset, or -1
   * - block results taken while held
     - Engine results handed over while the system write channel is held,
       printed only by runs with ``sys_write_hold``
   * - meet
     - Completion response and next stream beat of the later job, in cycles
       from its last descriptor beat, against the offset asked for
       (``dr14_retx_same_cycle``)
   * - flag meet
     - Cycle of the held extra beat, and the job's last write response and
       completion address in cycles after it (``overrun_at_record``)
   * - first HARQ read
     - Cycle of a job's first HARQ read and of the other job's completion
       address (``same_base_rejected``)
   * - downlink job stopped
     - Blocks and coded bits written by an aborted downlink job

Running
-------

``make test-top`` runs ``dv/tb/run_suite.sh``, which builds the testbench,
runs the list in parallel and ends with the line ``N passed, N failed``.
A single test runs as::

   dv/tb/run_top.sh TEST SEED [plusargs]

It writes the vectors to ``build/top/TEST_SEED`` through
``python3 -m wz_model.gen_top`` (``gen_dl`` for the downlink tests) and leaves
``run.log`` beside them. The downlink side is compiled into every build, and a
run whose vectors have no ``dl_jobs.txt`` leaves it idle.

.. list-table::
   :header-rows: 1

   * - Setting
     - Default
     - Effect
   * - ``SEED``
     - 1
     - Seed of the generator tests in ``run_suite.sh``
   * - ``JOBS``
     - ``nproc``
     - Parallel runs in ``run_suite.sh``
   * - ``RAND_RESET``
     - 2
     - ``+verilator+rand+reset`` value (0 starts from zero)
   * - ``RESET_BASE_TEST``
     - by seed
     - Job set under ``reset_mid_traffic``
   * - ``TOP_TIMEOUT``
     - 3600
     - Wall-clock limit of one run in seconds
   * - ``+axi_ready_pct=N``
     - 80
     - Ready and RVALID probability of both memories
   * - ``+reset_mid_traffic``
     - off
     - Reset test mode
   * - ``+incremental``
     - off
     - Rings the doorbell and consumes completions during the run. Tests that
       drop or truncate streams are not valid in this mode, because a beat
       whose job is not yet fetched is dropped as stray while another job is
       current.
   * - ``+cmpl_fault=N``
     - off
     - Adds a fault on completion entry N to the system memory. The expected
       memory is unchanged, because the completion is written again after
       RESTART. Exactly one restart is required.
   * - ``+engines=1``
     - off
     - Selects the one-engine build. A binary of the other build stops at once
       when given this setting.
   * - ``+timing_log=FILE``
     - off
     - Writes ``beat N CYCLE`` for every accepted stream beat and ``cmpl N
       CYCLE`` for the address handshake of every completion write

A run that cannot generate its vectors, build or finish is a failure.

The generator also writes ``jobs.txt`` when a test keeps to the conditions of
the completion-time bound (memory latencies of at most 100 cycles, no abort
and no held system writes). It holds the beat that closes each job at the
stream and the job's allowance. ``run_top.sh`` then adds ``+timing_log`` and,
after a passing run, checks every completion against the bound with
``python3 -m wz_model.faults bound``. A job above its bound fails the run. Runs
with ``+axi_ready_pct``, ``+cmpl_fault``, ``+incremental`` or
``+reset_mid_traffic`` leave those conditions and are not checked.

Slot time
---------

``make slot`` runs ``dv/tb/run_slot.sh``, which times the slot cases on the
default build one after another (``SLOT_JOBS`` runs more at once) against
172,800 cycles. Both memories answer after exactly 100 cycles and the stream
has no gaps. The uplink slot is one job (BG1, Zc 384, C = 141, 8 iterations,
ET off) in both HARQ modes, because the requirement names neither. ``rv0`` to
``rv3`` combine RV n with the RV0 image of the same slot, preloaded in HARQ
memory, and ``rv0_flush`` to ``rv3_flush`` are first transmissions at RV n
without a prior. The script prints each RV's figure as the worse of its two
modes. The uplink cases and ``low_rate`` are timed from the first beat
offered to the last completion response. The downlink case ``dl`` is one job
(TBS 1,179,864, G 1,257,984, BG1, Qm 8, four layers, RV0, C = 141) timed from
the first downlink descriptor read to the last downlink completion response.
``dl_rv2`` runs the same job beside the uplink case ``rv2``, and
``dl_rv2_flush`` beside the uplink case ``rv2_flush``. Both slots of these
cases must be within the bound, and the case's figure is the longer of the two
times. The script writes ``build/slot/result.txt`` and fails when a case is
over the bound or its run fails. ``SLOT_CASES`` selects cases by name.

``uci_slot`` runs the uplink case ``rv2``, the downlink case and a UCI slot of
24 jobs together, all rung at the start of the run, and ``uci_slot_flush``
runs the same with the uplink case ``rv2_flush``. Eight UEs each have a
HARQ-ACK job (A = 20, E_UCI = 1,024), a CSI part 1 job (A = 64, E_UCI = 2,048)
and a CSI part 2 job (A = 400, E_UCI = 4,096, two segments). The HARQ-ACK and
CSI part 1 jobs of every UE are descriptors 0 to 15 and are rung at once. The
CSI part 2 job of UE u is descriptor 16 + u, rung 500 cycles after the write
response of the UE's CSI part 1 completion (``uci_submit``). The UCI time runs
from the first UCI descriptor read to the last UCI completion response. The
case's figure is the longest of the uplink, downlink and UCI times, and each
must be within 172,800 cycles. As for each RV, the script prints the figure of
the downlink and of the UCI slot beside RV2 as the worse of the two HARQ
modes.

UCI latency
-----------

``make uci-latency`` runs ``run_slot.sh`` with the cases ``uci_ack``,
``uci_ack12`` and ``uci_max`` from ``python3 -m wz_model.uci_slot``. Each is a
single UCI job on an idle block, with both memories answering after exactly
100 cycles. It is timed from the job's descriptor read (AR handshake) to its
completion's write response and must also pass every check of a UCI test.

.. list-table::
   :header-rows: 1

   * - Case
     - A
     - E_UCI
     - Code
     - Bound
   * - ``uci_ack``
     - 20
     - 1,024
     - C = 1, K = 31, N = 256, repetition
     - 4,000
   * - ``uci_ack12``
     - 12
     - 256
     - C = 1, K = 18 and three parity-check bits (one by row weight), N = 256,
       E_r = N
     - 4,000
   * - ``uci_max``
     - 1,706
     - 16,384
     - C = 2, K = 864, E_r = 8,192, N = 1,024, repetition
     - 24,000

The HARQ-ACK target of the interface specification is the A = 20 case.
``uci_ack12`` is the smallest valid UCI payload and is held to the same bound.

Results
~~~~~~~

The cycles of every slot case and of the three UCI latency cases are given,
with the commit they were measured on, in the results table of the README
(Measured results).

The UCI path decodes one segment at a time, so the UCI time of ``uci_slot``
is about the sum of the decode times. In an earlier run on commit 8bb057e, not
rerun on the present tree, the sixteen HARQ-ACK and CSI part 1 jobs had
completed about 31,700 cycles into the run, and the sixteen segments of the
eight CSI part 2 jobs (N = 1,024 each) took the rest. That ``make slot`` run
with ``SLOT_JOBS=2`` took 17 minutes of wall time with the top-level build,
beside two layouts.

Status
------

``dv/tb/run_suite.sh`` runs every generator test at seed 1 plus the runs of
``dv/tests/cases/top_suite.txt``, a few of them on the one-engine build. The
number of runs, the result of the last full run and the cover points that its
instrumented runs hit are given in the results table of the README (Measured
results). Runs that are expected to fail are listed in
``dv/tests/cases/known_failures.txt``, each with the first failing line of
its log and a reason. It holds the scheduling tests that do not pass yet.

The first failing line of a run is the first line of its ``run.log`` that
begins with ``ERROR`` or ``MISMATCH``, the prefixes of every error that the
testbench and its checkers print, or a Verilator ``%Error`` line of a failed
assertion. The verdict lines at the end (``FAIL``, ``%Fatal`` and the
``$stop`` after it) do not count. A listed run passes the suite only when it
fails on exactly its listed line. One that fails on another line, or whose
log has no failing line at all (a crash, or a time-out that printed nothing),
fails the suite, with the listed and the actual line or the log named. A
listed run that passes is reported, so the list can be shortened. The
comparison is exact, so a change that moves a listed failure, if only by a
cycle, fails the suite until the list carries the new line. A ``#`` in a
listed line stands for one decimal number. It is used only where the
instrumented build of ``make ci`` prints another number than the plain build
of ``make test-top``: ``sched_mode`` reaches its first failure at cycle 4,056
in the instrumented build and at 4,030 in the plain one.
``dv/tb/known_failures.py`` reads the list for the suite and for the coverage
step, which passes over a listed run without coverage data under the same
comparison only, and ``dv/tb/known_failures.py first LOG`` prints the line
to list for a run.

``wz_dispatch`` indexes its buffer arrays at their own width, so the
one-engine build uses the default warnings. Assertions in that build check
that every buffer index it receives is below its buffer count.

Earlier, wider campaigns from the same testbench covered every generator test
at seeds 2 to 8, seeds 11 to 13 with ``+axi_ready_pct=25``, seeds 14 and 15
with ``+cmpl_fault``, the tests with complete streams at seeds 20 to 23 with
``+incremental``, and ``reset_mid_traffic`` at seeds 1 to 24 and 31 to 34.
Those campaigns found the difference over CNT_DROPPED (the specification now
says that rule-3 drops are not counted) and the failure of
``abort_before_stream``, whose cause was in the HARQ write-back line issuer
and is fixed. They were not repeated after the last RTL changes, and they
predate the downlink tests.

Unit benches
------------

``make test-unit`` runs ``scripts/run_units.sh``, which runs the bench of each
unit in turn and sums their ``N passed, N failed`` lines. The benches are seg,
jobq, crc, ingress, rr, harq, engine and out on the uplink, dlq, enc, rm and
sys_arb on the downlink, pol_cons, pol_src, pol_dec, pol_out and ucq on the UCI
path, and uci, the bench of the whole UCI subsystem. The sys_arb bench also runs the wz_seg_arb bench
and the sys_arb formal harness in simulation. Each unit note describes its
own bench, and the UCI benches share their result counting in
``dv/unit/bench_lib.sh``. Two entries test no RTL. dl_bfm is the self-test of the downlink
testbench parts described under Downlink reset and loopback, and uci_bfm that
of the UCI checker (see below).

Every unit bench starts its flops and its own variables from random values
(``+verilator+rand+reset+2``), as the top-level suite does, and its reset
starts high and falls before the first clock edge, so that each asynchronous
reset sees a falling edge. Benches that take a seed use it for these values
too. The sys_arb formal harness, run there in simulation, still starts from
zero.

Every bench build passes ``-Werror-USERERROR -Werror-USERFATAL`` (from
``dv/unit/bench_lib.sh``), so an elaboration ``$error`` or ``$fatal``, such as
an unsupported configuration, stops the build and fails the bench. Verilator
otherwise reports them as warnings under ``-Wno-fatal``. The formal, RAM macro
and gate-level builds pass the same flags.

The engine bench also builds ``tb_engine`` at 16 lanes, the size at which the
decoder datapath is laid out (Sign-off, Sub-units). Its vectors come from the
reference model through ``dv/unit/engine/gen_lanes.py``: three blocks of every
lifting size up to 16 that a block with a CRC16 can have (BG1 Zc 2 to 16, BG2
Zc 4 to 16 without 5, 9 and 13), one more block of each base graph at Zc 16,
the five early-termination CRC stops, the four filler blocks (Decoder
engine, Verification) and five overlapping block pairs, 86 blocks in all.
Five of the six not-decoded blocks run at Zc 16. The abort at the CRC check
interlock is left out, because at 16 lanes a check ends inside the next
iteration. The run is made with random ``hd_ready`` and again with long
stalls, 196 checks each on seed 1.

The rm bench checks that only the last burst of a job stops short of both 16
beats and the 4 KB boundary. This check kills mutant M35 (see Mutants).

The total of checks of the last run is given in the results table of the
README (Measured results). The split by bench below is from an earlier run,
the ``.ci/run`` of a clean clone of commit d985264, and was not rerun on the
present tree: seg 400, jobq 888, crc 603, ingress 28, rr 615, harq 26, engine
116, out 35, dlq 10,702, enc 111, rm 77, sys_arb 12, dl_bfm 24, uci_bfm 42,
pol_cons 405, pol_src 340, pol_out 9,614, ucq 399,607, pol_dec 6,441 (list
sizes 8, 4 and 2) and uci 118. The rr script runs the dispatch bench too. One
HARQ rate case is listed as a known failure.

The benches also measure the throughput of their units. Only the UCI rate
recovery row names the commit it was measured on, and the others were recorded
without one.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Target
     - Result
     - Command
   * - Rate recovery, Zc 384, with and without repetition, Qm 1 to 8
     - 16 LLRs per cycle
     - 15.98 to 16.00 LLRs per cycle
     - ``dv/unit/rr/run.sh``
   * - Downlink rate matching, merge rate while a job runs
     - 16 coded bits per cycle at Zc 16 and above
     - 15.96 at Zc 384 Qm 8 (10 blocks), 15.09 to 15.61 at Zc 16, 7.72 at
       Zc 8
     - ``dv/unit/rm/run.sh``
   * - HARQ prefill, R channel busy from the first header to the last line,
       100-cycle latency
     - 90 %
     - 98.0 % at Zc 384, 90.8 % at Zc 64 (66-column priors), 87.3 % at Zc 64
       with 24-column priors
     - ``dv/unit/harq/run.sh``
   * - UCI rate recovery (``wz_pol_src``), one block after another, 100-cycle
       latency
     - at least 1 LLR per cycle
     - 1.976 to 1.997 LLRs per cycle on repetition blocks with E_r of 1,024
       and more, 1.987 over all filled blocks, from an earlier run on the
       branch commit merged in 50f2bd5, not rerun on the present tree
     - ``dv/unit/pol_src/run.sh``
   * - Decoder cycles per iteration, BG1 Zc 384, RV2 (28 active rows) and all
       columns
     - none
     - 259 and 377, the same with CRC early termination
     - ``dv/unit/engine/run.sh measure``
   * - UCI decoder cycles per block, hand-over to the last output word, no
       stalls
     - none
     - 142 (N 32, K 18), 764 (N 256, K 31), 3,006 (N 1,024, K 75), 5,606
       (N 1,024, K 864), 6,130 (N 1,024, K 1,023)
     - ``dv/unit/pol_dec/run.sh``
   * - UCI code construction, request to masks
     - none
     - at most 135 cycles
     - ``dv/unit/pol_cons/run.sh``

Formal proofs
-------------

Nine blocks are proved with SymbiYosys on small harnesses in ``dv/formal``.
Each harness instantiates the unmodified RTL and drives it from free inputs,
which it turns into legal traffic by construction (for example, an offer that
was not taken is repeated unchanged). Only the ``pol_ptr`` and ``pol_sel``
proofs rest on ``assume`` statements. Those of ``pol_ptr`` are proved on the
same harness by ``pol_ptr_walk``, and those of ``pol_sel`` by ``pol_count``.
The RTL
is read with ``SYNTHESIS`` defined, because the formal front end accepts only
properties of one boolean expression and the RTL assertions use implications.
Each harness therefore states its properties as single expressions for the
solver, and where an implication reads better in simulation it states them a
second time for Verilator.

.. list-table::
   :header-rows: 1

   * - Block
     - Size
     - Properties
     - Engine
     - Result
   * - ``wz_fifo``
     - DEPTH 3, 4-bit data
     - A tagged push comes out exactly once, unchanged, and after every entry
       pushed before it. The count equals pushes minus pops and never passes
       DEPTH, and the handshakes follow the count.
     - ``abc pdr``, unbounded
     - PASS, 1 s
   * - ``wz_bitpack``
     - IN_W 4, OUT_W 2, messages up to 31 bits
     - A tracked input bit leaves at its own stream position with its value.
       No more bits leave than entered and at most BUF_W are held. The last
       word brings the output count to the input count exactly, and only the
       last word is partial. A word is offered whenever a whole word is held
       or the last chunk has been taken.
     - ``abc pdr``, unbounded
     - PASS, 5 s
   * - ``wz_seg_div``
     - 6-bit dividend, 4-bit divisor
     - For every start with ``dividend >> qbits < divisor``, quotient times
       divisor plus remainder equals the dividend and the remainder is below
       the divisor. ``done_o`` rises exactly ``qbits`` cycles after the start,
       with ``busy_o`` high until then.
     - ``abc pdr``, unbounded
     - PASS, 10 s
   * - ``wz_dispatch``
     - two engines, 32 lanes
     - A soft buffer is allocated only after both the engine load done and the
       write-back read done of its previous block. Reorder entries are
       allocated in ring order, together with the prefill request for the same
       buffer. Rate recovery is offered only an owned, prefilled buffer, an
       engine is started only on an owned, prefilled buffer of its own pair,
       and write-back is requested only for an owned buffer. At most eight
       reorder entries are in use.
     - ``abc bmc3``, bounded, depth 20
     - PASS, 39 s (the cover task 5 s)
   * - ``wz_dispatch``
     - one engine, 32 lanes
     - The same properties
     - ``abc pdr``, unbounded
     - PASS, 63 s
   * - ``wz_jobq_hmask``
     - eight slots, in an abstract job ring
     - Every set mask bit names a busy slot whose job is older than the
       slot's own. No slot waits on itself, a free slot has an empty mask, and
       the wait output is the OR of the slot's mask.
     - ``abc pdr``, unbounded
     - PASS, 7 s
   * - ``wz_sys_arb``
     - three requesters, grant-order depth 2, 2-bit IDs and payloads
     - W leaves in the grant order of AW, no W beat leaves the master before
       the AW of every earlier burst was taken there, and no more writes are
       granted than the arbiter can hold. Per requester and channel (AR, AW, W, R and B) at
       most two transfers are held, and none while the channel is idle. R and
       B reach only the requester of their ID. AR, AW and W at the master and
       R and B at each requester hold still while stalled.
     - ``abc pdr``, unbounded
     - PASS, 5 s
   * - ``wz_pol_sel``
     - four paths (8 candidates), 3-bit metrics
     - At most four survivors, min(4, active) of them in slots 0 up, each an
       active candidate with its own metric, each slot ahead of the next by
       the tie rule (smaller metric, or equal metric and smaller index), and
       every active candidate left out behind the last survivor. Lemmas on
       the way: a candidate ahead has the smaller count, the counts of
       active candidates are distinct, below their number and all taken.
     - ``smtbmc bitwuzla``, bounded, depth 8, which covers the pipeline
     - PASS, 29 s
   * - ``wz_pol_sel``
     - eight paths (16 candidates), 4-bit metrics
     - The rank of each slot: every active candidate's rank (active
       candidates ahead of it by the tie rule) is correct and distinct from
       the others, and slot r holds the candidate of rank r
       (``pol_sel_rank``). The whole property is simulated only at
       this size.
     - ``smtbmc bitwuzla``, k-induction, unbounded
     - PASS, 3 min 51 s of processor time
   * - counting facts
     - 8-bit sets
     - A strict subset counts less, a set less one member counts one less,
       and a set without some member counts below 8 (``pol_count``).
     - ``smtbmc bitwuzla``, combinational
     - PASS, 1 s
   * - ``wz_pol_ctl``
     - eight paths, N of 32 or 64, free bit kinds and survivor parents
     - The walk reads an LLR or partial-sum stage only after writing it in the
       same block, applies no selection beside a stage write or a start, and
       writes only stages that have pointers (``pol_ptr_walk``).
     - ``abc pdr``, unbounded
     - PASS, 55 s
   * - ``wz_pol_ctl`` and ``wz_pol_ptr``
     - the same
     - Every path's pointer at a stage it holds values for names the copy
       that holds them, and every active path reads each stage through such a
       pointer, so no path reads a copy that another path has overwritten
       (``pol_ptr``, the three walk facts assumed).
     - ``smtbmc yices``, k-induction, depth 2
     - PASS, 46 s

The dispatch harness replaces ``wz_sb_buf`` with a stand-in without storage
(``wz_sb_buf_stub.sv``), because the buffer contents never reach the
allocation logic. The job table is built from free busy, ready, accepted and
block-count bits per slot, and a slot flagged as current carries the ring
index the walk waits for. Prefill, rate recovery and write-back answer only
for a buffer that was handed to them, and each engine holds at most two
started buffers and decodes one block at a time. The data ports are idle.

The hmask harness keeps an abstract ring of eight slots. Fetch and validation
run in ring order and completions come in any order, and each slot carries the
lap bit of its job, from which the harness derives which job is older. The
same-base flags are free inputs in every cycle. The sys_arb harness drives
three requesters (``sys_arb``), or the eight of wz_top (``sys_arb_full``), and
the slave from registers that change only after a
handshake, so every channel is stable by construction. Any burst length and
any response ID is allowed, and IDs that name no requester are folded onto
requester 0. W beats carry the index of their requester, and a shadow queue
of the AW grants gives the order W must follow.

The selector is a pipeline of three stages without feedback, and each stage
loads only from the one before it, so the slots of a selection depend on its
own candidates alone. The pol_sel harness therefore checks the selection taken
in the first cycle after the initial reset, with every later input and reset
free, and depth 8 takes it through the selector and the two stages of
registered copies on which the property is checked. A selection taken later
is the same case shifted in time. In simulation every selection is checked.

The metric width is 3 bits, the smallest that gives four survivors distinct
metrics. Among eight candidates ties are then frequent, and the top value
stands for the saturated metric. The width is a parameter of the harness
(``METRIC_W``), and so is the list size (``PATHS``).

The counting argument is cut into two steps. The count lemmas are proved on
the selector's counts, then assumed two cycles later when the property is
checked on the registered slots. They rest on three counting facts about
pairs of sets, which the harness assumes for every pair of the selector's
candidate sets. The facts hold for any sets, and ``pol_count`` proves them on
free inputs, so the assumptions exclude no behaviour. In simulation the same
facts are assertions.

We did not prove the property at eight paths. With the facts assumed, the
count lemmas alone ran for more than five minutes without an answer at 16
candidates, and the earlier rank proof at that size (slot r holds the
candidate of rank r, by k-induction) took 4 to 7 minutes of processor time
and is replaced by this proof. At eight paths the property is checked in the
random simulation only, where the harness runs with 16 candidates and 4-bit
metrics. At two paths the same harness proves it in 2 s (not in
``make formal``).
The pol_ptr harness keeps, per path and stage,
the copy that holds the path's values, moved by the stage writes and copied
at selections, and a per-block record of the stages written.

With two engines ``abc pdr`` did not converge within ten minutes, so that
configuration is proved to a bound only. A cover run (``dispatch_cover.sby``)
checks that a buffer can be allocated again within the bound. It is first
reached at step 12, so depth 20 takes every buffer through one full lifetime
into its reuse. The one-engine proof has no bound, but it never exercises the
choice between engines.

We checked that each proof can fail by running it on mutated copies of the
RTL: a FIFO pointer wrapping one entry late, ready stuck high and corrupted
storage, a bit packer ready limit one too high, a chunk mask one bit too wide
and ``out_last_o`` missing when a message ends on a word boundary (found only
by the progress property), a divider done one cycle early and a strict
comparison in the subtract step, and a dispatch release after the load done
alone (found at step 12 with one engine and with two). Every mutant failed.
For the sys_arb proof, mutants that take W from the AW winner instead of the
head of the grant order, or that drop one B response, fail within five steps.
No such run is recorded for the hmask proof. For pol_sel, a tie rule by
strict comparison, a last slot that takes the candidate of rank 4 instead of
rank 3, and a slot 1 that is never kept each fail at step 7 (the first two
on the dropped-candidate property, the third on it and on the survivor
count). A step fact that adds two instead of one fails ``pol_count``. For pol_ptr_walk, a drain one cycle short
fails at step 6, and for pol_ptr a write that leaves the pointer unchanged
fails the induction.

The equivalence proofs of mutant rows are run by ``make mutants`` and are
described under Mutants.

Deadline scheduling proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~

We check the deadline staging and scheduler with bounded proofs at two cells,
four slots, two staging entries per cell and rings of four, in deadline mode.
Ring indices start two short of the wrap. The scheduler harness
(``wz_formal_jobq_sched``) feeds ``wz_jobq_sched`` from a model of the staged
heads. The flow harness (``wz_formal_jobq_flow``) adds ``wz_jobq_stage`` with
its fetch and validation, using one valid descriptor form whose tag, deadline
and QM are free, so rejects, descriptor errors, DUP_TAG, BAD_CELL and
BAD_DEADLINE all occur.

.. list-table::
   :header-rows: 1

   * - Job
     - Mode
     - Depth
   * - ``jobq_sched``
     - BMC
     - 25
   * - ``jobq_sched_cover``
     - cover
     - 16
   * - ``jobq_flow``
     - BMC
     - 26
   * - ``jobq_flow_cover``
     - cover
     - 22

The properties are:

* successive slot entries of one cell advance the ring index by one;
* every staged job takes exactly one slot, the next free one in sequence;
* at most one requested job that is not aborted waits for its stream to begin.

The covers show a wrap between two entries of one cell, both cells taking
slots, a request waiting while a head that needs a stream is ready, a head
with no stream moving past a waiting request, and a second request issued
after a stream began. These are bounded proofs, not inductive ones, so they
hold only up to the stated depths.

Random simulation
~~~~~~~~~~~~~~~~~

The same harnesses run together in ``wz_formal_tb`` on Verilator with
``--assert``, so the RTL assertions are checked as well. A run lasts 20,000
cycles with random stimulus, random initial state and one reset halfway. It
fails unless it sees at least 100 of each of these events: tracked FIFO
tokens leaving, tracked bits leaving, divisions with more than two quotient
bits, buffer allocations, buffer releases, hmask validations in a cycle in
which some slot waits and polar selections that fill all eight slots. It also
needs 30 partial-sum reads with eight active paths and 20 finished polar
blocks. The sys_arb harness is not in this testbench. Its own random runs
of 200,000 cycles, with three and with eight requesters, are part of the
sys_arb unit bench.

Running
~~~~~~~

``dv/formal/run.sh`` runs the fourteen proof files (``fifo``, ``bitpack``,
``seg_div``, ``dispatch``, ``dispatch_cover``, ``dispatch_one``, ``hmask``,
``sys_arb``, ``sys_arb_full``, ``pol_sel``, ``pol_count``, ``pol_sel_rank``,
``pol_ptr`` and ``pol_ptr_walk``) with ``sby -f`` into ``build/formal/<proof>``,
``FORMAL_JOBS`` at a time (half the cores by default), then builds the
testbench and runs it at seeds 1 to 3. It ends with the line
``N passed, N failed`` over 17 entries. A proof that fails, errors or times
out counts as failed. ``pol_sel`` has its own limit of 600 seconds and
``pol_count`` one of 60, because they are meant to stay short. We measured
``pol_sel`` at 29 s of wall time (26 s of processor time) alone on one core
(``taskset -c 2``) of a loaded machine.

.. list-table::
   :header-rows: 1

   * - Setting
     - Default
     - Effect
   * - ``FORMAL_TIMEOUT``
     - 1800
     - Wall-clock limit of one proof in seconds
   * - ``FORMAL_JOBS``
     - half the cores
     - Proofs run side by side
   * - ``FORMAL_SEEDS``
     - ``1 2 3``
     - Seeds of the random simulation

The result of the last run is given in the results table of the README
(Measured results). Before the whole selection property was added, the
rank proof of ``pol_sel`` at eight paths stood alone, and its induction step
took 7 minutes 14 seconds of processor time. It is kept as ``pol_sel_rank``
beside the whole property at four paths.

Coverage
--------

Coverage is measured on Verilator's own line and branch points. The top
testbench and the unit benches are built a second time with
``--coverage-line --coverage-user`` into ``build/cov``, and every run writes its
own ``coverage.dat``. ``WZ_COVERAGE=1`` selects this build in
``dv/tb/run_top.sh``, ``dv/tb/run_suite.sh`` and the unit ``run.sh`` scripts,
and ``BUILD_DIR`` moves a unit bench out of its usual folder. Without the
variable the scripts behave as before.

``make coverage`` runs ``dv/cov/run.sh``, which runs the top suite and then
eighteen unit benches side by side (seg, jobq, crc, ingress, rr, harq, engine,
out, dlq, enc, rm, sys_arb, pol_cons, pol_src, pol_out, ucq, pol_dec and uci). It merges the data with ``verilator_coverage``
and writes ``build/cov/summary.txt`` (per-file table, cover point counts,
exclusions), ``build/cov/uncovered.txt`` and an annotated source tree in
``build/cov/annotated``.

``make ci`` does not run the tests a second time for coverage. It runs
``WZ_COVERAGE=1 make test`` once, so the model tests, the unit benches of
``scripts/run_units.sh`` (into ``build/cov/<unit>``) and the top suite (into
``build/cov/top``) run on instrumented builds, and their pass and fail
results are the test results of the run. After the formal proofs,
``dv/cov/run.sh --reuse`` checks that each suite run and each of the eighteen
units wrote coverage data and merges every ``.dat`` file under
``build/cov``. It fails when ``build/cov`` does not exist. Because it merges
whatever data it finds, ``build/cov`` must be cleared before an instrumented
run whose test list has changed, to avoid counting runs that are no longer
in the suite.

We count only files under ``rtl/``. A point is summed over every instance and
every run, so a line of ``wz_fifo`` is covered when any of its instances
reaches it. Lines are the source lines of Verilator's line points (statement
blocks). Branches are the if/else and ``?:`` points and the case arms.
Continuous assignments carry no point in Verilator.

The run fails when lines or branches are below 90 %, when a run wrote no
coverage data (build failure, crash, timeout or an assertion stop) unless it
is a listed known failure that stopped on its listed first failing line
(Status), when a cover point of the plan is not hit, when an exclusion is
malformed, or when the merged data hold a point inside an exclusion (see
Exclusions). A test
that completes with a mismatch is listed as a note and is left to
``make test``.

Exclusions
~~~~~~~~~~

An exclusion sits in the RTL around the code it removes, as a pair of
Verilator comments, with its reason on the line directly below
``coverage_off``:

.. code-block:: systemverilog

   // verilator coverage_off
   // Coverage: default arm of a case over every state, unreachable from reset
   default: state_q <= ST_IDLE;
   // verilator coverage_on

Both directives stand alone on their lines in exactly this spelling, and the
reason is the rest of the ``// Coverage:`` line. Verilator creates no line or
branch point for the code between the two comments, so an excluded point is
missing from every ``coverage.dat`` and from the merged data. It counts
neither as hit nor as missed, and the exclusion moves with its code when the
file is edited.

``python3 dv/cov/exclusions.py`` reads the comments of every file under
``rtl/`` and prints one row per exclusion with its file, the lines of its two
comments, its reason and its first line of code. ``dv/cov/summary.py`` writes
the same table into ``build/cov/summary.txt``. Both report an error for:

- a ``coverage_off`` without a ``// Coverage:`` line with a reason directly
  below it
- a ``coverage_off`` with no ``coverage_on`` after it in the same file, a
  second ``coverage_off`` before its ``coverage_on``, or a ``coverage_on``
  without a ``coverage_off``
- a coverage directive in any other form (``/* verilator coverage_off */``,
  ``coverage_block_off``, text after the directive)
- an exclusion that holds no code
- a ``coverage_off`` in a Verilator configuration file (``*.vlt``), which
  would exclude lines from outside the RTL

``make lint`` runs the scan and fails on an error, and so does the coverage
check. The coverage check also fails when a point of the merged data lies on
a line between a ``coverage_off`` and its ``coverage_on``. That happens when
data from a build older than the comments is merged, or when Verilator did
not honour a comment.

We checked Verilator 5.052 on a small module built with
``--coverage-line --coverage-user``. With the comments, a constant function,
an if/else in a function, a case default arm and an ``always_ff`` block under
``ifndef SYNTHESIS`` left no point in ``coverage.dat`` and none in the file
written by ``verilator_coverage --write``. An if statement excluded from the
middle of a block left the block's point in place with a line span that skips
the excluded lines. Without the comments the same code had line, branch and
case points. The same module showed that an arm in a function that ends in
``return`` always counts 0 although it runs, for the line points of an
if/else-if chain and for the branch points of an if/else alike, while the
same arms ending in an assignment are counted.

The exclusions fall in four groups:

- constant functions that build CRC and Gold sequence tables while the
  design is elaborated (``wz_crc``, ``wz_harq_crc32``, ``wz_ingress_gold``)
- functions whose arms end in ``return`` (``clamp_lanes`` in ``wz_ldpc_dp``,
  ``row_wrap`` in ``wz_rr``)
- default arms of case statements that list every state of their enum
  (``wz_ldpc_ctl``, ``wz_out``, ``wz_out_cmpl``)
- tracking logic under ``ifndef SYNTHESIS`` that only feeds assertions
  (``wz_ingress_stats``, ``wz_rr``)

They replace a list of line ranges, seven of which had moved onto other code
after RTL edits. Each of the ten ranges was compared with its file before it
was turned into a pair of comments, and each still covered the code its reason
named.

Cover points
~~~~~~~~~~~~

``dv/cov/wz_cov_top.sv`` is bound into ``wz_top`` in the coverage build only.
Its ``cover property`` statements watch the ports and a few internal
handshakes. Job properties are sampled when the completion of an accepted job
starts, and the status when any completion starts. On the downlink the job
properties are read from the downlink job table when its completion record is
taken. A point is hit when its count in the merged data is above zero, and
every point named in the file must be hit.

.. list-table::
   :header-rows: 1

   * - Group
     - Points
   * - Modulation and layers
     - Every QM (1, 2, 4, 6, 8), every layer count, every RV
   * - Code
     - BG1, BG2, CRC none, CRC16, CRC24A, several code blocks, filler,
       limited-buffer rate matching with Ncb below N, two E values in one job
   * - Descrambling
     - DESCR_OFF 0 and DESCR_OFF 1 on an accepted job
   * - Early termination
     - Each ET mode, a block that stops before its iteration limit
   * - Job status
     - Every status code the specification can produce (BAD_BG and BAD_RV
       are never produced, because both fields are fully legal)
   * - HARQ
     - Flush with touched columns, flush with nothing to write (DTX, ABORTED
       or no column), combine with a usable prior, PRIOR_ABSENT,
       HARQ_INTEGRITY, HARQ_WR_ERR, combine block flagged DTX or ABORTED
   * - Stream
     - TREADY low with a beat offered, truncation, overrun, timeout, stray
       beat
   * - AXI back-pressure
     - VALID high with READY low on AR, AW and W of both ports
   * - Engines and queues
     - A start on engine 0 and on engine 1, both engines busy, every reorder
       entry allocated, every job slot busy, ring halted, interrupt raised
   * - Downlink jobs
     - Every QM (1, 2, 4, 6, 8), BG1, BG2, every RV, limited-buffer rate
       matching with Ncb below N, repetition (E above Ncb), C = 1 with CRC16,
       Zc 2
   * - Downlink errors and traffic
     - A payload error on a beat that holds the end of one block and the
       start of the next, an abort that stops a job after at least one block
       and before its last, the downlink ring halted by a completion write
       error, an uplink beat taken while an accepted downlink job is open
   * - UCI code
     - N = 32 and N = 1,024, repetition, puncturing and shortening, segment 1
       of a two-segment job, the filler bit of an odd A, parity-check bits
       without and with n_PC^wm, CRC6, CRC11, E_r = 8,192, a channel read of
       a repetition sum above +127 before saturation
   * - UCI outcomes and errors
     - DTX by the threshold and by all-zero LLRs, a CRC failure, an LLR read
       error, a payload write error, the UCI rings halted by a completion
       write error
   * - UCI aborts and traffic
     - An abort found while the job is queued, while its LLRs are read, while
       it is decoded and while its payload is written, an uplink beat taken
       while a downlink job is open and a UCI job is in the path

The UCI points are sampled inside wz_uci: the code points at the hand-off of
a decoded block to wz_pol_dec, DTX and read errors at the same hand-off, the
CRC failure at a block's last output word, the write error at the done
record. An abort point is hit when the abort flag of a slot rises while that
job is in the phase named: queued (in the table, not yet taken by
wz_pol_src), reading (taken, last block not yet handed on), decoding (one of
its blocks in wz_pol_dec) or writing (output words taken by wz_pol_out, done
record not yet sent). Only the top-level UCI tests can hit these points. The
subsystem bench of wz_uci reaches the code points, DTX by the threshold and
the CRC failure, the all-zero DTX, an LLR read error, a payload write error
and an abort while queued on its own, and checks that it does (see the wz_uci
unit note), but not the ring halt, the other abort phases or the traffic
beside the uplink and downlink.

The shared beat is taken from ``wz_enc_src``. The point is hit when the last
word of a block that is not the job's last takes its upper bits from a second
beat (a nonzero byte offset of the word grid) and that beat returned an
error. Such a beat also carries the first bits of the next block. The abort point takes the completion
of an accepted job whose former stopped on the abort (cause ABORT) with
BLOCKS_WRITTEN above 0. The abort then landed while the job's payload was
being read, the case of the n to n + 1 window of Downlink aborts, and the job
neither ended before its first block nor ran past its last.

The block never holds off R or B itself (BREADY and HARQ RREADY stay high, and
the job queue asserts system RREADY whenever read data can arrive), so those
channels have no back-pressure point.

Results
~~~~~~~

The line and branch totals over ``rtl/``, the cover points hit and the
exclusions of the last instrumented run are given in the results table of the
README (Measured results).

The split by unit below is from an earlier run and was not rerun on the
present tree. It is ``dv/cov/run.sh --reuse`` on the data of the ``.ci/run``
test run of commit 2b79b25 (99 top suite runs and twelve units), merged again
at commit 9394388 after the exclusions were moved to the lines they name. That
run used the former list of line ranges, and it predates the UCI units, the
downlink cover points and the descrambling flag.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - common
     - 6 / 6
     - 28 / 28
   * - crc
     - 21 / 21
     - 26 / 26
   * - dispatch
     - 80 / 80
     - 66 / 66
   * - dl
     - 737 / 756
     - 560 / 587
   * - engine
     - 363 / 363
     - 229 / 231
   * - harq
     - 156 / 156
     - 177 / 177
   * - ingress
     - 210 / 212
     - 150 / 156
   * - jobq
     - 309 / 309
     - 144 / 144
   * - out
     - 147 / 147
     - 168 / 171
   * - rr
     - 210 / 210
     - 123 / 126
   * - seg
     - 164 / 165
     - 113 / 115
   * - top
     - none
     - none

The intended sources of a few uplink points are these: ``harq_wr_err_line``
and ``harq_wr_err_header`` reach ``cover_harq_wr_err``, ``combine_dtx``
reaches ``cover_harq_combine_dtx``, and ``rob_full`` holds every reorder entry
allocated (``cover_rob_full``). The one-engine runs record no points for the
second engine, so ``cover_engine_1`` and ``cover_engines_together`` come from
the default build.

The sources of the downlink points are ``dl_basic`` (every QM, both graphs,
every RV, limited-buffer rate matching), ``dl_repeat`` (repetition),
``dl_crc16`` (C = 1 with CRC16), ``dl_zc2`` (Zc 2), ``dl_payload_straddle``
(the shared beat), ``dl_abort`` (both aborted jobs stop after n + 1 blocks),
``dl_cmpl_err`` (ring halted) and ``dl_mixed``, ``dl_reset`` and
``dl_loopback`` (uplink beside downlink).

``dr19_uci_demux`` hits both descrambling points (DESCR_OFF 0 on two jobs,
DESCR_OFF 1 on one).

``build/cov/uncovered.txt`` lists the points left open. In the downlink units
they are mostly default arms of case statements that list every state or Qm
value, and in ``wz_rm`` the arms of ``row_of`` and ``elem_of``, which end in
``return`` and which Verilator 5.052 line coverage does not count (the reason
of the ``row_wrap`` exclusion of ``wz_rr``). We added no exclusion for them.
The uplink units leave a few branches of ``wz_ingress`` (a beat of a later
job while the current job streams, a beat of a closed job during a fill),
``wz_out``, ``wz_rr``, ``wz_seg`` and the engine, as before the downlink.

Fault campaign
--------------

The fault campaign runs 2,000 small jobs through the top-level testbench, each
with exactly one input fault. A job passes when its completion and every byte
the model expects for it are written, and when it completes within the time
bound below.

Batches
~~~~~~~

``python3 -m wz_model.faults generate`` writes 100 vector directories of 20
jobs each, 16 uplink jobs and 4 UCI jobs, and batch *b* uses seed 1000 + *b*.
Job parameters and faults are drawn from the batch seed. Every uplink job is
one code block with CRC16 (TBS 64 to
1,512 bits) of either base graph, with QM 2, 4 or 6, one or two layers,
MAX_ITER 2 to 10 and any ET mode, at an LLR amplitude of 24. The first job of a
batch is longer (TBS 800 to 1,432 at rate 0.3 to 0.4), so the descriptors
behind it are fetched before its stream ends. Jobs with a HARQ fault combine
against a prior, and so do about one in five of the others (invalid
descriptors excepted), against a good one. Every batch runs with a
ring of 32 entries, DTX_THRESH 8 and TIMEOUT 4,000.

Each job draws its data from its own generator, so a fault never changes the
data of another job.

.. list-table::
   :header-rows: 1

   * - Fault
     - Injection
   * - ``early_tlast``
     - The stream is cut at a random beat, which carries TLAST
   * - ``overrun``
     - One to three extra beats with the job's tag after its G LLRs, TLAST on
       the last one in 70 % of the jobs
   * - ``foreign_tag``
     - One to three beats with tag 0x7F00 + job index, inserted into the
       stream or replacing its tail
   * - ``lost_stream``
     - The job has no beats
   * - ``dtx``
     - Every LLR is 0, or in -2 to 2
   * - ``stale_harq_id``
     - Combine against a prior whose header names HARQ_ID XOR 0x100 with a
       valid CRC
   * - ``stale_header_crc``
     - Combine against a prior with one bit flipped in header bytes 4 to 27
   * - ``stale_line_crc``
     - Combine against a prior with one bit flipped in the data or meta word of
       a line in the bitmap
   * - ``slverr_harq_read``
     - SLVERR on the header read or on a line read of a combine job
   * - ``slverr_hard_bits``
     - SLVERR on the hard-bit write
   * - ``bad_field``
     - One of 21 invalid descriptors covering every validation rule that can
       fail, DUP_TAG included (a copy of the previous descriptor)
   * - ``desc_slverr``
     - SLVERR on the descriptor read, and no beats

A lost stream or a foreign-tag tail leaves the job open until the first beat
of a later job closes it by policing rule 2. The model assumes that the later
job is already in the job table, which holds only among the first eight
descriptors of a batch. These faults are therefore placed on jobs 3 to 6,
followed by a job with its own beats, or on the last uplink job, which the
timeout closes after the stream has ended.

The UCI jobs are jobs 16 to 19 of the batch and UCI ring entries 0 to 3. They
are rung at the start of the run beside the uplink jobs, with UCI_DTX_THRESH 0
and memory latencies as above. Their code sizes are drawn from three groups:
A = 12 to 19 with E_UCI = 40 to 1,500, A = 20 to 300 with one segment and
E_UCI up to 3,000, and A = 360 to 800 with two segments and E_UCI up to 4,096.
``wz_model.uci_faults`` draws them and writes ``uci_fault_jobs.txt``. Each
job's data come from its own generator, and the UCI model has no state from
one job to the next, so a UCI fault cannot change another job's expectation.

.. list-table::
   :header-rows: 1

   * - Fault
     - Injection
   * - ``uci_llr_slverr``
     - SLVERR on one LLR beat of the job, in either segment
   * - ``uci_payload_slverr``
     - SLVERR on the payload write burst that holds a random payload beat
   * - ``uci_cmpl_slverr``
     - SLVERR on the first write of the job's completion. The UCI rings halt
       and the testbench restarts them.
   * - ``uci_dtx``
     - Every LLR of the job is 0 (``zero``), or every LLR of segment 1
       (``segment1``, two-segment jobs)
   * - ``uci_abort``
     - UCI_ABORT for the job's tag once its first LLR burst has been requested
       (``first_read``), or once 48 of its LLR beats have been requested
       (``filling``, E_r at least 1,600). The reads of segment 0 have started
       in both, so the model writes segment 0 and ends the job at segment 1.
   * - ``uci_desc_slverr``
     - SLVERR on the descriptor read

Checks
~~~~~~

The testbench checks a batch against the faulted model expectation as in any
other test, so the status, flags, reports, hard bits and HARQ writes of every
job are compared byte for byte, and so are the counters. In a failing batch a
``MISMATCH`` line is charged to the job whose completion entry, output, report
or HARQ region holds the address. Any other error (a design assertion, the
watchdog, a crash or the wall-clock limit) fails every job of the batch. The
``$fatal`` with which the testbench ends every failing run is not such an
error.

For the completion time the testbench runs with ``+timing_log``. The
generator replays the model's policing on prefixes of the stream to find the
beat that closes each job at the stream. A job closed by the timeout is given
the last accepted beat plus TIMEOUT, and a DESC_ERR or DUP_TAG job the closing
beat of the job before it. Because completions are written in order, the
bound is taken from the later of that beat and the previous completion:

.. code-block:: text

   T_cmpl(j) - max(T_close(j), T_cmpl(j - 1)) <= T_job(j)

T_job is the completion-time bound of the interface specification (section
*Completion time*) for the uplink jobs. The generator computes it per job with
``top.job_allowance``, which takes the active rows of every block from the
model, and writes the allowance without the fixed drain of 1,000 cycles to
``jobs.txt``. The testbench memories stay inside the conditions of the bound,
with latencies of 10 to 40 cycles on the system port and 20 to 100 on the
HARQ port and READY or RVALID in 80 % of cycles.

UCI jobs are held to the bound of the interface specification (UCI
completion time), which charges every segment its LLRs at one per cycle, three
cycles per decoder input and four per information or parity-check bit, plus a
drain of 1,000 cycles:

.. code-block:: text

   T_uci(j) = C (E_r + 3 N + 4 (K + n_PC)) + 1000   (1000 for DESC_ERR)

It is taken from the later of the job's descriptor read and the first OKAY
completion write of the UCI job before it, to the address handshake of the
job's first completion write (the failed one for ``uci_cmpl_slverr``). The
testbench writes these cycles to the timing log as ``uci`` lines. A UCI
mismatch is charged to the UCI job it names, and a UCI counter or cause error
that names no job to every UCI job of the batch when no UCI job has a mismatch
of its own.

The neighbour property is checked in the model. Each batch is built once
without faults and twice with faults on the even or on the odd jobs only.
Every job without a fault must give the same status, flags, C, reports, hard
bits, HARQ writes and memory bytes as in the clean batch. The comparison
reports every job when a faulted batch is compared as if it were clean, so it
can fail.

Running
~~~~~~~

``dv/tb/run_faults.sh`` builds the testbench and copies the binary into
``build/faults``, so a rebuild started elsewhere cannot replace it during the
campaign. It then generates the batches, runs them in parallel and calls
``python3 -m wz_model.faults check``. The check writes
``build/faults/summary.txt`` with the counts per fault, the neighbour
differences and every miss with its batch, seed, job and reason. The last line
is ``N passed, N failed`` over jobs. The script exits nonzero when fewer than
99 % of the jobs pass, when a neighbour differs or when fewer than
BATCHES x 20 jobs are checked.

.. list-table::
   :header-rows: 1

   * - Setting
     - Default
     - Effect
   * - ``BATCHES``
     - 100
     - Batches of 20 jobs
   * - ``FAULT_SEED``
     - 1000
     - Seed of the first batch
   * - ``JOBS``
     - ``nproc``
     - Parallel generators and simulations
   * - ``TOP_TIMEOUT``
     - 600
     - Wall-clock limit of one batch in seconds

Result
~~~~~~

``make ci`` does not run the campaign. The result of the last ``make faults``
at the defaults is given in the results table of the README (Measured
results), and its misses are described there under Known issues.

An earlier run with ``JOBS=2``, whose commit was not recorded and which was not
rerun on the present tree, took 597 seconds of wall time for generation and
simulation on two cores. Its 400 UCI jobs were 59 ``uci_abort`` (37
``first_read``, 22 ``filling``), 84 ``uci_payload_slverr``, 67
``uci_llr_slverr``, 66 ``uci_dtx``, 65 ``uci_cmpl_slverr`` and 59
``uci_desc_slverr`` jobs. The UCI job closest to its bound used 69 % of it (a
``uci_payload_slverr`` job of batch 45, 4,418 of 6,377 cycles), and the
longest UCI tail beyond the allowance was 53 cycles, on a DESC_ERR job.

Before the UCI jobs were added, the campaign had 20 uplink jobs per batch.
The figures below are from an earlier run of that campaign at the defaults,
with ``JOBS=3`` on a tree whose RTL, testbench and model equal commit 53defc2,
and were not rerun on the present tree. It ended with
``1999 passed, 1 failed``. The latency column is the largest completion time
minus the allowance, that is the part of the fixed drain of 1,000 cycles that
a job used, so a negative value means the job finished inside its allowance
alone. The closest job used 55 % of its bound (an ``early_tlast`` job of
batch 36, 2,866 of 5,202 cycles), and the longest tail beyond the allowance
was 136 cycles among the passing jobs, on a DESC_ERR job. The one miss was
job 4 of batch 43 (seed 1043), a ``foreign_tag`` fault of the ``tail``
variant, which completed 2,166 cycles after its input against a bound of 1,789
with the model's status and bytes, for the reason below. The model showed no
neighbour difference.

The completion bound does not allow for one wait that the interface
specification requires. A foreign beat at the head of the input buffer waits
while any fetched job is not yet validated, and the campaign measures the
close of a job at the handshake of its closing beat, which can already sit in
the two-beat input buffer behind the foreign beat. A ``foreign_tag`` job of
the ``tail`` variant can therefore miss its bound while its status and bytes
match the model. Such a miss is listed in the summary and counts against the
99 % target. We left the bound and the campaign's measure unchanged.

.. list-table::
   :header-rows: 1

   * - Fault
     - Jobs
     - Passed
     - Latency
   * - ``bad_field``
     - 185
     - 185
     - 51
   * - ``desc_slverr``
     - 188
     - 188
     - 136
   * - ``dtx``
     - 164
     - 164
     - -544
   * - ``early_tlast``
     - 171
     - 171
     - -188
   * - ``foreign_tag``
     - 184
     - 183
     - 1377
   * - ``lost_stream``
     - 36
     - 36
     - -559
   * - ``overrun``
     - 194
     - 194
     - -382
   * - ``slverr_hard_bits``
     - 175
     - 175
     - -474
   * - ``slverr_harq_read``
     - 149
     - 149
     - -754
   * - ``stale_harq_id``
     - 175
     - 175
     - -706
   * - ``stale_header_crc``
     - 181
     - 181
     - -674
   * - ``stale_line_crc``
     - 198
     - 198
     - -855

Before the fix of the HARQ line issuer after a context ring wrap, the same
batches stopped at design assertions in 18 of 100 batches (``wz_dispatch``:
"write-back reads the buffer in rate recovery" and "write-back done for a
free buffer", ``wz_harq_wb``: "line written before the header invalid
response"). They needed several faulted jobs in flight, for example the
faults of jobs 0, 2, 4, 5, 6 and 7 of batch seed 1003. These batches are the
ones to rerun first after a change in dispatch or HARQ write-back.

Mutants
-------

``make mutants`` checks that the tests can fail. ``scripts/run_mutants.py``
applies each row of ``dv/mutants/mutants.tsv`` (one-line RTL faults) to a copy
of the tree and runs the test named in the row, and the table, its columns and
the drawing rules are described in the *Mutants* note. The
table holds 80 rows. M31 left it with the ingress discard state whose line
it changed, and M06, M08, M14, M15, M37, M41 and M42 left it when the slot
lifecycle of the three queues moved to ``rtl/common`` and took their lines. M35 to M44 were drawn with seed 59 from the downlink
units only, five from control lines and five from the rest, and each runs
against the bench of its own unit (``unit:rm``, ``unit:enc`` or
``unit:dlq``). M45 to M60 were drawn with seed 67 from ``rtl/uci`` only,
eight from control lines and eight from the rest, and run against the UCI
unit benches (seven ``unit:pol_cons``, four ``unit:pol_src``, four
``unit:pol_dec`` and one ``unit:pol_out``). The generated sequence table
``wz_pol_seq_pkg.sv`` is not drawn from. M51 and M55 are proved equivalent,
and the benches kill the others without change. M61 to M64
were drawn with seed 83 from ``wz_w_issue``, the W burst queue shared by the
three write stages. All four are control lines, because the byte mirror has
no operator to draw, and they run against ``unit:out``. M65 to M72 were
drawn with seed 73 from ``wz_ring_slot``, ``wz_ring_jobs`` and ``wz_seg_val``,
four from control lines and four from the rest, and run against the jobq or
dlq bench. M73 to M92 were drawn with seeds 89, 97, 101 and 103 from the
units changed for deadline scheduling (engine, ingress, output and job
queue), ten from control lines and ten from the rest, and each runs against
the bench of its unit. The benches kill sixteen of them. M75, M82 and M89
survive until the engine, ingress and jobq benches gain the cases described
in the *Mutants* note. M07 and M32 followed their lines into
``wz_ingress_police.sv``.

Each copy runs its bench until the first failed check, and under ``make``
it compiles Verilator's C++ through ccache where it is installed and takes
the model's vectors of the engine, pol_dec, pol_cons, pol_src and rm benches
from ``build/vector_cache`` (see Continuous integration).

The runner reports one outcome per row. A row passes when it is ``killed``,
``equivalent`` (survived and listed in ``equivalent.tsv`` with a proof) or
``waived`` (survived and listed in ``waivers.tsv``, at most two rows). A row
listed as equivalent that a test kills fails as ``killed but listed
equivalent``, because the test contradicts the proof. A row in both files
stops the runner.

- M35 widens the short-burst condition of ``wz_rm_wr`` so that a burst can
  stop short in the middle of a job. The rm bench now fails any burst that
  follows a short burst of the same job, which kills it.
- M42 changed only the reset value of ``g_whole_q`` in ``wz_dlq`` and was
  proved equivalent. Its line went when the LDPC validation sequencer moved
  to ``wz_seg_val``, and the row and its proof left the table.
- M51 and M55 change reset values in ``wz_pol_cons`` (``s2_valid_q`` and
  ``buf_q``) that are never read before the first request rewrites the state
  they reach. ``dv/mutants/eqy/run.py M51`` and ``M55`` run a miter of
  ``wz_pol_cons`` and the mutant with shared inputs and equal power-up values
  in the registers without reset. The mask RAM is cut out, so both read the
  same free data, and its writes are compared instead. A 2-induction with
  bitwuzla proves every output and every RAM write equal, helped by
  invariants that relate the state of the two copies, and a cover reaches a
  request while the mutant's state differs from the design's. On M50, which
  the bench kills, a bounded run of the miter without its invariants finds
  a RAM write that differs. ``make mutants`` runs both proofs.
- M20, M85 and M89 are waived with their written reasons, one more than the
  target of two (M89 is described in the *Mutants* note). M31 was waived as well
  until its line went with the discard state (design review row R4-7).

The outcome totals of the last ``make mutants`` are given in the results table
of the README (Measured results). The seconds per row of M45 to M60, from an
earlier run of those rows alone, are in the *Mutants* note.

Fixed-point loss
----------------

``python3 -m wz_model.fxp`` compares the bit-exact decoder of the model with
the floating-point decoder of py3gpp on AWGN. Both decode the same noisy
blocks with 8 iterations and no early termination.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Base graph
     - TBS
     - Zc
     - E per transmission
     - RV
     - Rate
   * - ``bg1_r13``
     - 1
     - 1,376
     - 64
     - 4,176
     - 0
     - 0.330
   * - ``bg2_r15``
     - 2
     - 1,000
     - 104
     - 5,080
     - 0
     - 0.197
   * - ``bg1_rv0_rv2``
     - 1
     - 1,376
     - 64
     - 2,088 + 2,088
     - 0, then 2
     - 0.330 combined

Each block is one code block with CRC16. The transmitter uses py3gpp
(``nrCRCEncode``, ``nrLDPCEncode`` and ``nrRateMatchLDPC``), maps the bits to
QPSK as in TS 38.211 and adds complex Gaussian noise at the given Es/N0. The
LLR of each bit is 2√2 y / N0 in floating point.

* The floating-point receiver adds the LLRs into the circular buffer at the
  positions that ``nrRateMatchLDPC`` gives for an index vector, sets filler
  positions to +1,000 and calls ``nrLDPCDecode`` once for each of its three
  algorithm options on the same blocks.
* The model receives each LLR multiplied by 8, rounded and clipped to ±127,
  so one LSB is 1/8 in LLR units. Rate recovery (``rm.recover``) saturates as
  in the design and adds RV2 onto the RV0 buffer. ``ldpc.decode`` runs with
  OFFSET 2 (0.25 in LLR units) and ET off.
* A block is in error when any of its K' bits (TBS and CRC) is wrong.

The three options of ``nrLDPCDecode`` in py3gpp 0.6.0 differ less than their
names suggest. We read the installed source to see what each computes:

* the default (``Layered belief propagation``) is layered min-sum without
  scaling or offset;
* ``Normalized min-sum`` is the same layered min-sum with both minima
  multiplied by ``ScalingFactor`` (0.75 by default);
* ``Offset min-sum`` accepts an ``Offset`` argument but never applies it, so it
  computes exactly the default.

The model is therefore judged against the best of the three per configuration,
which is the normalized decoder.

A pilot of 100 blocks per point at five points 0.5 dB apart estimates where
each decoder crosses 10 % BLER. The sweep then takes the two points of the
0.2 dB grid around each estimate and adds a point beyond the edge of any curve
that does not reach 10 %. The SNR at 10 % BLER is interpolated on log BLER
between the two points around it, and linearly in BLER next to a point
without errors. The loss is the model's SNR minus the reference's. The script
prints the crossing of every decoder and configuration, the loss against each
reference, the best reference and the margin to 0.3 dB. It exits nonzero when
a loss against the best reference is above 0.3 dB or a figure is missing.

py3gpp takes about 0.5 s per block at 8 iterations whatever the lifting size,
because it loops over circulants in Python. The script uses at most four
processes. Every finished chunk of blocks is appended to
``build/fxp/chunks.txt``, so ``--resume`` continues a run that was cut short
and ``--from-chunks`` reports from the chunks alone.

Result
~~~~~~

The loss of each configuration against the best reference, the normalized
decoder, is given in the results table of the README (Measured results). The
crossings at 10 % BLER below are from an earlier ``make fxp`` run at 2,000
blocks per point, whose commit was not recorded, and were not rerun on the
present tree. In that run the default and offset options decoded every block
identically and needed about 0.9 dB more SNR than the model.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Model Es/N0 (dB)
     - Default (dB)
     - Normalized (dB)
     - Offset (dB)
   * - ``bg1_r13``
     - -0.26
     - 0.65
     - -0.34
     - 0.65
   * - ``bg2_r15``
     - -2.75
     - -1.86
     - -2.77
     - -1.86
   * - ``bg1_rv0_rv2``
     - -0.27
     - 0.64
     - -0.36
     - 0.64

The points of every curve are listed in ``build/fxp/result.txt``, or in
``build/fxp/partial.txt`` when the report is made with ``--from-chunks``.

Continuous integration
----------------------

``.ci/run`` runs on a clean clone with an empty home folder. It installs the
Python packages and, where it can, ccache, and then runs ``make ci``, which is
``scripts/ci.sh``. Every step runs to its end and prints ``time NAME: N s``,
and the run fails when any step failed. The steps that need no result of
another step start in the background beside the unit benches, so that a
machine with two cores has no idle core while a bench simulates.

.. list-table::
   :header-rows: 1

   * - Step
     - Runs
     - Beside
   * - ``lint``
     - ``make lint``
     - nothing
   * - ``test-unit``
     - ``scripts/run_units.sh`` with ``WZ_COVERAGE=1``, half as many benches
       at a time as there are cores, the five longest first
     - ``elab``, ``test-model``, ``formal`` and ``top-build``
   * - ``elab``
     - ``make elab``
     - ``test-unit``
   * - ``test-model``
     - ``make test-model``
     - ``test-unit``
   * - ``formal``
     - ``make formal``, ``FORMAL_JOBS`` proofs at a time
     - ``test-unit``, then the steps after it
   * - ``top-build``
     - ``dv/tb/run_suite.sh --build`` with ``WZ_COVERAGE=1``, the two-engine
       and the one-engine build side by side
     - ``test-unit``
   * - ``test-top``
     - ``dv/tb/run_suite.sh`` with ``WZ_COVERAGE=1`` on those builds, ``JOBS``
       runs at a time
     - ``formal`` while it lasts
   * - ``coverage``
     - ``dv/cov/run.sh --reuse``
     - ``formal`` while it lasts
   * - ``mutants``
     - ``make mutants``, ``JOBS`` rows at a time, with the two equivalence
       proofs beside the runner
     - ``formal`` while it lasts

The mutant runner sets ``WZ_FIRST_FAILURE=1`` for the bench of each row. A
bench then ends at its first failed check (``first_failure_stop`` in
``dv/unit/bench_lib.sh``), because a row needs only one failure to be killed,
and the pol_dec bench builds list sizes 4 and 2 only after the list-8 runs
have passed. A row that passes still runs the whole bench. The harq bench
runs to its end, because its known failures come off the count after the
tally. A row whose first failure is a bench build is a ``build error``, one
whose first failure is a vector generator is a ``generator error``, and one
whose first failure is a simulation stopped by ``timeout`` is a ``timeout (not
a kill)``. All three fail the run.

The engine, pol_dec, pol_cons, pol_src and rm benches keep their model
vectors in ``build/vector_cache`` under a hash of the model and generator
sources, the generator's arguments and the Python, NumPy and py3gpp versions
(``cached_vectors`` in ``dv/unit/bench_lib.sh``). The unit step writes them
and the mutant copies read them. Verilator's C++ is compiled through ccache
in ``build/ccache``. Neither cache changes a check, because a changed source
or argument misses it.

The time of the last ``.ci/run``, with the time of each step and the earlier
runs it is compared with, is given in the results table of the README
(Measured results). Before the present order, formal ran beside the mutants
and every mutant row ran its whole bench. In an earlier two-core run of that
order on commit cff727b, not rerun on the present tree, the jobq, seg, pol_dec
and engine rows took two thirds of the mutant time.
