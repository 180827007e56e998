wz_pol_out
==========

wz_pol_out turns the decided bits of each UCI segment into the job's payload
in memory. It drops the CRC bits and segment 0's filler bit, joins the two
segments, packs the bits MSB first into bytes in the uplink hard-bit order,
writes them on its own view of ``m_axi_sys`` with ID SYS_ID_POL_OUT and, after
the job's last write response, hands the job's end to wz_ucq as a
``wz_uci_done_t``. A DTX segment is written as zeros, and a segment that ends
the job early (LLR read error, abort) writes nothing. The payload rules are
those of the interface specification, section "UCI payload". The unit has a
bench of its own and sits in wz_top inside wz_uci.

The unit has four files:

* ``wz_pol_out`` takes the decoder's words, cuts each into a chunk of payload
  bits and builds the job's done record.
* ``wz_pol_out_pack`` packs chunks into beats and groups beats into bursts.
* ``wz_pol_out_wr`` issues AW and W and tracks the write responses.
* ``wz_pol_out_pkg`` holds the chunk and burst types.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``dout_i`` / ``dout_valid_i`` / ``dout_ready_o``
     - in / in / out
     - ``wz_pol_dout_t`` words from wz_pol_dec, into a two-entry buffer, so
       ready comes from a register
   * - ``axi_req_o`` / ``axi_rsp_i``
     - out / in
     - Own view of ``m_axi_sys``, AW, W and B only, ID SYS_ID_POL_OUT, BREADY
       high out of reset
   * - ``done_o`` / ``done_valid_o`` / ``done_ready_i``
     - out / out / in
     - ``wz_uci_done_t`` of each job to wz_ucq, in ring order

The request and response structs are type parameters.

Chunks
------

Each word at the head of the input buffer gives one chunk of at most 32
payload bits. A segment carries A bits when it is the job's only one, and
floor(A/2) (segment 0) or ceil(A/2) (segment 1) bits otherwise. A per-block
counter holds the payload bits still to take, so the CRC bits at the end of
the block fall away, and the first word of segment 0 skips its filler bit
when the block says so. Bits above a word's count are ignored.

* A DTX marker is held at the head while zero chunks of up to 32 bits cover
  its segment.
* A read-error or abort marker gives an empty chunk and ends the job, whether
  or not it carries ``tag.last``. Any later block of the same job (same slot
  and ring index) is dropped, so a source that still passes on segment 1 as a
  marker is served too.
* The chunk that ends a job also pushes the job's record into a four-entry
  done queue. The record takes the DTX and CRC flags, the metric of a decoded
  segment, the magnitude sum of a segment whose LLRs were read, the early-end
  flags and the count of payload bits.

Beats and bursts
----------------

The packer keeps a 128-bit beat in stream order (payload bit t at bit
t mod 128) and ORs each chunk in at the fill level, so one chunk completes at
most one beat. At a job's end it pushes the partial beat (one cycle) and
closes the job's last burst (one more cycle). The unused bits of the last
byte are zero because bits above the fill level always are.

Bursts are 64-byte groups of at most four beats and so never cross a 4 KB
boundary. A burst stays open until the next beat starts a new group or the job
ends, so that the job's last burst is known when it is closed. Its record
(address, beats, strobes of the last beat, job end) enters a two-entry queue
only when all its beats are in the eight-entry beat buffer, which must hold an
open burst and one more beat. The write engine then issues AW from a register,
and W runs from the beat buffer without waiting, with every byte mirrored into
the MSB-first order. AW may run two bursts ahead of W. The burst queue, beat
counter and mirror are the common ``wz_w_issue``, shared with the uplink and
downlink write stages.

Write responses arrive in issue order because every burst uses one ID. The
engine ORs the error bits over a job's bursts and pushes the job's error
into a queue with the response of its last burst. A done record is offered
once its job's error entry is there, or at once for a job that wrote no bits.
A write error therefore changes no write: the remaining bursts are issued and
the record follows the last response with ``out_err`` set.

Assertions
----------

Each module ends with concurrent assertions:

* AW, W, the done record and the input words hold while not taken, nothing is
  valid in reset, and every write response has an outstanding burst and the
  unit's ID,
* a burst has one to four beats, is 16-byte aligned and stays within 4 KB,
  and its beats are buffered before its address is issued,
* the beats in the buffer equal the beats named by burst records not yet sent
  plus the open burst, and the stream bits above the fill level are zero,
* a marker carries no bits and a decoded word does, the last word's result
  agrees with its block, A lies in 12 to 1706 and the filler flag equals two
  segments with odd A,
* a job never takes more than A bits, a job that ends normally takes exactly
  A, and a decoded block is never shorter than its payload.

Synthesis
---------

``make synth`` (Yosys and OpenSTA, ASAP7 RVT slow corner, 2,604 ps, before
placement, RAM wrappers as black boxes) gives 13,613 cells
(1,879 square micrometres) and 778 port bits. The worst setup slack is
+1,237.4 ps, from the read pointer of the done queue to the done record
output. No input reaches an output in the same cycle. The flow's synthesis
for layout gives 13,552 cells, within the 40,000-cell layout budget, so
the unit is laid out whole.

Verification
------------

``dv/unit/pol_out/run.sh`` lints the unit with Verilator ``-Wall`` and slang
``-Werror``, then runs the bench at four settings: full speed (seed 1), random
stalls (seeds 2 and 3, 30 % input gaps, 70 % memory and done readiness, write
responses after 1 to 20 cycles) and slow memory (seed 4, 60 % gaps, 30 %
memory readiness, responses after 1 to 120 cycles).

``gen_cases.py`` draws 400 jobs per seed. A is drawn from 12 to 19, 20 to 359
and 360 to 1706, with two segments from 1013 and at random from 360, and half
of the even two-segment sizes made odd. Each segment is decoded (with a CRC
pass or failure), DTX, an LLR read error or an abort. A job ended by segment
0 sometimes carries a second marker for segment 1. Decoded words carry noise
above their count, and the fields the unit must ignore (code, buffer index,
the result of words other than the last) carry noise too. Payload addresses
sit at random in their own 8 KB region, 30 % of them just below a 4 KB
boundary, and 15 % of the jobs that write get one or two SLVERR or DECERR
responses.

The script computes the expected bytes, bit count and done record from the
payload it drew, with its own packing of bit t into byte t // 8, bit
7 - t % 8. The bench checks every done record in order, that every beat of
the job had its write response before the record was offered, and, after the
run, every byte from 16 before the payload to 32 past ceil(A/8): written
exactly once with the expected value inside ceil(W/8), and never outside.
The memory model keeps the data of bursts that answered with an error, so
writes issued after an error are checked too.
