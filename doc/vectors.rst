Vector files
============

The reference model (``dv/model``) writes text files that the SystemVerilog
testbenches read with ``$fscanf``. Every file is plain ASCII, one record per
line, fields separated by single spaces. Numbers are hexadecimal without a
prefix unless a field says decimal. Wide vectors are printed most significant
digit first, so lane 0 (or byte 0) is at the right-hand end of the string.
Lines starting with ``#`` are comments and are skipped by readers.

Engine vectors
--------------

Written by ``python3 -m wz_model.gen_engine --seed S --count N --out DIR``.
Each case is one code block handed to an engine, as the soft buffer holds it.

``DIR/engine_cases.txt``, one line per case, decimal fields:

``case bg2 zc ils kp k f c cb_crc_sel max_iter et_mode offset``

where ``cb_crc_sel`` uses the ``crc_sel_e`` encoding of ``wz_pkg`` (0 CRC24A,
1 CRC24B, 2 CRC16) or 3 when the job has CRC type none.

``DIR/engine_sb.txt``, for each case in order: one line ``has_data`` with the
66-bit column mask (bit j for circular-buffer column j), then 66 lines, one per
circular-buffer column j = 0 to 65, each 768 hex digits: the 384 lanes of 8-bit
soft values, lane 0 in the least significant byte. Lanes at or above Zc and
positions at or above Ncb are 0. Invalid bank words are already 0.

``DIR/engine_exp.txt``, for each case in order: one line
``iterations syn_ok crc_ok no_data`` (decimal), then 22 lines of 96 hex digits,
the hard bits of systematic columns 0 to 21 in natural lane order, lane 0 in bit
0. Lanes at or above Zc and columns at or above K/Zc are 0.

Rate-recovery vectors
---------------------

Written by ``python3 -m wz_model.gen_rr --seed S --count N --out DIR``. Each
case is one code block.

``DIR/rr_cases.txt``, one line per case, decimal fields:

``case bg2 zc kp k f ncb k0 qm e prior_present``

``DIR/rr_llr.txt``, for each case: E lines, each one descrambled 8-bit LLR in
stream order as two hex digits.

``DIR/rr_prior.txt`` and ``DIR/rr_exp.txt``, for each case: 66 lines per case
in the engine_sb column format. The prior is all zero when ``prior_present`` is
0. ``rr_exp.txt`` is followed, per case, by one line with the 66-bit touched
column mask.

Top-level vectors
-----------------

Written by ``python3 -m wz_model.gen_top --test NAME --seed S --out DIR``. A
directory holds one test run of one or more jobs.

``DIR/config.txt``, lines ``key value`` (decimal unless noted):

.. list-table::
   :header-rows: 1

   * - Key
     - Meaning
   * - ``desc_base``, ``cmpl_base``
     - Ring bases (hex)
   * - ``ring_log2``
     - Ring size
   * - ``dtx_thresh``, ``timeout``
     - Register values
   * - ``jobs``
     - Number of descriptors written to the ring
   * - ``max_cycles``
     - Watchdog bound for the whole run
   * - ``sys_lat_min``, ``sys_lat_max``, ``harq_lat_min``, ``harq_lat_max``
     - Memory latency range in cycles for each AXI port
   * - ``gap_pct``
     - Percentage of stream cycles with TVALID low
   * - ``engine_balance``
     - Optional. 1 adds the engine balance check of the ``engine_balance`` test
   * - ``meet``
     - Optional, ``meet FIRST SECOND OFFSET`` (signed OFFSET), one line per
       pair in ring order. The write response of job FIRST's completion and
       the last read beat of job SECOND's descriptor are held until both are
       due, then the response is given OFFSET cycles after that beat. A pair
       that is never due together fails the run.

``DIR/mem_init.txt``, lines ``addr bytes``: the memory model is preloaded with
``bytes`` (hex, first byte leftmost) starting at ``addr``. Descriptors and HARQ
prior images are given this way. Memory not preloaded reads as zero.

``DIR/stream.txt``, one beat per line: ``tuser tlast tdata`` with TDATA as 32
hex digits, lane 0 in the least significant byte.

``DIR/expect.txt``, lines ``addr bytes``: after the run the memory must hold
exactly these bytes at these addresses (hard bits, reports, completion
records, HARQ headers and lines).

``DIR/harq_allowed.txt``, lines ``base end`` (hex, end exclusive): every HARQ
write must fall inside one of these ranges.

``DIR/faults.txt`` (optional), lines ``kind args``: ``slverr_sys ADDR`` or
``slverr_harq ADDR`` makes the memory model answer the burst containing
``ADDR`` with SLVERR the first time it is accessed.

``DIR/expect_mask.txt`` (optional), lines ``addr bytes`` in the ``expect.txt``
format: for each listed byte only the bits set in the mask are compared. The
model masks ITERATIONS (bits [5:0] of report byte 0 and of completion byte 6)
of a block that an abort stopped in an engine, because the number of
iterations it completed depends on timing.

``DIR/aborts.txt`` (optional) holds ABORT register writes, one per line, issued
in file order while the job set runs:

.. list-table::
   :header-rows: 1

   * - Line
     - Meaning
   * - ``hold N``
     - The stream source stops before beat N (0-based, over the whole of
       ``stream.txt``) and resumes after the last abort has been written
   * - ``abort TAG beats N STATUS``
     - Written once N beats have been taken and, when TAG belongs to a job of
       the run, that job's descriptor has been fetched
   * - ``abort TAG harq_reads N STATUS``
     - Written once N HARQ read bursts inside the HARQ images of TAG's job have
       been requested
   * - ``abort TAG harq_writes N STATUS``
     - Written once N HARQ write bursts inside those images have been answered

TAG and STATUS are hexadecimal. Every abort also waits for a held stream to
reach its hold position. STATUS is the ABORT_STATUS value expected right after
the write (1 when the job is found, 2 when the request is ignored). The model
computes its expectation from the same positions, so the outcome does not
depend on when exactly the write lands within its window.
