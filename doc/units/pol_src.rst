wz_pol_src
==========

wz_pol_src reads the LLRs of each UCI segment from system memory and recovers
the natural-order channel values that wz_pol_dec decodes. For each segment it
takes a free channel buffer, asks wz_pol_cons for the buffer's masks, reads
the segment's beats, sums the magnitudes for the DTX test and accumulates the
LLRs into the buffer through the inverse triangle, the bit de-selection and
the sub-block de-interleaver. It then hands the segment to wz_pol_dec as a
``wz_pol_blk_t``. The unit is not yet written and not yet wired into wz_top.

The rules it implements are those of the interface specification, sections
"Rate recovery" and "UCI system port":

* reads are INCR bursts of 16-byte beats in address order within 4 KB, one
  segment at a time, and an AR is issued only for beats the unit has room
  for, so RREADY stays high,
* -128 is taken as -127, each position sums its values at 16 bits with no
  saturation and has a written bit cleared when the buffer is taken, and the
  decoder's read port saturates once to -127 to 127 and gives unwritten
  positions 0, or +127 for shortening,
* the triangle walk takes at least one LLR per cycle with no lost cycle at a
  column turn or a skipped position,
* a segment whose beats did not all return OKAY, or that starts after its
  job's abort flag is set, is passed on as a marker with ``llr_err`` or
  ``aborted`` and ``tag.last`` set, and no later segment of the job is read,
* a DTX segment is passed on as a marker with ``dtx`` set and its magnitude
  sum.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``job_i`` / ``job_valid_i`` / ``job_ready_o``
     - in / in / out
     - ``wz_uci_job_t`` from wz_ucq, in ring order
   * - ``slots_i`` / ``dtx_thresh_i``
     - in
     - Per-slot abort flags and UCI_DTX_THRESH from wz_ucq
   * - ``axi_req_o`` / ``axi_rsp_i``
     - out / in
     - Own view of ``m_axi_sys``, AR and R only, ID SYS_ID_POL_SRC
   * - ``cons_req_o`` / ``cons_valid_o`` / ``cons_ready_i``
     - out / out / in
     - ``wz_pol_cons_req_t`` to wz_pol_cons
   * - ``blk_o`` / ``blk_valid_o`` / ``blk_ready_i``
     - out / out / in
     - ``wz_pol_blk_t`` to wz_pol_dec, decoded segments and markers in order
   * - ``chrd_i`` / ``chword_o``
     - in / out
     - Channel buffer read from wz_pol_dec, ``wz_pol_chrd_t`` to
       ``wz_pol_chword_t`` in POL_CHBUF_RD_LAT cycles
   * - ``buf_free_i``
     - in
     - wz_pol_dec releases a channel buffer
