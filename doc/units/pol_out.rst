wz_pol_out
==========

wz_pol_out turns the decided bits of each UCI segment into the job's payload
in memory. It drops the CRC bits and segment 0's filler bit, joins the two
segments, packs the bits MSB first into bytes in the uplink hard-bit order,
writes them on its own view of ``m_axi_sys`` with ID SYS_ID_POL_OUT and, after
the job's last write response, hands the job's end to wz_ucq as a
``wz_uci_done_t``. A DTX segment is written as zeros, and a segment that ends
the job early (LLR read error, abort) writes nothing. The unit is not yet
wired into wz_top.

The payload rules are those of the interface specification, section "UCI
payload".

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``dout_i`` / ``dout_valid_i`` / ``dout_ready_o``
     - in / in / out
     - ``wz_pol_dout_t`` words from wz_pol_dec
   * - ``axi_req_o`` / ``axi_rsp_i``
     - out / in
     - Own view of ``m_axi_sys``, AW, W and B only, ID SYS_ID_POL_OUT
   * - ``done_o`` / ``done_valid_o`` / ``done_ready_i``
     - out / out / in
     - ``wz_uci_done_t`` of each job to wz_ucq, in ring order
