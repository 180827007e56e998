Downlink source and encoder
===========================

``wz_enc_src`` turns a transport block in system memory into systematic
columns, and ``wz_enc`` computes the parity of each block into one of two
codeword buffers that it shares with ``wz_rm``. The two units run one job at a
time in ring order and pass blocks over ``wz_dl_sys_t`` one column per cycle.

Source
------

The reader (``wz_enc_src_rd``) issues INCR bursts of up to 16 beats with ID
SYS_ID_ENC_SRC, split at 4 KB boundaries, into a 128-beat FIFO. A burst is
issued only when the FIFO has room for all of its beats, so ``r_ready`` is held
high and the shared R channel never waits on this unit. Bytes are bit-reversed
on entry, so payload bit *t* sits in bit *t* mod 128 of its beat.

Each block is cut from the beats as 128-bit block words on a grid that ends
the CRC message on a word boundary. The first word of a block therefore starts
with ``pad`` zero bits, where pad = -(K' - 24) mod 128 for C > 1 and -TBS mod
128 for C = 1. This is what ``wz_crc`` needs to produce parity bits, and it
lets one kernel (CRC24B, or the TB CRC when C = 1) take the block words as they
are formed. The word after the message carries the CRC, most significant bit
first, and nothing else. With C > 1 the TB CRC comes from a second kernel fed
from the beats on arrival on its own grid, and is placed in bits 104 to 127 of
the last message word of the last block. Block starts are byte aligned, so the
former needs only a byte shifter over two beats.

The column extractor (``wz_enc_src_col``) holds up to four block words and
takes Zc bits at a running bit offset, retiring whole words as the offset
passes them. Bits after the last block word read as zero, which gives the
filler bits. BG1 blocks are sent as 22 columns and BG2 blocks as 10.

Payload errors and aborts
~~~~~~~~~~~~~~~~~~~~~~~~~

* A word is marked failed when a beat that supplies any of its unmasked bits
  returned SLVERR or DECERR. A beat that holds the end of one block and the
  start of the next is checked for both.
* The last column of a block carries ``ok`` low when any of its words failed.
  It is followed by an end marker (DL_END_PAYLOAD) with the same block index.
* The reader issues no burst after an error response, so the failed block
  can lack its last beats. Once the reader has nothing outstanding
  (``dry_o``), the former takes a missing beat as failed and finishes the
  block without it.
* ``slots_i.abort`` is sampled before the first word of each block. When set,
  an end marker (DL_END_ABORT) is sent for that block index instead.
* It is also sampled in the cycle the reader is started. A job already aborted
  then starts the reader with no beats to read, so it issues no burst and only
  the end marker of block 0 is sent. The abort bit is a register in
  ``wz_dlq``, so this adds no path from the APB write to AR.
* In both cases no further burst is issued, outstanding beats are received and
  dropped, and the next job is taken once the reader is idle. End markers
  carry ``tag.last`` set.
* A failed beat among the dropped ones is not reported. A job aborted at
  block n whose reader already holds a failed beat of a later block therefore
  ends with DL_END_ABORT, not DL_END_PAYLOAD.

Encoder
-------

``wz_enc`` writes the systematic columns into a free buffer, captures the job
context from its own port and starts the parity sequencer (``wz_enc_par``).
A block whose last column has ``ok`` low is dropped and the buffer is reused.
After the parity, the block is offered on ``cw_o`` with its buffer index, and
the buffer belongs to ``wz_rm`` from that handshake until ``cw_free_valid_i``.
While ``wz_rm`` owns a buffer its read port serves ``cw_rd_*`` with two cycles
of latency (CW_RD_LAT).

The sequencer follows the model's encoder and reads the decoder's tables in
``wz_ldpc_rom_pkg`` through ``wz_ldpc_shift``, which also reduces V to V mod Zc.
It issues one edge per cycle:

1. rows 0 to 3 over the systematic columns, summed into one accumulator;
2. the sum rotated back by the shift of column K_b in those rows that occurs
   an odd number of times (the XOR of the three shifts), written as p0;
3. rows 0 to 2 in full, each giving the next core parity column;
4. the extension rows in order, up to the last column that rate matching reads.

Steps 1 to 3 depend on each other, so the pipeline drains between them (about
eight cycles each). Extension rows run back to back.

The last buffer position read is found from [k0, k0 + E_r) for the block's E
value, widened by F when the span reaches the filler and clamped to Ncb - 1
when it wraps. An extension row is computed when the first position of its
parity column is at or below that position. A start inside the filler range is
also widened by F, which can add one column but never drops one.

The rotator (``wz_enc_rot``) has two stages. The first shifts the word down by
s and up by Zc - s, the second picks per lane, and lanes at or above Zc come
out zero.

Verification
------------

``dv/unit/enc/run.sh`` lints both units (Verilator ``-Wall`` and slang
``-Werror`` on ``wz_enc_lint_top``), generates the cases with
``gen_cases.py`` and runs ``tb_enc``. The generator takes segmentation, CRCs,
code blocks and codewords from ``wz_model`` (``seg``, ``tx``, ``crc``,
``ldpc.encode``) and the columns that rate matching reads from
``rm.buffer_positions``. The bench has an AXI read slave with 20 to 100 cycles
of latency, random AR stalls and R gaps, and SLVERR on chosen beats, context
responders for both ports, and a rate-matching model that reads every needed
column back through ``cw_rd_*`` and frees the buffer.

.. list-table::
   :header-rows: 1

   * - Case
     - Covers
   * - bg2_z2_none, bg2_z2_none_rv3
     - BG2, Zc 2, CRC none, filler, RV0 and RV3
   * - bg2_crc16, bg2_crc16_all_rows
     - BG2, Zc 104, CRC16, few rows and every row
   * - bg1_crc24a_c1, bg1_crc16_c1
     - BG1 with C = 1, Zc 192 and 10
   * - bg2_c2
     - BG2 with C = 2, Zc 256
   * - bg1_c3_rv0, bg1_c3_all_rows
     - BG1 with C = 3, Zc 384, RV0 and RV3 with wrap
   * - bg1_c3_slverr
     - SLVERR on the beat that ends block 1 and starts block 2
   * - bg1_c3_abort, bg1_c3_abort_first
     - Abort raised during block 1, and before the job (no payload read)
   * - bg1_c8_slot
     - BG1 Zc 384, E 8,928, Qm 8, RV0, with the buffer held 558 cycles per
       block
   * - bg2_c6_abort_readahead
     - BG2 with C = 6, abort taken at block 3 after SLVERR has returned on a
       beat of block 4, with the buffer held 600 cycles per block so the
       reader is ahead
   * - bg1_c8_err_late
     - SLVERR on the second beat of block 5 of the slot job. The buffer wait
       holds the reader back, so at seed 1 the error returns before the end
       of block 5 is requested.

The bench checks every column read against the model, the tag, last flag and
order of each hand-off, the cause of each end marker, one block sent with
``ok`` low when the job ends on a payload error and none otherwise, the AR
attributes, page crossing and address range, and that the source is idle with
nothing more offered after each job. A job without errors or aborts must read
every payload beat once, a job aborted before it starts must issue no AR, and
no AR may be presented more than four cycles after a failed beat.
In the read-ahead case the failed beat must have returned before the abort is
raised, or the case fails.

Measured at Zc 384 (bg1_c8_slot):

.. list-table::
   :header-rows: 1

   * - Figure
     - Cycles
   * - First to last systematic column of a block, FIFO already filled
     - 82
   * - First to last systematic column of the first block
     - 105
   * - Last column to hand-off, no buffer wait (RV0, core rows only)
     - 171
   * - Interval between hand-offs with the buffer held 558 cycles
     - 559 to 561
