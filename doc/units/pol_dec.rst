wz_pol_dec
==========

wz_pol_dec is the CRC-aided successive-cancellation list decoder of the UCI
path, list size 8. It decodes one segment at a time from a channel buffer of
wz_pol_src, with the bit kinds of that buffer from wz_pol_cons, and sends the
chosen path's K information bits to wz_pol_out. The arithmetic is the
interface specification's, section "Polar decoding", bit for bit: 8-bit LLRs
saturated to -127 to 127 at every stage, min-sum f and saturating g, zero as
bit 0, 12-bit saturating path metrics normalized by the rank-0 survivor after
each selection, survivors placed in rank order with ties to the smaller
candidate index, a five-bit parity-check register and a CRC register per path,
and the CRC6 and CRC11 rules for the output path. The unit is not yet written
and not yet wired into wz_top.

The plan keeps per-path LLR memory with lazy copy through path pointers per
stage, so a selection moves pointers and not LLRs. A segment costs about 2N
cycles of f and g work and about four cycles per information bit for the
leaf, the metric and the selection of 8 of 16 candidates.

Markers (DTX, LLR read error, abort) are not decoded. Each is passed on as one
``wz_pol_dout_t`` word with count 0 and ``last`` set, so every segment that
wz_pol_src hands on reaches wz_pol_out in order.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``blk_i`` / ``blk_valid_i`` / ``blk_ready_o``
     - in / in / out
     - ``wz_pol_blk_t`` from wz_pol_src
   * - ``chrd_o`` / ``chword_i``
     - out / in
     - Channel buffer reads, 16 saturated LLRs per word
   * - ``mask_rd_o`` / ``mask_i``
     - out / in
     - Bit kinds, 32 per word
   * - ``buf_free_o``
     - out
     - The channel buffer of the segment is no longer needed
   * - ``dout_o`` / ``dout_valid_o`` / ``dout_ready_i``
     - out / out / in
     - ``wz_pol_dout_t`` words to wz_pol_out, c_(32w) in bit 0, with the
       segment's ``wz_pol_res_t`` on the last word
