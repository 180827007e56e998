CRC and bit packer
==================

Two small kernels in ``rtl/crc`` are shared by the engines and by wz_out.
``wz_crc`` computes the CRC remainder of a message presented as fixed-width
words, and ``wz_bitpack`` turns chunks of any size into those words. An engine
feeds the systematic columns of a block (Zc bits each) through the packer into
the CRC. wz_out packs block payloads into 128-bit beats for the transport block
and checks the TB CRC on the same beats.

wz_crc
------

The remainder is kept right-aligned in 24 bits, with CRC16 in bits [15:0]. The
generators are those of TS 38.212 clause 5.1 (CRC24A, CRC24B and CRC16), the
initial value is zero and there is no final XOR. A word updates the state as

   s' = s x^W + w(x) x^L  (mod g)

where ``data_i[0]`` is the highest-order bit of w(x). Both terms are linear, so
each is a constant XOR matrix. The matrices are built at elaboration by
constant functions from the generator polynomials, and only the XOR network
remains after synthesis.

We split the update over two registers to keep each stage near one adder's
depth at 384 MHz:

* Stage 1 reduces the 128 data bits to a 24-bit partial term (a 7-level XOR
  tree per bit) and registers it with ``clear_i`` and ``sel_i``. Each of the
  three generators has its own trees, written as reduction XORs over constant
  column masks, and ``sel_i`` only picks among the three results. With the
  select inside the XOR network, ``make synth`` found the engine's stage 1
  850 ps short at the slow corner.
* Stage 2 multiplies the state by x^W (24 inputs per bit, again one tree per
  generator) and adds the partial term. When the word was marked ``clear_i`` the old state is dropped.

``rem_o`` and ``rem_zero_o`` therefore reflect every word presented up to
``CRC_LAT`` (2) cycles earlier and hold while no word arrives. ``sel_i`` is
taken per word, but it must not change within a message.

Zeros after the last message bit change ``rem_o`` but never ``rem_zero_o``,
because x is coprime to every generator. The packer pads the last word with
zeros, so a check of a received message with its CRC appended needs only the
zero flag. A caller that wants the parity bits of a message must align the
message to end on a word boundary, or append the padding to its own model.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``sel_i``
     - in
     - ``crc_sel_e``: CRC_SEL_24A, CRC_SEL_24B or CRC_SEL_16
   * - ``clear_i``
     - in
     - This word starts a new message, qualified by ``valid_i``
   * - ``valid_i``, ``data_i[DATA_W-1:0]``
     - in
     - One word, bit 0 first in time
   * - ``rem_o[23:0]``
     - out
     - Remainder of all words of the message so far
   * - ``rem_zero_o``
     - out
     - ``rem_o`` is zero

wz_bitpack
----------

The packer is a funnel. A buffer of 2 OUT_W + IN_W - 1 bits holds the bits not
yet sent, low-aligned, with every bit above the fill level at zero. A chunk is
accepted while at most 2 OUT_W - 1 bits wait. It is masked to ``in_count_i``
and placed at the fill level left after this cycle's output, so a chunk can
land in the cycle in which the last full word of the previous one leaves. A
word is offered once OUT_W bits are present. With IN_W = 384 and OUT_W = 128,
full chunks give one output word every cycle.

``in_last_i`` marks the last chunk of a message. The packer then stops taking
input until the message has drained, and the final word carries ``out_last_o``
and a count below OUT_W when the message is not a multiple of the word. Bits of
a word beyond ``out_count_o`` are zero. ``in_ready_o`` and ``out_valid_o`` are
low in reset, and ``in_ready_o`` does not depend on ``out_ready_i``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``in_valid_i`` / ``in_ready_o``
     - in / out
     - Chunk handshake
   * - ``in_data_i[IN_W-1:0]``
     - in
     - Chunk, bit 0 first, bits above the count are ignored
   * - ``in_count_i``
     - in
     - Valid bits, 1 to IN_W
   * - ``in_last_i``
     - in
     - Flush the partial word after this chunk
   * - ``out_valid_o`` / ``out_ready_i``
     - out / in
     - Word handshake
   * - ``out_data_o[OUT_W-1:0]``
     - out
     - Word, bit 0 first
   * - ``out_count_o``, ``out_last_o``
     - out
     - Valid bits in the word, last word of the message

Verification
------------

``dv/unit/crc/run.sh`` lints both modules and runs ``tb_crc`` with the packer
at IN_W = 384 and IN_W = 48 (OUT_W = 128). ``gen_cases.py`` draws messages of
1, 2, 127, 128, 129, 255, 256, 257 and 8448 bits and 40 random lengths, each
with a random polynomial. Every message is sent three times: alone, with the CRC
from py3gpp ``nrCRCEncode`` appended, and with one bit of that codeword flipped.
Chunk sizes are random, all ones, small, or full, and the bits above each
chunk's count are noise. The expected remainder comes from a bitwise Python CRC
of the zero-padded stream, which the generator first checks against py3gpp.

The bench checks:

* the packed stream against the concatenated chunks, including counts, the
  last flag and zero padding, under random gaps and back-pressure;
* ``rem_o`` and ``rem_zero_o`` exactly ``CRC_LAT`` cycles after the last word;
* at IN_W = 384, that two 8448-bit streams of full chunks without back-pressure
  leave one word every cycle.

.. list-table::
   :header-rows: 1

   * - Run
     - Checks
   * - Lint (Verilator ``-Wall`` and slang)
     - 3
   * - IN_W = 384
     - 301
   * - IN_W = 48
     - 299
