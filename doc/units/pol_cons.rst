wz_pol_cons
===========

wz_pol_cons builds the code of each segment. For a channel buffer and its
``wz_pol_code_t`` it marks every bit index u_i below N as frozen, information
or parity-check (``pol_bit_e``), as TS 38.212 section 5.3.1.2 and the
interface specification, section "Code construction", define them: the
K + n_PC most reliable indices below N that puncturing or shortening leaves
free are information or parity-check indices, and the rest are frozen.

The reliability sequence of TS 38.212 table 5.3.1.2-1 and the sub-block
interleaver pattern of table 5.4.1.1-1 are constant tables, typed or made by
a committed generator, with their source stated.

Each channel buffer has its own mask set of N two-bit kinds, kept apart from
the LLR memory so that construction for one buffer never contends with rate
recovery or decoding of the other. The unit is not yet written and not yet
wired into wz_top.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``req_i`` / ``req_valid_i`` / ``req_ready_o``
     - in / in / out
     - ``wz_pol_cons_req_t`` from wz_pol_src, buffer index and code
   * - ``done_o``
     - out
     - Pulse with the buffer index when its mask set is complete
   * - ``mask_rd_i`` / ``mask_o``
     - in / out
     - ``wz_pol_mask_rd_t`` from wz_pol_dec and the ``wz_pol_mask_word_t`` of
       32 kinds in natural order, POL_MASK_RD_LAT cycles later
