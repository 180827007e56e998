System port arbiter
===================

wz_sys_arb shares ``m_axi_sys`` among the eight requesters of the system port.
The requester index equals its AXI ID (0 wz_jobq, 1 wz_out, 2 wz_dlq,
3 wz_enc_src, 4 wz_rm, 5 wz_ucq, 6 wz_pol_src, 7 wz_pol_out), and the arbiter
drives the ID of every address from the index, so read data and write
responses can be routed back by ID alone. Nothing in the arbiter depends on
which unit sits at an index. The round robin, the grant-order FIFO, the
per-requester counts of the assertions and the response routing are all sized
by ``REQUESTERS``, and with eight requesters the index fills the low three bits
of the 4-bit ID, so IDs 8 to 15 name no requester.
The same folder of the testbench also covers wz_seg_arb, the arbiter in front
of the segmentation engine (see the last section).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``req_i[k]`` / ``rsp_o[k]``
     - in / out
     - Requester k, full AXI request and response structs
   * - ``m_req_o`` / ``m_rsp_i``
     - out / in
     - The system port

Type parameters give the request and response structs and the AR/AW, W, R and
B channel structs. ``REQUESTERS`` (8), ``ID_W`` (4) and ``W_ORDER_DEPTH`` (8)
are parameters.

Channels
--------

* AR and AW are each granted round robin, one burst per grant, starting after
  the requester granted last. The grant is combinational from the valid
  signals, so a waiting requester can lose the grant to a higher-priority one
  that raises its valid later. This is legal, because the requester keeps its
  request.
* An AW is taken only when the grant-order FIFO (``W_ORDER_DEPTH`` entries) has
  room, and the index of the requester is pushed into it. W is taken only from
  the requester at the head of that FIFO, and the head is popped with WLAST, so
  W reaches the master in AW order. A requester that offers W before its AW is
  granted simply waits.
* The grant-order FIFO is written when an AW is granted, before the master
  has accepted it, so W is also held at the port. The arbiter counts AW
  handshakes minus WLAST handshakes at the port in a signed register and holds
  WVALID low while the count is negative. The W of a burst can therefore pass
  its own AW, but once its WLAST has gone out ahead of that AW, the next burst
  waits until the AW is taken. With AWREADY high a write pays no extra cycle.
* R and B are routed by their ID. A response with an ID of no requester is
  dropped, so the port cannot hang, and an assertion flags it.

Every master channel passes a two-entry ``wz_fifo``. AR, AW and W leave the
arbiter from flops, and RREADY and BREADY are driven from the fill level of
the R and B slices. WVALID is the slice output gated by the sign bit of the
registered count. No ``m_rsp_i`` bit therefore reaches ``m_req_o`` through
logic alone. The slices forward one beat per cycle, so R and W run at full
rate, and each adds one cycle of latency.

Assertions
----------

The arbiter keeps a shadow of the grant order and, per requester, a count of
the transfers it holds in each slice (AR, AW, W beats, R beats, B). The
assertions check that:

* every W beat at the master comes from the requester at the head of the
  shadow,
* WVALID at the master is high only while the W bursts finished there are at
  most the AW handshakes there, so a W beat never precedes the AW of an
  earlier burst. Both are counted in 64 bits apart from the RTL, and the
  signed count of the hold must equal their difference.
* no requester has more than two transfers in any slice, and the counts of a
  channel add up to the fill level of its slice, so nothing is lost or
  duplicated,
* R and B reach only the requester whose ID they carry,
* AR, AW and W at the master, and R and B at every requester, hold valid and
  payload while not ready,
* every requester uses its own ID.

Formal proof
------------

``dv/formal/sys_arb`` proves the same properties with SymbiYosys on a harness
with three requesters (``sys_arb.sby``) and with the eight of wz_top
(``sys_arb_full.sby``), a grant-order FIFO of two, IDs one bit wider than the
requester index needs (2 bits for three, 4 bits for eight) and 2-bit payloads, and
W beats that carry the index of their requester. Requesters and slave are
registers that change only after a handshake, so every channel is stable by
construction, and any burst length and any ID in the responses are allowed.
Each property is a clocked ``assert property`` of one expression under
``FORMAL``, with the same checks as concurrent assertions for simulation:

* W at the master in the grant order of the shadow, and the shadow never
  fuller than the arbiter can hold,
* WVALID at the master only while every earlier AW has been taken there,
  from a count of AW handshakes minus WLAST handshakes that stays between -1
  and the fill of the shadow,
* for each requester, at most two transfers held per channel, none held while
  the slice is empty (or, for W, while W is held for an AW), on AR, AW, W, R
  and B,
* R and B at requester k carry ID k,
* stability of AR, AW and W at the master and of R and B at the requesters.

Both proofs use ``abc pdr`` and are unbounded. The three-requester proof
passes in about 15 seconds and the eight-requester proof in about 22 seconds.
Mutants that take W from the AW winner instead of the head of the order, or
that drop one B response, fail it within five steps. The arbiter without the
W hold at the port fails the three-requester proof at step 8, on W ahead of an
earlier AW.

Verification
------------

``dv/unit/sys_arb/run.sh`` builds into ``build/sys_arb`` and prints
``N passed, M failed``. It runs:

* lint of wz_sys_arb and wz_seg_arb alone (Verilator ``-Wall`` and slang),
* a port path check that synthesizes the arbiter with Yosys to generic gates
  and fails when any path from ``m_rsp_i`` to ``m_req_o`` has no flop (a
  mutant with RREADY driven from AWREADY fails it),
* the formal harness with three and with eight requesters, each in a
  200,000-cycle random simulation with its properties as concurrent assertions,
* the wz_seg_arb bench,
* the arbiter bench in four runs.

In the arbiter bench eight requesters, the three UCI ones among them, issue
reads and writes of 1 to 16 beats
with unique addresses, and every beat carries its address and index. The
slave returns reads and write responses after random delays, in order per ID
and interleaved at random across IDs. A write response is due once both the
AW and the last W beat of its burst have arrived. The bench checks at the
master that the W bursts match the AWs in order, where W beats that arrive
before their AW are kept and checked when it comes. A monitor fails the run
when WVALID is high for burst n before the AWs of bursts 0 to n-1 have all
been taken. At each requester the bench checks that its
read beats arrive once, in order and with its own ID, that its write responses
arrive in order after its data, and that the totals match. It also checks the
round-robin bound: a request held on AR or AW sees at most one grant of each
other requester (seven) before its own.

.. list-table::
   :header-rows: 1

   * - Run
     - Stimulus
     - Result
   * - ``random``
     - 300 bursts each way per requester, 30 % request gaps, 70 % ready,
       responses after 0 to 30 cycles
     - passed
   * - ``slow_slave``
     - 20 % ready, 10 % gaps, responses after 0 to 200 cycles
     - passed
   * - ``busy_requesters``
     - 95 % ready, 60 % gaps, bursts of 1 to 4 beats
     - passed
   * - ``full_rate``
     - 400 bursts each way per requester, no back-pressure
     - passed, 1.000 W and 1.000 R beats per cycle at the master
   * - ``slow_aw``
     - AWREADY in 15 % of cycles, every other ready high, 10 % gaps, bursts
       of 1 to 9 beats, responses after 0 to 10 cycles
     - passed, 1,027 of 2,400 W bursts began ahead of their AW

The ``slow_aw`` run fails unless some W burst began ahead of its AW, so the
lead that keeps the write throughput is exercised. The arbiter without the hold
at the port fails this run at cycle 21 with W of burst 4 offered while only
three AWs were taken.

Segmentation arbiter
--------------------

wz_seg_arb shares wz_seg between wz_jobq (requester 0) and wz_dlq
(requester 1). In the idle state it picks a requester, the other one first
when both ask, and then holds that grant until the request is taken and the
response has been returned, so one request is in flight and the request seen
by wz_seg never changes while it waits. The response goes to the granted
requester regardless of the slot field, because the uplink and downlink slot
numbers overlap. Assertions check the handshakes of both sides, that only one
requester is served, and that the grant does not move before the request is
taken.

Its bench answers each request after 0 to 12 cycles and checks that every
response returns to the requester that asked, in order. In its second half
both requesters ask all the time, and the bench requires the owner to change
at every contended grant (1,988 of them in seed 1, all alternating). A
fixed-priority mutant fails the bench.
