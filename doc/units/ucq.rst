wz_ucq
======

wz_ucq is the software side of the UCI path. It fetches UCI descriptors from
their ring, validates them, derives each job's code parameters, keeps the
four-slot UCI job table, hands accepted jobs to wz_pol_src in ring order and
writes one completion record per job, also in ring order, after wz_pol_out
reports the job's last payload write response. The UCI register page, its
ring indices, counters, abort compare and interrupt causes live here too.

The ring fetch and register structure is meant to be the module the uplink
and downlink queues share, not a third copy. The unit is not yet written and
not yet wired into wz_top. When it is, wz_apb_page gains the third page on
PADDR[11:10] equal to 3 and wz_sys_arb a requester with ID SYS_ID_UCQ.

Registers, descriptor, validation, code parameters and the record follow the
interface specification, section "UCI decoder", and ``include/wz_regs.h``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``apb_req_i`` / ``apb_rsp_o``
     - in / out
     - UCI page, PSEL already decoded by wz_apb_page
   * - ``axi_req_o`` / ``axi_rsp_i``
     - out / in
     - Own view of ``m_axi_sys``, AR and R for descriptors, AW, W and B for
       completions, ID SYS_ID_UCQ
   * - ``job_o`` / ``job_valid_o`` / ``job_ready_i``
     - out / out / in
     - ``wz_uci_job_t`` of each accepted job to wz_pol_src, in ring order
   * - ``slots_o``
     - out
     - ``wz_uci_slot_state_t``, busy, abort and closing per slot
   * - ``dtx_thresh_o``
     - out
     - UCI_DTX_THRESH, 7 bits
   * - ``done_i`` / ``done_valid_i`` / ``done_ready_o``
     - in / in / out
     - ``wz_uci_done_t`` of each accepted job from wz_pol_out, in ring order
   * - ``irq_o``
     - out
     - UCI interrupt, registered, ORed with the others in the top

Operation
---------

* The code parameters (C, A', K, L, n_PC, n_PC^wm, E_r, N, mode, T) are
  computed once per job with cross-multiplied comparisons, without a divide,
  and travel in ``wz_pol_code_t``.
* The validation rules run in the order of the specification, and the first
  failing one gives the status. A rejected job goes straight to the
  completion queue.
* The final status of an accepted job comes from the done record and the
  slot's abort flag, in the precedence ABORTED, UCI_LLR_ERR, OUTPUT_ERR,
  UCI_DTX, UCI_CRC_FAIL, OK.
* A completion write error halts the UCI rings only. The record is kept and
  written again on UCI_RESTART.
