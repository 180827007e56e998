Interface specification
=======================

Wildspitze-LDPC decodes 5G NR PUSCH transport blocks. Software places 64-byte
descriptors in a ring in system memory and writes a doorbell register. The block
fetches each descriptor, validates it, takes the job's LLRs from the stream port,
descrambles and rate-recovers them, combines them with the HARQ soft buffer in
memory, decodes every code block and writes the transport block's hard bits, one
report per code block and a 32-byte completion record back to memory. Every
fetched descriptor, accepted or rejected, gets exactly one completion, in ring
order.

The uplink serves one ring after reset (in-order mode). In deadline mode it
serves up to four cells, each with its own rings, and chooses the next job by
its deadline (see Deadline scheduling).

This page defines everything observable at the ports. A reference model and a
testbench can be built from it alone. Numbers are decimal unless written with a
``0x`` prefix. Bit 0 is the least significant bit of a field. Memory is
little-endian.

Ports
-----

All ports are synchronous to ``clk``. ``rst_n`` is asserted asynchronously and
released through a two-flop synchronizer inside the block.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Protocol
     - Use
   * - ``clk``
     - in
     -
     - Single clock, 384 MHz in the reference flow
   * - ``rst_n``
     - in
     -
     - Active-low reset, asynchronous assert
   * - ``s_llr_req_i`` / ``s_llr_rsp_o``
     - in / out
     - AXI4-Stream slave, TDATA 128 bits, TUSER 16 bits, TLAST
     - LLR stream, 16 LLRs per beat, TUSER is the job tag, no TKEEP
   * - ``m_llr_req_o`` / ``m_llr_rsp_i``
     - out / in
     - AXI4-Stream master, TDATA 16 bits, TDEST 2 bits, TUSER 1 bit, no TLAST
     - LLR requests in deadline mode. TDATA is the job tag, TDEST its cell and
       TUSER 1 for a cancel (see LLR request port).
   * - ``m_axi_sys_req_o`` / ``m_axi_sys_rsp_i``
     - out / in
     - AXI4 master, 128-bit data, 48-bit address, 4-bit ID
     - Descriptor reads, hard-bit, report and completion writes, downlink
       payload reads and coded-bit writes, UCI LLR reads and payload writes
   * - ``m_axi_harq_req_o`` / ``m_axi_harq_rsp_i``
     - out / in
     - AXI4 master, 256-bit data, 48-bit address, 4-bit ID
     - HARQ soft-buffer reads and writes
   * - ``s_apb_req_i`` / ``s_apb_rsp_o``
     - in / out
     - APB4 slave, 32-bit data, 12-bit address
     - Registers
   * - ``irq_o``
     - out
     - Level, active high
     - Completions pending or an enabled error cause

The bus ports are packed structs (``axi_sys_req_t``, ``axi_sys_rsp_t``,
``axi_harq_req_t``, ``axi_harq_rsp_t``, ``apb_req_t``, ``apb_rsp_t``,
``llr_req_t``, ``llr_rsp_t``, ``llr_cmd_req_t``, ``llr_cmd_rsp_t``) defined in
``wz_pkg`` and passed to ``wz_top`` as type parameters. The top has one
configuration parameter of type ``wz_cfg_t``. Two of its fields may differ from
``WZ_CFG_DEFAULT``. The ``lanes`` field may be reduced only to lay out a
reduced unit (the engine's remaining top, the rate matcher and the output unit
are laid out at 32 lanes, the output unit with one engine, and the decoder
datapath at 16), and with fewer lanes the largest lifting size is the lane
count. The top takes a multiple of 32, and the engine alone also takes 16. The
``engines`` field may be 1, which gives the same results at a lower throughput.
Every other field keeps its default.

AXI usage
~~~~~~~~~

Both masters issue INCR bursts of full-width beats (AxSIZE equal to the bus
width), AxLOCK, AxCACHE, AxPROT and AxQOS zero. No burst crosses a 4 KB
boundary. Write data is never issued ahead of its address by more than the
burst in flight. The W beats of a burst can be issued before its AW is
accepted, but only once the AW of every earlier burst has been accepted
(AWVALID and AWREADY both high). The system master gives each of its
requesters its own ID
(see Downlink system port): ID 0 for uplink descriptor reads and ID 1 for
uplink writes, IDs 2 to 4 for the downlink and IDs 5 to 7 for UCI (see UCI
system port). The HARQ master uses ID 0 for reads
and ID 1 for writes. Reads of one ID return in order, and so do write
responses of one ID. The HARQ master keeps RREADY and BREADY high whenever it
has a transaction of that channel outstanding. On the system master, RREADY
and BREADY come from two-entry response slices and are low only while a slice
holds a beat that its requester has not yet taken.

Write strobes are all ones except on the last beat of a hard-bit write, where
only the bytes of the transport block are enabled.

Reset
~~~~~

While ``rst_n`` is low and for the two cycles of the synchronizer after its
release, ``s_llr_rsp_o.tready``, ``m_llr_req_o.tvalid``, ``s_apb_rsp_o.pready``,
every AXI VALID and READY output and ``irq_o`` are low. After release, every
register holds its reset value, the rings of every cell are disabled, the job
table and the staging entries are empty and an APB access in the first cycle
is accepted normally. The AXI slaves and the stream source
are expected to be reset together with the block, so no transaction survives a
reset. The block has one clock domain and one reset.

Register map
------------

Registers are 32 bits wide at word-aligned offsets. An APB access completes in
two cycles (PREADY high in the access phase). PREADY and PRDATA are driven from
registers loaded in the setup phase, so no APB input reaches them in the same
cycle. An access phase that has no setup phase before it (the setup fell in
reset) gets one wait state. PSTRB is ignored and whole words
are written. A read of an unmapped offset returns 0 with PSLVERR low. A write to
a read-only register is ignored. The C header ``include/wz_regs.h`` carries the
same map.

The uplink page holds four cell pages, cell k at offset 0x100 k. Cell 0's page
is the map below, and it is the only page that in-order mode uses. The per-cell
registers (CTRL, STATUS, DESC_BASE_LO to CMPL_TAIL, SLACK, CNT_CMPL and
CNT_MISS) repeat in every cell page at the same offset within the page, with
the same reset values. The other registers are global and exist in cell 0's
page only. Their offsets in pages 1 to 3 read 0 and ignore writes. In cells 1
to 3, STATUS has only [0] RUNNING, [1] HALTED and [2] IDLE, and IDLE means
that the cell has no job staged or in the job table.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x575A0100
     - Block identifier 0x575A, major version 1, minor version 0
   * - 0x004
     - CTRL
     - RW
     - 0
     - [0] RING_EN, [1] CMPL_IE (completion interrupt enable)
   * - 0x008
     - STATUS
     - RO
     - 0x4
     - [0] RUNNING (RING_EN and not HALTED), [1] HALTED, [2] IDLE (job table empty),
       [7:4] number of busy job slots
   * - 0x00C
     - RESTART
     - WO
     -
     - Writing 1 to bit 0 clears HALTED and resumes the rings
   * - 0x010
     - DESC_BASE_LO
     - RW
     - 0
     - Descriptor ring base [31:0], bits [5:0] ignored and read as 0 (64-byte
       aligned)
   * - 0x014
     - DESC_BASE_HI
     - RW
     - 0
     - Descriptor ring base [47:32] in [15:0]
   * - 0x018
     - RING_LOG2
     - RW
     - 0
     - [3:0] log2 of the ring size, 1 to 12. Both rings have 2^RING_LOG2 entries.
       A value of 0 or above 12 is treated as 1 and reads back as written.
   * - 0x01C
     - DESC_TAIL
     - RW
     - 0
     - [15:0] software producer index (doorbell). Free-running modulo 2^16.
   * - 0x020
     - DESC_HEAD
     - RO
     - 0
     - [15:0] index of the next descriptor the block will fetch
   * - 0x024
     - CMPL_BASE_LO
     - RW
     - 0
     - Completion ring base [31:0], bits [4:0] ignored and read as 0 (32-byte
       aligned)
   * - 0x028
     - CMPL_BASE_HI
     - RW
     - 0
     - Completion ring base [47:32] in [15:0]
   * - 0x02C
     - CMPL_HEAD
     - RO
     - 0
     - [15:0] block producer index, one past the last completion written with OKAY
   * - 0x030
     - CMPL_TAIL
     - RW
     - 0
     - [15:0] software consumer index
   * - 0x040
     - IRQ_STATUS
     - RW1C
     - 0
     - Error causes, see below. Bits 0 and 13 to 15 are read-only.
   * - 0x044
     - IRQ_ENABLE
     - RW
     - 0
     - Enable per error cause, same bit positions
   * - 0x048
     - FATAL_INDEX
     - RO
     - 0
     - [15:0] ring index of the completion whose write failed, in the rings
       of the cell in FATAL_CELL
   * - 0x050
     - ABORT
     - WO
     -
     - [15:0] tag, [31] go. Requests an abort of the job holding the tag,
       staged or in the job table. A job holds its tag once its whole
       descriptor has been read, so an abort written while the descriptor
       read is outstanding is ignored. A write with go 0 is ignored and
       leaves ABORT_STATUS unchanged.
   * - 0x054
     - ABORT_STATUS
     - RO
     - 0
     - [0] last abort request found its job, [1] it was ignored
   * - 0x060
     - DTX_THRESH
     - RW
     - 0
     - [6:0] mean LLR magnitude below which a block is DTX, 0 disables
   * - 0x064
     - TIMEOUT
     - RW
     - 0
     - [23:0] stream inactivity timeout in cycles, 0 disables
   * - 0x070
     - CNT_DONE
     - RO
     - 0
     - Completions written with OKAY
   * - 0x074
     - CNT_REJECTED
     - RO
     - 0
     - Jobs rejected by validation or descriptor error
   * - 0x078
     - CNT_DROPPED
     - RO
     - 0
     - Stream beats dropped by policing rule 4 (tag matches no job)
   * - 0x07C
     - CNT_BLK_FAIL
     - RO
     - 0
     - Code blocks reported without a CRC pass (or, for CRC type none, without
       syndrome convergence)
   * - 0x080
     - CNT_HARQ_ERR
     - RO
     - 0
     - Code blocks with a HARQ integrity or write error
   * - 0x090
     - SLACK
     - RW
     - 192000
     - [29:0] default slack of the cell in ticks of TIME, added to the
       staging time of a job without a deadline to form its key
   * - 0x094
     - CNT_CMPL
     - RO
     - 0
     - Completions of the cell written with OKAY
   * - 0x098
     - CNT_MISS
     - RO
     - 0
     - Completions of the cell written with OKAY that carry status DEADLINE or
       flag LATE
   * - 0x0A0
     - MODE
     - RW
     - 0x100
     - [0] DEADLINE, 0 in-order mode, 1 deadline mode. [8] IDLE (read-only),
       every cell's RING_EN clear, no job staged and the job table empty.
   * - 0x0A4
     - TIME
     - RW
     - 0
     - [31:0] time base, advanced by one every TIME_DIV + 1 cycles
   * - 0x0A8
     - TIME_DIV
     - RW
     - 0
     - [15:0] cycles per tick of TIME, minus one
   * - 0x0AC
     - FATAL_CELL
     - RO
     - 0
     - [1:0] cell of the completion whose write failed

Counters are 32 bits and wrap. CNT_DONE, CNT_REJECTED and the other counters
from 0x070 to 0x080 count over every cell.

IRQ_STATUS bits:

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Set when
   * - 0
     - CMPL
     - Read-only level of cell 0: CMPL_HEAD differs from CMPL_TAIL
   * - 1
     - DESC_ERR
     - A descriptor read returned SLVERR or DECERR
   * - 2
     - FATAL
     - A completion write returned an error response, the rings are halted
   * - 3
     - STRAY
     - A stream beat was dropped
   * - 4
     - HARQ_ERR
     - A HARQ read or write error response or integrity failure
   * - 5
     - OUT_ERR
     - A hard-bit or report write returned an error response
   * - 6
     - REJECT
     - A job was rejected by validation
   * - 7
     - MODE_ERR
     - MODE was written while MODE.IDLE was 0, and the write was ignored
   * - 8 to 11
     - MISS
     - Bit 8 + k: a completion of cell k was written with OKAY and carries
       status DEADLINE or flag LATE
   * - 13 to 15
     - CMPL
     - Read-only level of cell 1, 2 or 3 (bit 12 + k for cell k): the cell's
       CMPL_HEAD differs from its CMPL_TAIL

``irq_o`` is high while some cell k has its CMPL level and CTRL.CMPL_IE of
its own page set, or while (IRQ_STATUS[11:1] and IRQ_ENABLE[11:1]) is
nonzero. Error causes are set regardless of IRQ_ENABLE. Bit 12 is 0.

Rings
-----

Both rings have 2^RING_LOG2 entries. Descriptor *i* (a free-running 16-bit index)
is at DESC_BASE + 64 * (i mod size), and its completion is written at
CMPL_BASE + 32 * (i mod size). While RUNNING, the block fetches descriptor
DESC_HEAD when DESC_HEAD differs from DESC_TAIL, a job slot is free, and
DESC_HEAD minus CMPL_TAIL (modulo 2^16) is below the ring size, so a completion
never overwrites one that software has not consumed. Software must not write
DESC_TAIL more than the ring size ahead of CMPL_TAIL. Job *i* occupies slot
*i* mod the configured slot count, which is 8 in the delivered block, from
fetch until its completion is written with OKAY. Indices, slots and the job
table are reset only by ``rst_n``. Clearing RING_EN stops new fetches. Jobs
already fetched run to completion.

In deadline mode every cell has its own pair of rings, with the rules above
and the registers of its own page. A fetch for cell k needs the cell RUNNING,
its DESC_HEAD different from its DESC_TAIL, its DESC_HEAD minus its CMPL_TAIL
below its ring size, and a free staging entry of the cell (see Deadline
scheduling). Fetches go round robin over the cells that meet these
conditions. A job takes a slot when the scheduler moves it into the job
table, and slots are then used in job sequence order, not by ring index. The
completion of a job of cell k is written at that cell's CMPL_BASE + 32 *
(ring index mod size). Completions are written in job sequence order over all
cells, which keeps every cell's completions in its own ring order.

A completion write that returns SLVERR or DECERR does not advance CMPL_HEAD.
It sets HALTED and IRQ_STATUS.FATAL and records the index in FATAL_INDEX and
the cell in FATAL_CELL. HALTED is common to all cells and shows in the STATUS
register of every cell page. While HALTED, no descriptor is fetched for any
cell and no completion is written, while decoding, hard-bit and report writes
continue. Writing RESTART clears HALTED and the same completion is written
again, at the address formed from its cell's CMPL_BASE when it is written
again, so software may move the completion ring while HALTED. CMPL_HEAD
advances by one for each completion written with OKAY, in index order.

Descriptor
----------

.. list-table::
   :header-rows: 1

   * - Offset
     - Bits
     - Field
     - Meaning
   * - 0x00
     - [15:0]
     - TAG
     - Job tag, matched against TUSER
   * -
     - [17:16]
     - CRC_TYPE
     - 0 CRC24A, 1 CRC16, 2 none, 3 reserved
   * -
     - [18]
     - BG
     - 0 base graph 1, 1 base graph 2
   * -
     - [19]
     - LBRM
     - Limited-buffer rate matching
   * -
     - [20]
     - COMBINE
     - 1 combine with the HARQ soft buffer, 0 flush
   * -
     - [22:21]
     - RV
     - Redundancy version 0 to 3
   * -
     - [27:24]
     - QM
     - Modulation order, 1, 2, 4, 6 or 8
   * -
     - [30:28]
     - LAYERS
     - 1 to 4
   * -
     - [31]
     - DESCR_OFF
     - 0 descramble in the block, 1 the LLRs arrive descrambled (see
       Descrambling and LLR conditioning)
   * - 0x04
     - [8:0]
     - ZC
     - Lifting size
   * -
     - [21:16]
     - MAX_ITER
     - 1 to 32
   * -
     - [23:22]
     - ET
     - Early termination, 0 off, 1 syndrome, 2 CRC, 3 reserved
   * -
     - [28:24]
     - OFFSET
     - Min-sum offset, 0 to 15
   * - 0x08
     - [31:0]
     - TBS
     - Transport block size in bits
   * - 0x0C
     - [31:0]
     - G
     - Number of LLRs of the job, all layers
   * - 0x10
     - [31:0]
     - NREF
     - Limited-buffer length, used when LBRM is 1
   * - 0x14
     - [30:0]
     - C_INIT
     - Scrambling sequence initialisation
   * - 0x18
     - [15:0]
     - HARQ_ID
     - HARQ identifier stored in the soft-buffer image
   * -
     - [31]
     - DEADLINE_VALID
     - 1 when the job has a deadline
   * - 0x1C
     - [31:0]
     - DEADLINE
     - Deadline in ticks of TIME
   * - 0x20
     - [47:0]
     - HARQ_BASE
     - Soft-buffer base of code block 0, 4096-byte aligned
   * - 0x28
     - [47:0]
     - OUT_ADDR
     - Hard-bit buffer, 16-byte aligned
   * - 0x30
     - [47:0]
     - RPT_ADDR
     - Per-block report buffer, 16-byte aligned
   * - 0x38
     - [63:0]
     - COOKIE
     - Copied to the completion record

Unused bits are ignored. Address bits [63:48] are ignored. DEADLINE_VALID and
DEADLINE are used in deadline mode only, and in in-order mode a job has no
deadline.

Segmentation
------------

Segmentation follows TS 38.212 clause 5.2.2 and rate matching clause 5.4.2,
with these definitions.

* L_TB is 24 for CRC24A, 16 for CRC16, 0 for none. B = TBS + L_TB.
* K_cb is 8448 for BG1 and 3840 for BG2. When B <= K_cb, C = 1 and the block
  carries no code-block CRC (L_CB = 0). Otherwise L_CB = 24,
  C = ceil(B / (K_cb - 24)) and K' = ceil(B / C) + 24. The rounding matters
  only for a B that BAD_SEG_ALIGN rejects, and it gives such a B the Zc that
  the BAD_ZC check before it needs.
* K_b is 22 for BG1. For BG2 it is 10 when B > 640, 9 when B > 560, 8 when
  B > 192, and 6 otherwise.
* Zc is the smallest lifting size of TS 38.212 table 5.3.2-1 with K_b Zc >= K'.
  i_LS is its set index. K = 22 Zc for BG1 and 10 Zc for BG2, F = K - K'.
* N = 66 Zc for BG1 and 50 Zc for BG2. Ncb = min(N, NREF) when LBRM is 1,
  otherwise N.
* G' = G / (LAYERS QM). Block r has E_r = LAYERS QM floor(G'/C) for
  r < C - (G' mod C), and LAYERS QM ceil(G'/C) otherwise.
* k0 is 0 for RV0. For RV1, RV2 and RV3 it is floor(a Ncb / N) Zc with
  a = 17, 33, 56 for BG1 and a = 13, 25, 43 for BG2.

The circular buffer of a block holds positions 0 to Ncb - 1. Position p is
codeword column 2 + floor(p / Zc), lane p mod Zc (codeword columns 0 and 1 are
punctured). Positions K' - 2 Zc to K - 2 Zc - 1 are filler.

Validation
----------

Every fetched descriptor is checked in the order below. The first failing
check gives the job's status. A rejected job produces no hard bits, reports,
HARQ access or decoding, but it keeps its place in the job order and its stream
is discarded (see Stream).

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - Rejected when
   * - BAD_BG
     - 0x10
     - never (both values are legal), kept for order
   * - BAD_CRC_TYPE
     - 0x11
     - CRC_TYPE is 3, or CRC24A with TBS <= 3824, or CRC16 with TBS > 3824
   * - BAD_TBS
     - 0x12
     - TBS is 0, not a multiple of 8, above 1,277,992, or CRC type none with
       TBS above K_cb
   * - BAD_ZC
     - 0x13
     - ZC differs from the Zc of segmentation, or Zc is above the lane count
   * - BAD_SEG_ALIGN
     - 0x14
     - C > 1 and TBS + 24 is not a multiple of 8 C
   * - TOO_MANY_CB
     - 0x15
     - C > 152
   * - BAD_QM
     - 0x16
     - QM not in {1, 2, 4, 6, 8}
   * - BAD_LAYERS
     - 0x17
     - LAYERS not in 1 to 4
   * - BAD_RV
     - 0x18
     - never (two bits), kept for order
   * - BAD_G
     - 0x19
     - G is 0, above 16,777,215, not a multiple of QM LAYERS, or G' < C
   * - BAD_NCB
     - 0x1A
     - LBRM is 1 and Ncb < K
   * - BAD_ITER
     - 0x1B
     - MAX_ITER is 0 or above 32
   * - BAD_ET
     - 0x1C
     - ET is 3, or ET is CRC with CRC type none
   * - BAD_OFFSET
     - 0x1D
     - OFFSET above 15
   * - BAD_ALIGN
     - 0x1E
     - HARQ_BASE not 4096-byte aligned, or OUT_ADDR or RPT_ADDR not 16-byte
       aligned
   * - DUP_TAG
     - 0x1F
     - another job in the job table, or a staged job, holds the same tag
   * - BAD_CELL
     - 0x40
     - deadline mode only: TAG bits [15:14] differ from the job's cell
   * - BAD_DEADLINE
     - 0x41
     - deadline mode only: DEADLINE_VALID is 1 and DEADLINE minus TIME, as a
       signed 32-bit number, is above 2^30

The BAD_SEG_ALIGN rule keeps every code block's payload a whole number of
bytes. Transport block sizes from the TS 38.214 procedure always pass it.

Job status and flags
--------------------

Each completion carries one status from this precedence list (highest first)
and a flags word.

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - Meaning
   * - DESC_ERR
     - 0x01
     - The descriptor read returned an error response. Nothing else is done for
       the job, it takes no beats, and its completion carries TAG 0, C 0 and
       COOKIE 0.
   * - validation codes
     - 0x10 to 0x1F, 0x40, 0x41
     - See Validation, in the order of its table
   * - ABORTED
     - 0x20
     - The job was aborted by an ABORT write
   * - DEADLINE
     - 0x42
     - The job's deadline aborted it, and at least one of its blocks was not
       decoded to its end. A DTX block counts as not decoded, so a job with a
       DTX block takes DEADLINE whenever its deadline aborted it.
   * - OUTPUT_ERR
     - 0x21
     - A hard-bit or report write returned an error response
   * - DECODE_FAIL
     - 0x22
     - The transport block did not pass (see Output)
   * - OK
     - 0x00
     - The transport block passed

Job flags, completion word 1 bits [15:0]:

.. list-table::
   :header-rows: 1

   * - Bit
     - Flag
     - Set when
   * - 0
     - TRUNCATED
     - The job's stream ended early (TLAST, foreign tag or abort) and was
       zero-filled. Also set for a job that an abort closes at the stream,
       even when no LLR is zero-filled.
   * - 1
     - OVERRUN
     - Beats of the job arrived after its G LLRs without TLAST
   * - 2
     - TIMEOUT
     - The inactivity timeout closed the job
   * - 3
     - DTX
     - At least one block was flagged DTX
   * - 4
     - PRIOR_ABSENT
     - At least one combine block found no usable prior header
   * - 5
     - HARQ_INTEGRITY
     - At least one block had a HARQ read error or CRC failure
   * - 6
     - HARQ_WR_ERR
     - At least one block had a HARQ write error
   * - 7
     - NO_DATA
     - At least one block's soft buffer held no nonzero LLR
   * - 8
     - TB_CRC_OK
     - The transport block passed
   * - 9
     - ABORT_SEEN
     - The job's abort was raised, by an ABORT write or by its deadline
   * - 10
     - LATE
     - The job has a deadline, its status is not DEADLINE, and TIME minus
       DEADLINE (signed 32-bit) was zero or positive in the cycle the write
       address of its completion record was first issued. A record written
       again after RESTART keeps the decision of the first attempt.

Stream
------

Beats are taken in job order. The job that is current at the stream expects
ceil(G / 16) beats whose TUSER equals its TAG, with TLAST on the last. Lane *i*
of TDATA (bits 8i + 7 to 8i) is LLR *i* of the beat, lane 0 first in stream
order. The last beat carries G mod 16 LLRs in its low lanes when G is not a
multiple of 16, and the other lanes are ignored. LLRs are 8-bit two's
complement, positive meaning bit 0.

TREADY is driven from a register and never depends on TVALID, TUSER or TLAST
in the same cycle. A two-beat input buffer sits ahead of the policing, and
TREADY is high whenever that buffer has room, whether or not a beat is
presented. It rises in the cycle after the reset synchronizer releases. The
rules below apply to the beat at the head of the buffer. Where a beat is said
to wait with TREADY low, it waits at the head of the buffer, and TREADY falls
once the buffer holds two beats.

No beat is taken by a job until that job is in the job table and has been
validated. A rejected or descriptor-error job takes no LLRs (see below).

Policing rules, applied per beat in this order:

#. A beat whose TUSER equals the current job's tag is consumed by it.
#. A beat whose TUSER equals the tag of a later job in the job table (one
   fetched after the current job) closes every job before that one as
   truncated, and is then consumed by that job. Closed accepted jobs are
   zero-filled.
#. A beat whose TUSER equals the tag of one of the last 8 jobs closed at the
   stream (the jobs whose stream ended most recently, including by this rule)
   is dropped silently. It is neither counted nor sets STRAY, because late
   beats of a truncated job are expected. A job that left the job table
   before the stream reached it closes at the stream when the stream passes
   it. A job that takes no beats (DUP_TAG, DESC_ERR) counts among the last 8
   but matches no beat here, and no beat by rule 2 either.
#. Any other beat is dropped, counted in CNT_DROPPED and sets IRQ_STATUS.STRAY.

Within the current accepted job:

* TLAST before G LLRs (early TLAST): the remaining LLRs are zero, the job is
  flagged TRUNCATED and closed.
* G LLRs received and no TLAST: the job is complete for decoding and closes
  at the stream, so the next job is current at once. Later beats with its tag
  are discarded until one with TLAST, ahead of the rules above, and the job is
  flagged OVERRUN. A beat with another tag ends the discard and is judged by
  the rules above, and no abort ends it. The flag reaches the completion record when the
  first extra beat is taken before the last write response of the job's hard
  bits and reports. One taken after the write address of the job's completion
  record changes no job's record, and one taken in between may or may not
  reach it.
* The inactivity timeout: while the current job (accepted or rejected) still
  expects beats and TIMEOUT is nonzero, a counter advances in every cycle in
  which the input buffer is empty and the block's own output has room. It
  restarts when the current job consumes a beat and when a job becomes
  current. When it reaches TIMEOUT the job is zero-filled, flagged TIMEOUT and
  TRUNCATED, and closed. Because the counter sees the stream through the input
  buffer, a beat presented at the port reaches it one cycle later.
* The tail guard: a cycle in which the head beat is dropped by rule 3 or 4, or
  discarded after an earlier job's G LLRs or after a cancel (deadline mode),
  neither advances nor restarts the inactivity counter. A finite tail of a
  closed job therefore never costs the next job its beats. Such cycles advance
  a second counter instead, which restarts as the inactivity counter does.
  When it reaches 1,048,576 (2^20, the beats of the largest G) the job is
  closed as by the inactivity timeout before it takes another beat, so a
  source that never stops sending beats of closed jobs cannot hold a job open.
  The tail guard is off when TIMEOUT is 0.
* Cycles in which the block holds a beat back advance neither counter, so the
  block's own back-pressure cannot fire them.

A beat that rules 1 and 2 do not match waits with TREADY low while a job in
the job table has been fetched but not yet validated, and is judged once that
job is validated, rule 3 included: the job may reuse the tag of a recently
closed job and then claims the beat by rule 1 or 2.

A rejected job consumes beats with its tag until one with TLAST, or until a
beat with another tag, the timeout or the tail guard closes it. A job rejected with DUP_TAG or
DESC_ERR takes no beats and is closed at the stream as soon as it is current. An aborted job is closed as
for an early TLAST. The block in progress is completed with zeros, and every
remaining block is passed on as an empty block marked ABORTED. Later beats
with its tag are dropped by rule 3.

When no job is current (the job table holds no job that has not closed at the
stream), a beat waits with TREADY low, except that rule 3 drops beats of
recently closed jobs at once.

Tags must be unique among the jobs in the job table (DUP_TAG). A job leaves
the table when its completion record is written, rejected jobs included, and
a job with DESC_ERR has no tag to compare. Software should use a running
sequence number.

Policing in deadline mode
~~~~~~~~~~~~~~~~~~~~~~~~~

In deadline mode only jobs with a request take beats (see LLR request port).
The rules above apply with these changes.

* A job without a request is closed at the stream as soon as it becomes
  current, and it takes no beat. A rejected or descriptor-error job then
  completes as above. An accepted job without a request (late or aborted
  before it took its slot) is closed as an aborted job whose stream never
  began: its C blocks are passed on as empty blocks marked ABORTED, and HARQ
  handles them as for any aborted job.
* The current job is the oldest requested job in sequence that has not
  closed, and the later jobs of rule 2 are later requested jobs. Jobs without
  a request count among the last 8 closed jobs of rule 3 but match no beat,
  as DUP_TAG and DESC_ERR jobs do.
* Once a cancel has been issued for a job, beats with its tag are discarded
  up to and including its TLAST, ahead of the rules above. They are neither
  counted nor set STRAY, and like the discard after an earlier job's G LLRs
  they advance the tail guard and not the inactivity timeout.

The inactivity timeout and the tail guard stay the guards against a source
that breaks the rules of the LLR request port. In in-order mode policing is unchanged.

Descrambling and LLR conditioning
---------------------------------

Input -128 becomes -127 before descrambling. The scrambling sequence c(n) of
TS 38.211 clause 5.2.1 starts from C_INIT (x1 initialised to 1, x2 to C_INIT,
Nc = 1600) and n counts the job's LLRs from 0. LLR n is negated when c(n) is 1.
Zero-filled LLRs are 0 and are not descrambled. The stream positions run
across all layers in stream order.

These steps apply when DESCR_OFF is 0, the setting for a PUSCH that carries
no UCI. When UCI is multiplexed on the PUSCH (TS 38.212 clause 6.2.7),
scrambling runs over the multiplexed codeword, so the data LLRs that reach the
stream no longer sit at contiguous positions of c(n). The demultiplexer
upstream then descrambles the whole codeword before it removes the UCI LLRs,
and the descriptor sets DESCR_OFF to 1. The LLRs of such a job pass unchanged
apart from the clamp of -128 to -127, and C_INIT is not used. Both values of
DESCR_OFF are valid.

Block r takes the next E_r LLRs of the job. For each block the block counts the
LLRs with magnitude 127 after the clamp (SAT_CNT) and sums the magnitudes
(MAG_SUM), over received LLRs only (zero-filled LLRs count as magnitude 0). A
block is DTX when DTX_THRESH is nonzero and MAG_SUM < DTX_THRESH E_r. Each
block is judged against the DTX_THRESH in force when its last LLR is taken.

Rate recovery
-------------

Within block r, stream LLR n (0 to E_r - 1) belongs to interleaver row
i = n mod QM and is element j = i E_r / QM + floor(n / QM) of the rate-matched
sequence e (the inverse of TS 38.212 clause 5.4.2.2). Element j of e is the
circular-buffer position reached by starting at k0 and stepping j times over
positions that are not filler, wrapping from Ncb - 1 to 0.

Each circular-buffer position holds an 8-bit soft value in -127 to 127. A block
starts from its prior (zero, or the HARQ prior in combine mode, see HARQ). Each
LLR of the block is then added to its position in stream order (increasing n),
saturating to -127 to 127 after every addition. Saturating addition is not
associative, so this order is part of the specification.

A codeword column is *touched* when at least one LLR of the block was added to
it. Zero-filled LLRs are added like received ones, so they touch their
columns. A column *holds data* when it is touched or was loaded from a valid
prior.

LDPC decoding
-------------

Decoding is layered offset min-sum in fixed point with the widths below. It is
defined bit-exactly.

Loading. For codeword columns 0 and 1 the posterior P is 0. For columns 2 to
N/Zc + 1, lane l < Zc takes the soft value at circular-buffer position
(column - 2) Zc + l, sign-extended to 10 bits, or 0 when the position is at or
above Ncb or was never written. Filler lanes (codeword positions K' to K - 1)
take +511. The check message of every edge starts at 0.

Active rows. Rows 0 to 3 are always active. Row r >= 4 is active when its
parity column (22 + r for BG1, 10 + r for BG2) holds data. Layers are processed
in increasing row order over the active rows only. An iteration is one pass
over all active rows.

Row update. For active row m with edges to columns n (shift V_mn), the
posterior of column n is used cyclically shifted: for lane l the value is
P_n[(l + s) mod Zc] with s = V_mn mod Zc, where V_mn is the shift of TS 38.212
table 5.3.2-2 (BG1) or 5.3.2-3 (BG2) for set i_LS. For each edge and lane:

* Q = P - R_old, an 11-bit signed value (no saturation is needed).
* The magnitude of Q saturated to 63 is the edge's input to the check node.
* min1 is the smallest input magnitude of the row's edges, min2 the second
  smallest (equal to min1 when two edges share it). The sign of each edge is
  1 when Q < 0. S is the XOR of all edge signs.
* R_new for an edge is max(M - OFFSET, 0) with M = min2 for the edge that
  holds min1 (the first in edge order when several do) and min1 for the others,
  with sign S XOR the edge's sign. A zero magnitude carries no sign.
* P_new = Q + R_new, saturated to -511 to 511.

The hard decision of a posterior is 1 when P < 0.

Convergence. During an iteration, the parity of row m for lane l is the XOR of
the hard decisions of the values P read by the row (before the update).
An iteration converges when every active row's parity is zero for every lane
l < Zc, and no row in that iteration changed a hard decision (sign of P_new
differs from the sign of the P it read, with 0 counting as positive).

Termination.

* ET off: MAX_ITER iterations are run.
* ET syndrome: decoding stops after the first converging iteration.
* ET CRC: at the end of each iteration the hard decisions of the systematic
  columns 0 to K/Zc - 1 (K bits, filler included as 0) are checked with the
  block's CRC (see Output). Decoding stops after the first iteration whose
  check passes. A NO_DATA block runs MAX_ITER iterations, because its check
  never passes (see CRC check below).

ITERATIONS reported is the number of iterations run. The output hard bits are
those at the end of the last iteration. SYN_OK is 1 when the last iteration
converged, otherwise it is the result of a check-only pass at the end: every
active row's parity over the final hard decisions is zero for every lane.

CRC check. CB_CRC is CRC24B when C > 1, and the transport block's CRC type
(CRC24A or CRC16) when C = 1. The check computes the CRC polynomial remainder
of the K systematic hard bits of the block, bit 0 first, with zero initial
value, and passes when it is zero. Filler positions count as 0, so this is the
check of the K' bits. This holds for the checks of ET CRC and for CRC_OK, and
the hard bits a block hands to the output also carry 0 at filler positions,
whatever the sign of their posterior. A passing check whose K bits are all 0
counts as a pass only if that iteration also converged. A block whose soft
values were all zero at load (NO_DATA) never passes, CRC_OK and SYN_OK are
reported as 0 and decoding still runs normally. For CRC type none CRC_OK is 0.

A block passes when CRC_OK is 1, or for CRC type none when SYN_OK is 1 and the
block is not NO_DATA.

Blocks flagged DTX or ABORTED are not decoded. They report 0 iterations, CRC_OK
and SYN_OK 0, NOT_DECODED, and their hard bits are written as zeros.

An abort, from an ABORT write or from a deadline, stops the engine's work on a
block in any phase (load, iterations, within a row, the check-only pass, the
CRC check of early termination) within 40 cycles of reaching the engine. The
engine stops its reads and discards its pipeline and every pending
write-back. The block reports the iterations it completed, NOT_DECODED and
ABORTED, and zero hard bits. The next block starts from a clean engine and
decodes bit-exactly. A block keeps its hard bits and report only when the
engine had issued its result before the abort reached it. A block whose
iterations had ended but whose hard-bit readout had not been issued is
reported as not decoded in the same way.

HARQ
----

Code block r of a job owns the soft-buffer image at HARQ_BASE + 36864 r. Its
first 32 bytes are the header. Circular-buffer column j (codeword column j + 2,
0 to 65) is a line at offset 512 (j + 1): ceil(Zc / 32) data beats of 32 bytes
and one meta beat. Byte b of data beat k is the soft value of lane 32 k + b of
the column (0 for lanes at or above Zc).

Header, one 32-byte beat, as 32-bit words:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 0
     - [31:0]
     - Magic 0x5148_5A57
   * - 1
     - [15:0]
     - HARQ_ID
   * -
     - [16]
     - BG
   * -
     - [17]
     - VALID
   * - 2
     - [8:0]
     - Zc
   * -
     - [31:16]
     - Ncb
   * - 3
     - [13:0]
     - K'
   * -
     - [23:16]
     - Block index r
   * - 4 to 6
     - [65:0] over words 4, 5, 6
     - Bitmap of columns j holding data
   * - 7
     - [31:0]
     - CRC-32 of bytes 0 to 27 of the header

Meta beat: word 0 is the CRC-32 of the line's data beats followed by the 4
bytes HARQ_ID (2 bytes, little-endian), r (1 byte) and j (1 byte). Word 1 holds
HARQ_ID in [15:0], r in [23:16] and j in [31:24]. Words 2 to 7 are 0. CRC-32 is
the IEEE 802.3 CRC (reflected, initial value and final XOR 0xFFFFFFFF), as
Python's ``zlib.crc32``.

A header written with VALID 0 carries the same fields as a valid one, with a
zero bitmap and its own CRC-32. Every beat of a header or line write has all
strobes set.

Flush mode. The block's prior is zero. After rate recovery the block writes the
header with VALID 0, then after its response every touched line, then after
all their responses the header with VALID 1 and the bitmap of touched columns.
A flush block that touches no column (DTX or ABORTED included) writes only the
header with VALID 0.

Combine mode. The block reads the header. The prior is usable when the magic,
the CRC-32 and VALID hold and HARQ_ID, BG, Zc, Ncb, K' and r equal the job's.
A wrong magic (no image was ever written), or a good CRC-32 with VALID 0 or a
field that differs, makes the block PRIOR_ABSENT, and it proceeds as in flush
mode. A header read error response, or a CRC-32 failure under a good magic,
is an integrity failure (below) and not PRIOR_ABSENT.
With a usable prior the block reads every line of the bitmap. When every
response is OKAY, every line's CRC-32 and meta word match and its words 2 to
7 are 0, the lines form the prior and columns outside the bitmap are zero. A
line with a nonzero word 2 to 7 fails like one with a CRC mismatch. On any read error response,
or a header or line CRC failure, the block is flagged HARQ_INTEGRITY, the prior
is zero, the block is decoded from its new LLRs alone, and write-back is the
header with VALID 0 only. Otherwise write-back is as in flush mode over the
touched lines, and the final header's bitmap is the prior bitmap OR the
touched columns. A combine block flagged DTX, or one that arrives as an
empty abort marker (its job aborted before any of its LLRs), writes nothing
and keeps its image, also when its prior is absent or fails its integrity
check, ahead of the two write-back rules above. It still reads its header and the lines of a usable
prior, and reports PRIOR_ABSENT or HARQ_INTEGRITY as any combine block does.
A combine block that has LLRs is written back even when the abort reaches it
later and its report ends ABORTED.

Write errors. When any HARQ write of a block returns an error response, the
remaining writes of the block are still issued, the final header is written
with VALID 0, and the block is flagged HARQ_WR_ERR.

Ordering. No HARQ read or write of a job's block is issued while an earlier job
(in job sequence) with the same HARQ_BASE is still in the job table. Jobs whose
images overlap without sharing HARQ_BASE are a software error, and the order of
their accesses is then free. Reads and writes of different blocks of the
block's own job and of other HARQ bases may be in flight together in any order.

A block's report, and its job's completion, are written only after the block's
last HARQ write response.

Output
------

Hard bits. The transport block's hard bits are the concatenation, over blocks
0 to C - 1, of each block's first K' - L_CB hard bits, B bits in all (the TB and
its CRC, TBS bits for CRC type none). Bit *t* of this sequence is written to
byte OUT_ADDR + floor(t / 8), bit 7 - (t mod 8), so the first bit is the MSB of
the first byte. B / 8 bytes are written. Blocks that were not decoded
contribute zeros.

TB check. For C = 1 the transport block passes when its block passes. For C > 1
it passes when every block passes and the CRC24A remainder of the B bits,
bit 0 first, is zero.

Report of block r, 16 bytes at RPT_ADDR + 16 r:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 0
     - [5:0]
     - ITERATIONS
   * -
     - [6]
     - SYN_OK
   * -
     - [7]
     - CRC_OK
   * -
     - [15:8]
     - Block flags: [0] DTX, [1] ABORTED, [2] PRIOR_ABSENT, [3] HARQ_INTEGRITY,
       [4] HARQ_WR_ERR, [5] NO_DATA, [6] TRUNCATED (the block holds zero fill),
       [7] NOT_DECODED. NO_DATA is given only for a decoded block, so a DTX or
       ABORTED block never carries it.
   * -
     - [23:16]
     - Block index r
   * - 1
     - [23:0]
     - SAT_CNT
   * - 2
     - [31:0]
     - MAG_SUM
   * - 3
     - [23:0]
     - E_r

Completion record, 32 bytes:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 0
     - [15:0]
     - TAG
   * -
     - [23:16]
     - Status
   * -
     - [31:24]
     - C (0 for DESC_ERR and for a job rejected before C is known, which is
       BAD_CRC_TYPE and BAD_TBS; otherwise the low 8 bits of C)
   * - 1
     - [15:0]
     - Job flags
   * -
     - [21:16]
     - Largest ITERATIONS of the job's blocks
   * - 2
     - [7:0]
     - Number of blocks that did not pass
   * -
     - [31:16]
     - Ring index of the job in its cell's rings, not the job sequence
   * - 3
     - [31:0]
     - 0
   * - 4, 5
     - [63:0]
     - COOKIE
   * - 6, 7
     - [63:0]
     - 0

Rejected jobs have flags, iterations and block count 0, except that ABORT_SEEN
can be set, and LATE as well when the job has a valid deadline. The completion
goes to the completion ring of the job's cell (see Rings).

Order of writes. For an accepted job, the hard-bit writes, then the reports,
are issued in block order, and the completion is written after every hard-bit,
report and HARQ write response of the job. Hard bits of block r may be written
before or after reports of earlier blocks; software must read neither until the
completion is seen.

In deadline mode the W beats of the completion record of a job with a deadline
are held in the first cycle in which the record's write address is issued,
because LATE is decided in that cycle. They therefore follow their AW by at
least one cycle. The system-port arbiter takes W only from the cycle after it
has granted the AW, so the hold stalls no other requester.

Completion time
---------------

Every job is bounded in time, so that a fault at the inputs can never hold the
rings. The completion of job *j* has its address accepted within T_job cycles
of the later of two events: job *j* closing at the stream, and the address
handshake of the completion of job *j* - 1. A job closes at the stream with the
beat that gives it its last LLR, with its early TLAST, with the beat that closes
it by policing rule 2, or when the inactivity timeout or the tail guard fires.
The bound holds when both memories return read data and write responses within
100 cycles and accept a beat in at least four cycles of five on average. After
a halt the bound runs from the handshake of the completion write that
succeeded.

.. code-block:: text

   T_job   = ceil(G / 16) + sum over blocks r of T_block(r) + 1000
   T_block = MAX_ITER T_iter(r) + T_load + T_pass(r) + T_read + T_harq
   T_iter  = T_rows(r) + 36 (ET syndrome or CRC) + T_read (ET CRC)
   T_rows  = sum over the active rows m of block r of (d_m + 7)
   T_pass  = T_rows(r) + 36
   T_load  = N / Zc + 10
   T_read  = K / Zc + ceil(K / 128) + 16
   T_harq  = ceil(5/2 ceil(Ncb / Zc) (ceil(Zc / 32) + 1))

For a rejected or DESC_ERR job T_job is 1,000 cycles. The terms are:

.. list-table::
   :header-rows: 1

   * - Term
     - Covers
   * - ceil(G / 16)
     - Zero fill of a job that closed early, at one beat of LLRs per cycle
   * - d_m + 7
     - Row m reads its d_m circulants at one per cycle (d_m is the number of
       entries of the row in the base graph). A row can wait for the row ahead
       to write back a column they share, and the loop from the last read of
       one row to the first read of that column is seven cycles.
   * - 36
     - An iteration whose end must be decided drains the row pipeline. The 14
       stages from the edge ROM to the hard-decision reduction, the write-back
       of up to 19 circulants of the last row, one decision cycle and two
       spare cycles.
   * - T_pass
     - The check-only pass, charged whether or not the last iteration
       converged
   * - T_load
     - Eight cycles of setup and the load of N / Zc + 2 columns
   * - T_read
     - The K / Zc systematic columns at one per cycle, the CRC over K bits at
       128 bits per cycle and 16 cycles of shifter, FIFO and CRC latency. It
       is charged once for the final readout and per iteration for ET CRC.
   * - T_harq
     - Every line of the circular buffer read and written once, at four beats
       in five cycles
   * - 1,000
     - The tail of the last block. Six dependent memory exchanges in combine
       mode (header read, line reads, header with VALID 0, line writes, final
       header, hard-bit and report writes) of at most 116 cycles each (100
       cycles of latency and 16 of handshakes and internal latency), the last
       block's hard bits and report at four beats in five cycles (84 cycles)
       and the completion issue, rounded up.

The sum over blocks charges every block to one engine and ignores the overlap
of write-back with decoding, so the bound is loose for jobs of several blocks.

A tail of dropped or discarded beats delays the job behind it at the stream
but leaves T_job as it is, because T_job runs from the job closing at the
stream. A job behind an endless tail closes at the stream at the latest
1,048,576 dropped or discarded beats plus TIMEOUT idle cycles after it becomes
current, not counting cycles in which the block holds a beat back.

A job in the job table that its deadline aborts is also bounded from the change
of TIME that made it late. Its engine is free within 64 cycles of that change
(16 for the late scan, 2 for the abort to reach the engine and 40 for the
engine to stop). Its completion has its address accepted within T_job cycles
of the later of that change and the address handshake of the completion of the
job before it in sequence.

Deadline scheduling
-------------------

In deadline mode (MODE.DEADLINE 1) the uplink serves up to four cells. Each
cell has its own descriptor and completion rings in its own register page, and
the jobs of one cell complete in that cell's ring order. Cells impose no order
on each other. The job table keeps its eight slots and its job sequence, and
every unit after the job queue follows that sequence. What the scheduler
decides is which job takes the next slot. The downlink and UCI paths are not
affected.

In in-order mode (MODE.DEADLINE 0, the reset value) only cell 0 is served,
deadlines in descriptors are ignored, ``m_llr_req_o`` stays idle, and the
block behaves as the rest of this page describes.

In deadline mode bits [15:14] of a tag must equal the job's cell (BAD_CELL).
Each cell can then number its jobs with a running 14-bit sequence, and tags
stay unique across the block.

Time base and lateness
~~~~~~~~~~~~~~~~~~~~~~

Software can write TIME at any time. Deadlines and TIME are compared only
through their difference taken as a signed 32-bit number, so both wrap freely.
A job with a deadline is late when TIME minus DEADLINE is zero or positive.
This is evaluated on every change of TIME, ticks and software writes alike. A
staged job is judged against TIME as it stands when the job moves into the job
table. An abort that lateness has raised is not undone when TIME is later
written back.

The BAD_DEADLINE rule keeps every accepted deadline within 2^30 ticks after
TIME, well inside the 2^31 range of the compare, and it catches a stale
descriptor whose deadline has wrapped. A job without a deadline is never late.

Each staged job has an ordering key. It is DEADLINE for a job with a deadline.
For a job without one it is the TIME of the cycle in which its descriptor's
last read beat was taken, plus its cell's SLACK, so such a job cannot be
starved.

Staging
~~~~~~~

Each enabled cell has one staging entry, and a second one where that is needed
to keep one cell's job rate at the single-ring rate. A fetched descriptor is
held and validated in a staging entry of its cell (see Rings for the fetch
rules). The oldest staged job of a cell is its head. A head becomes eligible
to move within 400 cycles of its descriptor's last read beat, provided the
segmentation engine, which downlink validation shares, is free for it in that
time.

Scheduler order
~~~~~~~~~~~~~~~

When the next slot in job sequence is free, the scheduler moves one eligible
head into it. The choice is made in this order:

#. A head that needs no stream moves first, ahead of any compare. That is a
   rejected job, a descriptor error, a late job, or a job aborted while
   staged.
#. Otherwise the head with the earliest key moves, comparing keys by signed
   difference.

Both steps take the cells in order starting after the cell whose head last
moved by the compare of step 2. When several heads qualify in step 1, or tie
on the key in step 2, the first in that order moves. Only step 2 advances the
starting point.

While a requested job waits for its stream to begin, no head that needs a
stream moves (see LLR request port). A cell's staged jobs move in ring order,
so the order within a cell never changes. While a slot is free and a head is
eligible, each head moves within 4 cycles of the one before it.

In in-order mode cell 0's jobs move as soon as they are validated, which gives
the behaviour of the other sections.

Late scan and aborts
~~~~~~~~~~~~~~~~~~~~

Within 16 cycles of the change of TIME that makes a job in the job table late,
the job's abort is raised with the deadline as its cause, unless the job's
completion write has started. A requested job whose stream has not ended then
gets a cancel. The job is handled as any aborted job: ingress closes it,
blocks not yet started pass as empty markers, a block in an engine stops as
LDPC decoding describes, and HARQ is handled as for an abort. The status then
follows Job status and flags (DEADLINE, or the job's own status with LATE).

A staged job that becomes late, or that an ABORT write finds while it is
staged, moves into the table as a head that needs no stream. It gets no
request and completes with DEADLINE or ABORTED.

Mode change and reset
~~~~~~~~~~~~~~~~~~~~~

MODE can change only while MODE.IDLE is 1. A write at any other time is
ignored and sets IRQ_STATUS.MODE_ERR.

After reset every cell's RING_EN is clear, TIME and TIME_DIV are 0, every
SLACK is 192000, MODE.DEADLINE is 0, the staging entries are empty, no slot is
requested or cancelled, and ``m_llr_req_o`` has TVALID low. The round robins
of the fetch and of the scheduler start at cell 0.

LLR request port
----------------

In deadline mode the block asks the stream source for each job's LLRs on
``m_llr_req_o``, because the order of the streams is no longer the
submission order. Each transfer is a single beat. TDATA carries the job's tag,
TDEST its cell, and TUSER is 0 for a request and 1 for a cancel.

A request is issued for every accepted job that is neither late nor aborted,
when the job takes its slot, so requests leave in job sequence order. At most
one requested job waits for its stream to begin. Until the first beat of its
stream has been taken, no job that needs a stream moves into the job table,
so no other request is issued. A requested job that is aborted (by an ABORT
write or its deadline) stops waiting at once, because its cancel makes the
source end its stream within 64 beats, and the next request may follow the
cancel.

A cancel carries the tag and cell of the request. It is issued for a requested
job that an ABORT write or its deadline aborts before its stream has ended,
within 20 cycles of the change of TIME that made the job late, or within 8
cycles of the ABORT write. A cancel counts as issued when it is presented
with TVALID high, and both bounds assume that TREADY is high.

The source must follow these rules:

* It sends the streams of requested jobs in request order and sends no beat
  for a job it was not asked for.
* It answers a cancel by ending that job's stream with TLAST within 64 beats
  of the cancel's handshake. If the stream has not begun, it sends one beat
  with TLAST, whose data is ignored.
* Every requested stream ends with exactly one TLAST.

Downlink encoder
----------------

The block also encodes PDSCH transport blocks. Software writes a 64-byte
downlink descriptor into a second ring and writes the downlink doorbell. The
block reads the transport block from system memory, attaches the transport-block
CRC, segments it into code blocks with their CRCs, LDPC-encodes every block,
rate-matches and bit-interleaves it, and writes the G coded bits of the job back
to system memory, followed by a 32-byte completion record in a second completion
ring. Scrambling and modulation are left to the consumer of the coded bits.
Every step follows 3GPP TS 38.212, *Multiplexing and channel coding*, sections
7.2.1 to 7.2.6, with the same segmentation rules and the same CRC type none as
the uplink.

The downlink has its own rings, registers, four job slots and completion order.
It never waits on an uplink job and the uplink never waits on it, apart from
sharing ``m_axi_sys`` (see Downlink system port) and the segmentation engine.
Both directions' descriptor fetches, validations and completions are in their
own ring order, and neither ring imposes an order on the other.

Downlink registers
~~~~~~~~~~~~~~~~~~

The downlink registers are the second APB page, offsets 0x800 to 0xBFF
(PADDR[11:10] equal to 2). Offsets 0x000 to 0x7FF keep the uplink map, and
0xC00 to 0xFFF are the UCI page (see UCI registers). Access rules are those
of the uplink page (two-cycle access, unmapped offsets read 0, PSTRB ignored).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x800
     - DL_ID
     - RO
     - 0x575AD100
     - Block identifier 0x575A, downlink page, version 1.0
   * - 0x804
     - DL_CTRL
     - RW
     - 0
     - [0] RING_EN, [1] CMPL_IE
   * - 0x808
     - DL_STATUS
     - RO
     - 0x4
     - [0] RUNNING (RING_EN and not HALTED), [1] HALTED, [2] IDLE (no downlink
       slot busy), [6:4] number of busy downlink slots
   * - 0x80C
     - DL_RESTART
     - WO
     -
     - Writing 1 to bit 0 clears HALTED and resumes the downlink rings
   * - 0x810
     - DL_DESC_BASE_LO
     - RW
     - 0
     - Descriptor ring base [31:0], bits [5:0] ignored and read as 0
   * - 0x814
     - DL_DESC_BASE_HI
     - RW
     - 0
     - Descriptor ring base [47:32] in [15:0]
   * - 0x818
     - DL_RING_LOG2
     - RW
     - 0
     - [3:0] log2 of the size of both downlink rings, 1 to 12. A value of 0 or
       above 12 is treated as 1 and reads back as written.
   * - 0x81C
     - DL_DESC_TAIL
     - RW
     - 0
     - [15:0] software producer index (doorbell)
   * - 0x820
     - DL_DESC_HEAD
     - RO
     - 0
     - [15:0] index of the next descriptor the block will fetch
   * - 0x824
     - DL_CMPL_BASE_LO
     - RW
     - 0
     - Completion ring base [31:0], bits [4:0] ignored and read as 0
   * - 0x828
     - DL_CMPL_BASE_HI
     - RW
     - 0
     - Completion ring base [47:32] in [15:0]
   * - 0x82C
     - DL_CMPL_HEAD
     - RO
     - 0
     - [15:0] one past the last completion written with OKAY
   * - 0x830
     - DL_CMPL_TAIL
     - RW
     - 0
     - [15:0] software consumer index
   * - 0x840
     - DL_IRQ_STATUS
     - RW1C
     - 0
     - Error causes, see below. Bit 0 is read-only.
   * - 0x844
     - DL_IRQ_ENABLE
     - RW
     - 0
     - Enable per error cause, same bit positions
   * - 0x848
     - DL_FATAL_INDEX
     - RO
     - 0
     - [15:0] ring index of the completion whose write failed
   * - 0x850
     - DL_ABORT
     - WO
     -
     - [15:0] tag, [31] go. Requests an abort of the downlink job holding the tag.
       A write with go 0 is ignored and leaves DL_ABORT_STATUS unchanged.
   * - 0x854
     - DL_ABORT_STATUS
     - RO
     - 0
     - [0] last abort request found its job, [1] it was ignored
   * - 0x870
     - DL_CNT_DONE
     - RO
     - 0
     - Downlink completions written with OKAY
   * - 0x874
     - DL_CNT_REJECTED
     - RO
     - 0
     - Downlink jobs rejected by validation or descriptor error
   * - 0x878
     - DL_CNT_BLOCKS
     - RO
     - 0
     - Code blocks whose coded bits were written

DL_IRQ_STATUS bits:

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Set when
   * - 0
     - CMPL
     - Read-only level: DL_CMPL_HEAD differs from DL_CMPL_TAIL
   * - 1
     - DESC_ERR
     - A downlink descriptor read returned SLVERR or DECERR
   * - 2
     - FATAL
     - A downlink completion write returned an error response, the downlink
       rings are halted
   * - 3
     - PAYLOAD_ERR
     - A downlink job ended with PAYLOAD_ERR. A failed payload beat that an
       abort drops does not set it (see Downlink errors).
   * - 4
     - OUT_ERR
     - A coded-bit write returned an error response
   * - 5
     - REJECT
     - A downlink job was rejected by validation

``irq_o`` is the OR of the uplink condition and the downlink condition, which
is (CMPL and DL_CTRL.CMPL_IE) or (DL_IRQ_STATUS[5:1] and DL_IRQ_ENABLE[5:1])
nonzero.

Downlink rings
~~~~~~~~~~~~~~

The downlink rings follow the rules of the uplink rings with their own
registers. Descriptor *i* is at DL_DESC_BASE + 64 * (i mod size) and its
completion at DL_CMPL_BASE + 32 * (i mod size). There are four downlink job
slots, and job *i* occupies slot *i* mod 4 from fetch until its completion is
written with OKAY. A fetch needs RUNNING, DL_DESC_HEAD different from
DL_DESC_TAIL, a free slot, and DL_DESC_HEAD minus DL_CMPL_TAIL below the ring
size. A completion write error halts the downlink rings only. It sets HALTED and
DL_IRQ_STATUS.FATAL, records the index in DL_FATAL_INDEX, and the same
completion is written again after DL_RESTART. While halted, jobs already
accepted keep reading payload and writing coded bits.

Downlink descriptor
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Bits
     - Field
     - Meaning
   * - 0x00
     - [15:0]
     - TAG
     - Job tag, used by DL_ABORT, unique among the downlink jobs in the table
   * -
     - [17:16]
     - CRC_TYPE
     - 0 CRC24A, 1 CRC16, 2 none, 3 reserved
   * -
     - [18]
     - BG
     - 0 base graph 1, 1 base graph 2
   * -
     - [19]
     - LBRM
     - Limited-buffer rate matching
   * -
     - [22:21]
     - RV
     - Redundancy version 0 to 3
   * -
     - [27:24]
     - QM
     - Modulation order, 1, 2, 4, 6 or 8
   * -
     - [30:28]
     - LAYERS
     - 1 to 4
   * - 0x04
     - [8:0]
     - ZC
     - Lifting size
   * - 0x08
     - [31:0]
     - TBS
     - Transport block size in bits
   * - 0x0C
     - [31:0]
     - G
     - Number of coded bits of the job, all layers
   * - 0x10
     - [31:0]
     - NREF
     - Limited-buffer length, used when LBRM is 1
   * - 0x20
     - [47:0]
     - PAYLOAD_ADDR
     - Transport block in memory, 16-byte aligned
   * - 0x28
     - [47:0]
     - OUT_ADDR
     - Coded-bit buffer, 16-byte aligned
   * - 0x38
     - [63:0]
     - COOKIE
     - Copied to the completion record

Unused bits and offsets are ignored. Address bits [63:48] are ignored.

Downlink validation
~~~~~~~~~~~~~~~~~~~

Segmentation of a downlink job is the uplink's (see Segmentation), computed by
the same engine, and validation applies the uplink's rules with the same codes
and precedence: BAD_CRC_TYPE, BAD_TBS, BAD_ZC (Zc not equal to the derived
value, or above the lane count), BAD_SEG_ALIGN, TOO_MANY_CB, BAD_QM,
BAD_LAYERS, BAD_G, BAD_NCB. Then BAD_ALIGN when PAYLOAD_ADDR or OUT_ADDR is not
16-byte aligned, and DUP_TAG when another downlink job in the table that was not
a descriptor error holds the same TAG. The uplink's iteration, early-termination
and offset rules do not apply. A rejected job reads no payload and writes only
its completion.

Encoding
~~~~~~~~

Payload. The TBS payload bits are read from PAYLOAD_ADDR in the bit order of the
uplink hard-bit output: bit *t* is byte PAYLOAD_ADDR + floor(t / 8), bit
7 - (t mod 8). TBS / 8 bytes are read, in INCR bursts of 16-byte beats that
never cross a 4 KB boundary, in address order.

Transport block and code blocks. The transport-block CRC (CRC24A, CRC16 or none)
is appended to the payload, giving B bits. The B bits are split into C code
blocks of K' bits, each with a CRC24B when C is above 1. Filler bits fill each
block from K' to K and are encoded as zero. Each block is LDPC-encoded into
N = 66 Zc (BG1) or 50 Zc (BG2) bits, of which the first 2 Zc systematic bits
are not transmitted.

Rate matching. Block *r* gets E_r coded bits, with the same E split (the floor
value for the first blocks, the ceiling value for the rest) as the uplink. Its
bits are read from the circular buffer of length Ncb starting at k0 of the RV,
wrapping at Ncb and skipping filler positions, so a block with E_r above the
number of non-filler positions repeats them. The E_r selected bits are then
interleaved over QM rows: selected bit *i* (E_r / QM) + *j* becomes output bit
*i* + *j* QM, for row *i* below QM and *j* below E_r / QM.

Output. The coded bits of block *r* follow those of block *r* - 1 with no gap,
G bits in all. Bit *t* of the job is written to byte OUT_ADDR + floor(t / 8),
bit 7 - (t mod 8). ceil(G / 8) bytes are written, in INCR bursts of 16-byte
beats that never cross a 4 KB boundary. Write strobes are all ones except on the
last beat of the job, where only the bytes up to OUT_ADDR + ceil(G / 8) - 1 are
enabled, and the unused bits of the last byte are zero.

Downlink completion
~~~~~~~~~~~~~~~~~~~

A downlink job's completion is written after every coded-bit write response of
the job. Completion record, 32 bytes:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 0
     - [15:0]
     - TAG (0 for DESC_ERR)
   * -
     - [23:16]
     - Status
   * -
     - [31:24]
     - C (0 for DESC_ERR, BAD_CRC_TYPE and BAD_TBS, otherwise the low 8 bits of
       C)
   * - 1
     - [7:0]
     - BLOCKS_WRITTEN, the number of code blocks whose coded bits were written
   * -
     - [16]
     - ABORT_SEEN, an abort request found the job
   * - 2
     - [31:16]
     - Ring index
   * - 3
     - [31:0]
     - 0
   * - 4, 5
     - [63:0]
     - COOKIE (0 for DESC_ERR)
   * - 6, 7
     - [63:0]
     - 0

Downlink status, highest precedence first: DESC_ERR (0x01), the validation codes,
PAYLOAD_ERR (0x23), ABORTED (0x20), OUTPUT_ERR (0x21), OK (0x00).

Downlink errors
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Descriptor read error
     - No payload read. Completion with DESC_ERR, DL_IRQ_STATUS.DESC_ERR set.
   * - Validation failure
     - No payload read, nothing encoded. Completion with the rule's code,
       DL_IRQ_STATUS.REJECT set.
   * - SLVERR or DECERR on a payload beat
     - A block is encoded and written only if every beat that carries any of
       its bits returned OKAY. The job stops before the first block that
       touches a failed beat (a beat can carry the end of one block and the
       start of the next). Outstanding payload beats are drained. The payload
       reader presents no AR of the job later than two cycles after the R
       handshake of the failed beat at the port, and the register slice of
       ``m_axi_sys`` delays each AR by at least one more cycle. Completion
       with PAYLOAD_ERR and BLOCKS_WRITTEN equal to the blocks before the
       stop.
   * - Write error on coded bits
     - The remaining coded-bit writes of the job are still issued. Completion
       after the last response, with OUTPUT_ERR, BLOCKS_WRITTEN counting every
       block written.
   * - Completion write error
     - The downlink rings halt (see Downlink rings).
   * - DL_ABORT naming a job in the table whose completion has not started
     - The job ends at a block boundary. The abort is taken when the payload
       reader starts a block, so the blocks already handed to rate matching
       and at most the one block being read are written, and no later block.
       At the ports, the blocks written are at least those whose coded-bit
       writes have begun when DL_ABORT is written, and at most one more than
       those whose payload reads have all been issued by then (and at most
       C). The completion carries ABORTED (unless a rejection, DESC_ERR or
       PAYLOAD_ERR takes precedence) with ABORT_SEEN set and BLOCKS_WRITTEN
       as written.

       A job that the payload reader has not started when DL_ABORT is written
       issues no payload read, hands no block to rate matching and writes no
       coded bit. It completes with ABORTED, ABORT_SEEN set and
       BLOCKS_WRITTEN 0. The payload reader takes a job only after every
       payload read of the previous downlink job has returned, so a job
       aborted while an earlier downlink job still has payload reads
       outstanding is such a job.

       When the abort is taken, the payload beats already requested for that
       block and later blocks are drained, and an error response on one of
       them is dropped with them. Such a job ends with ABORTED and
       DL_IRQ_STATUS.PAYLOAD_ERR is not set for it. PAYLOAD_ERR is given only
       for a failed beat that carries bits of a block the reader started
       before the abort was taken. With BLOCKS_WRITTEN = w and f the first
       block that touches a failed beat, f > w gives ABORTED without
       PAYLOAD_ERR. For f = w both PAYLOAD_ERR and ABORTED are legal, and
       DL_IRQ_STATUS.PAYLOAD_ERR is set exactly when the status is
       PAYLOAD_ERR.
   * - DL_ABORT naming a tag not in the downlink table, a job whose
       descriptor read is still outstanding, or a job whose completion is
       being written
     - Ignored. DL_ABORT_STATUS bit 1 set, bit 0 cleared.

When a job stops early, its output is the first BLOCKS_WRITTEN blocks' coded
bits, and bytes past the last of them are not written. The last byte written
holds zeros after the job's last written bit.

Downlink system port
~~~~~~~~~~~~~~~~~~~~

``m_axi_sys`` is shared by eight requesters, each with its own AXI ID, so read
data and write responses return by ID. The uplink and downlink use the five
below, and the UCI path the three of UCI system port:

.. list-table::
   :header-rows: 1

   * - ID
     - Requester
     - Transfers
   * - 0
     - Uplink job queue
     - Descriptor reads
   * - 1
     - Uplink output
     - Hard-bit, report and completion writes
   * - 2
     - Downlink job queue
     - Descriptor reads and completion writes
   * - 3
     - Downlink payload reader
     - Payload reads
   * - 4
     - Downlink rate matcher
     - Coded-bit writes

AR and AW are granted by round robin per burst among the requesters that
present one. W beats follow AW order, and a requester presents AW only when it
can supply every W beat of that burst without waiting (apart from the
completion hold of Output), so W never waits on another requester. Reads of one
ID return in order, and so do write responses of one ID. Transfers of different
requesters are unordered with respect to each other.

Downlink throughput
~~~~~~~~~~~~~~~~~~~

Rate matching produces 16 coded bits per cycle for Zc of 16 and above, except
at Zc 36 with Qm 1, which runs slower. Encoding takes one circulant per cycle
and overlaps the rate matching of the previous block through two codeword
buffers.

UCI decoder
-----------

The block also decodes uplink control information carried on PUSCH with polar
codes, as TS 38.212 sections 6.3.2.2 to 6.3.2.5 define it for payloads of 12
bits and more. The demultiplexer upstream writes the descrambled LLRs of one
UCI part (HARQ-ACK, CSI part 1 or CSI part 2) into system memory. Software
places a 64-byte UCI descriptor in a third ring and writes the UCI doorbell.
The block reads the LLRs, recovers the rate-matched code block or blocks,
decodes them with a CRC-aided successive-cancellation list decoder of list
size 8, writes the payload bits back to memory and then a 32-byte completion
record in a third completion ring. Payloads below 12 bits use the small block
codes and are rejected.

UCI jobs have their own rings, registers, four job slots and completion order.
They never wait on an uplink or downlink job and impose no order on the other
rings. They share only ``m_axi_sys`` (see UCI system port). Every fetched UCI
descriptor, accepted or rejected, gets exactly one completion, in UCI ring
order.

The UCI units sit in wz_top as one subsystem, wz_uci, behind the third APB
page and the three UCI requesters of ``m_axi_sys``.

UCI registers
~~~~~~~~~~~~~

The UCI registers are the third APB page, offsets 0xC00 to 0xFFF (PADDR[11:10]
equal to 3). The downlink page keeps offsets 0x800 to 0xBFF and the uplink page
0x000 to 0x7FF. Access rules are those of the uplink page. The register set is
the downlink page's at offset 0x400 higher, with the DTX threshold at the
uplink's offset within the page and two more counters.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0xC00
     - UCI_ID
     - RO
     - 0x575AC100
     - Block identifier 0x575A, UCI page, version 1.0
   * - 0xC04
     - UCI_CTRL
     - RW
     - 0
     - [0] RING_EN, [1] CMPL_IE
   * - 0xC08
     - UCI_STATUS
     - RO
     - 0x4
     - [0] RUNNING (RING_EN and not HALTED), [1] HALTED, [2] IDLE (no UCI slot
       busy), [6:4] number of busy UCI slots
   * - 0xC0C
     - UCI_RESTART
     - WO
     -
     - Writing 1 to bit 0 clears HALTED and resumes the UCI rings
   * - 0xC10
     - UCI_DESC_BASE_LO
     - RW
     - 0
     - Descriptor ring base [31:0], bits [5:0] ignored and read as 0
   * - 0xC14
     - UCI_DESC_BASE_HI
     - RW
     - 0
     - Descriptor ring base [47:32] in [15:0]
   * - 0xC18
     - UCI_RING_LOG2
     - RW
     - 0
     - [3:0] log2 of the size of both UCI rings, 1 to 12. A value of 0 or
       above 12 is treated as 1 and reads back as written.
   * - 0xC1C
     - UCI_DESC_TAIL
     - RW
     - 0
     - [15:0] software producer index (doorbell)
   * - 0xC20
     - UCI_DESC_HEAD
     - RO
     - 0
     - [15:0] index of the next descriptor the block will fetch
   * - 0xC24
     - UCI_CMPL_BASE_LO
     - RW
     - 0
     - Completion ring base [31:0], bits [4:0] ignored and read as 0
   * - 0xC28
     - UCI_CMPL_BASE_HI
     - RW
     - 0
     - Completion ring base [47:32] in [15:0]
   * - 0xC2C
     - UCI_CMPL_HEAD
     - RO
     - 0
     - [15:0] one past the last completion written with OKAY
   * - 0xC30
     - UCI_CMPL_TAIL
     - RW
     - 0
     - [15:0] software consumer index
   * - 0xC40
     - UCI_IRQ_STATUS
     - RW1C
     - 0
     - Error causes, see below. Bit 0 is read-only.
   * - 0xC44
     - UCI_IRQ_ENABLE
     - RW
     - 0
     - Enable per error cause, same bit positions
   * - 0xC48
     - UCI_FATAL_INDEX
     - RO
     - 0
     - [15:0] ring index of the completion whose write failed
   * - 0xC50
     - UCI_ABORT
     - WO
     -
     - [15:0] tag, [31] go. Requests an abort of every UCI job in the table
       that holds the tag. A write with go 0 is ignored and leaves
       UCI_ABORT_STATUS unchanged.
   * - 0xC54
     - UCI_ABORT_STATUS
     - RO
     - 0
     - [0] last abort request found at least one job, [1] it was ignored
   * - 0xC60
     - UCI_DTX_THRESH
     - RW
     - 0
     - [6:0] mean LLR magnitude in input LSBs (4 per LLR unit) below which
       a segment is DTX, 0 leaves only the all-zero rule
   * - 0xC70
     - UCI_CNT_DONE
     - RO
     - 0
     - UCI completions written with OKAY
   * - 0xC74
     - UCI_CNT_REJECTED
     - RO
     - 0
     - UCI jobs rejected by validation or descriptor error
   * - 0xC78
     - UCI_CNT_BLOCKS
     - RO
     - 0
     - Segments decoded
   * - 0xC7C
     - UCI_CNT_CRC_FAIL
     - RO
     - 0
     - Decoded segments whose chosen path failed its CRC
   * - 0xC80
     - UCI_CNT_DTX
     - RO
     - 0
     - Segments found DTX

Counters are 32 bits and wrap.

UCI_IRQ_STATUS bits:

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Set when
   * - 0
     - CMPL
     - Read-only level: UCI_CMPL_HEAD differs from UCI_CMPL_TAIL
   * - 1
     - DESC_ERR
     - A UCI descriptor read returned SLVERR or DECERR
   * - 2
     - FATAL
     - A UCI completion write returned an error response, the UCI rings are
       halted
   * - 3
     - LLR_ERR
     - An LLR read returned SLVERR or DECERR
   * - 4
     - OUT_ERR
     - A payload write returned an error response
   * - 5
     - REJECT
     - A UCI job was rejected by validation

``irq_o`` is the OR of the uplink, downlink and UCI conditions. The UCI
condition is (CMPL and UCI_CTRL.CMPL_IE) or (UCI_IRQ_STATUS[5:1] and
UCI_IRQ_ENABLE[5:1]) nonzero. DTX and CRC failures are outcomes of a job and
raise no cause.

UCI rings
~~~~~~~~~

The UCI rings follow the rules of the uplink rings with their own registers.
Descriptor *i* is at UCI_DESC_BASE + 64 * (i mod size) and its completion at
UCI_CMPL_BASE + 32 * (i mod size). There are four UCI job slots, and job *i*
occupies slot *i* mod 4 from fetch until its completion is written with OKAY.
A fetch needs RUNNING, UCI_DESC_HEAD different from UCI_DESC_TAIL, a free
slot, and UCI_DESC_HEAD minus UCI_CMPL_TAIL below the ring size. A completion
write error halts the UCI rings only. It sets HALTED and UCI_IRQ_STATUS.FATAL,
records the index in UCI_FATAL_INDEX, and the same completion is written again
after UCI_RESTART. While halted, jobs already accepted keep reading LLRs,
decoding and writing payloads.

UCI descriptor
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Bits
     - Field
     - Meaning
   * - 0x00
     - [15:0]
     - TAG
     - Job tag, used by UCI_ABORT and copied to the completion
   * - 0x04
     - [10:0]
     - A
     - Payload size in bits
   * - 0x08
     - [31:0]
     - E_UCI
     - Number of rate-matched bits of the UCI part, which is the number of
       LLRs in memory
   * - 0x10
     - [47:0]
     - LLR_ADDR
     - LLRs of the part, 16-byte aligned
   * - 0x18
     - [47:0]
     - PAYLOAD_ADDR
     - Payload buffer, 16-byte aligned
   * - 0x38
     - [63:0]
     - COOKIE
     - Copied to the completion record

Unused bits and offsets are ignored. Address bits [63:48] are ignored.

Tags need not be unique. UCI_ABORT acts on every job that holds its tag, so
software that aborts single jobs should use a running sequence number.

UCI code parameters
~~~~~~~~~~~~~~~~~~~

The block derives the code of a job from A and E_UCI alone, with TS 38.212
sections 5.2.1, 5.3.1 and 5.4.1 and the UCI rules of section 6.3.2. Every
ratio is compared by cross-multiplication.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - L
     - 6 (CRC6) for 12 <= A <= 19, 11 (CRC11) for A >= 20
   * - C
     - 2 when A >= 1013, or when A >= 360 and E_UCI >= 1088, otherwise 1
   * - A'
     - ceil(A / C) C. When A' differs from A (A odd with C = 2), one filler bit
       of value 0 leads segment 0 only.
   * - K
     - A' / C + L, the bits of each segment: its A' / C payload bits (filler
       included in segment 0), then the CRC of those bits
   * - E_r
     - floor(E_UCI / C), the same for both segments
   * - n_PC
     - 3 for 12 <= A <= 19, 0 for A >= 20
   * - n_PC^wm
     - 1 when n_PC = 3 and E_r - K + 3 > 192, otherwise 0
   * - n1
     - With m = ceil(log2 E_r): m - 1 when 8 E_r <= 9 * 2^(m - 1) and
       16 K < 9 E_r, otherwise m
   * - n2
     - ceil(log2 (8 K)), from R_min = 1/8
   * - N
     - 2^n with n = max(min(n1, n2, 10), 5)
   * - Mode
     - Repetition when E_r >= N. Otherwise puncturing when 16 K <= 7 E_r,
       else shortening.
   * - T
     - The smallest integer with T (T + 1) / 2 >= E_r, at most 128

The CRCs are those of TS 38.212 section 5.1: g_CRC6(D) = D^6 + D^5 + 1 and
g_CRC11(D) = D^11 + D^10 + D^9 + D^5 + 1. The register starts at zero, bits
enter first bit first and nothing is inverted. A segment's K bits pass when
their remainder is zero.

With C = 2 and E_UCI odd, the last LLR (byte 2 E_r) belongs to no segment and
is not read.

UCI validation
~~~~~~~~~~~~~~

Every fetched UCI descriptor is checked in the order below. The first failing
check gives the job's status. A rejected job reads no LLRs and writes only its
completion.

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - Rejected when
   * - DESC_ERR
     - 0x01
     - The descriptor read returned SLVERR or DECERR
   * - UCI_SMALL_A
     - 0x30
     - A < 12
   * - UCI_BAD_A
     - 0x31
     - A > 1706
   * - UCI_BAD_E
     - 0x32
     - E_UCI is 0, or E_r > 8192
   * - UCI_K_GT_E
     - 0x33
     - K + n_PC > E_r
   * - BAD_ALIGN
     - 0x1E
     - LLR_ADDR or PAYLOAD_ADDR not 16-byte aligned

There is no DUP_TAG rule for UCI jobs.

Code construction
~~~~~~~~~~~~~~~~~

Construction follows TS 38.212 section 5.3.1.2 with the reliability sequence
Q_0^1023 of table 5.3.1.2-1 and the sub-block interleaver pattern P of table
5.4.1.1-1. Q_0^(N-1) is the sequence restricted to indices below N, in
increasing reliability, and J(n) = P(floor(32 n / N)) N / 32 + (n mod N / 32).

* Q_F,tmp is empty for repetition. For puncturing it holds J(n) for n = 0 to
  N - E_r - 1, and also the indices 0 to ceil(3N/4 - E_r/2) - 1 when
  E_r >= 3N/4, otherwise 0 to ceil(9N/16 - E_r/4) - 1. For shortening it
  holds J(n) for n = E_r to N - 1.
* Q_I is the set of the K + n_PC most reliable indices of Q_0^(N-1) that are
  not in Q_F,tmp.
* With n_PC = 3, n_PC - n_PC^wm parity-check bits take the least reliable
  indices of Q_I. With n_PC^wm = 1 the remaining one takes the index of
  minimum row weight 2^popcount(i) among the K most reliable indices of Q_I,
  the most reliable one on a tie.
* Every other index of Q_I is an information index. Every index outside Q_I
  is frozen.

There is no input bit interleaving (I_IL = 0), and the coded-bit interleaver
is on (I_BIL = 1).

Rate recovery
~~~~~~~~~~~~~

LLRs in memory. Each LLR is one signed byte, positive meaning bit 0, at 4 LSBs
per natural LLR unit (the demapper's scaling, upstream of the block). The
scale leaves headroom for the g sums of the upper stages, which at N = 1,024
saturate the decoder's 8 bits and lose decoding gain at twice that scale. A
value of -128 is taken as -127. The byte at LLR_ADDR + r E_r + k is f_k of
segment r, for k from 0 to E_r - 1, where f is the output of the coded-bit
interleaver of TS 38.212 section 5.4.1.3. Segment 1's LLRs follow segment 0's
with no gap.

Triangle. The interleaver writes e_0 to e_(E_r-1) row by row into a triangle
of T rows, row i holding T - i entries, and reads it column by column from row
0 down, skipping entries past e_(E_r-1). The entry in row i and column j holds
e_m with m = i T - i (i - 1) / 2 + j. The block applies the inverse, so each
f_k is taken as the e_m it was read from.

De-selection. e_m belongs to the circular position n = m mod N for
repetition, n = m + N - E_r for puncturing and n = m for shortening. Position
n is the sub-block interleaved y_n, which is the natural-order bit d_J(n).

Accumulation. Each natural position i of the channel buffer holds a 16-bit
signed sum and a written bit, both cleared when the buffer is taken for a
segment. Each e_m is added to the sum of its position d_J(n) at full width
with no saturation and sets its written bit, so the result does not depend on
the order in which repetitions arrive.

Decoder input. Position i enters the decoder as its sum saturated once to
-127 to 127 when it was written. An unwritten position enters as 0, or as
+127 when the segment's mode is shortening. Unwritten positions are the
punctured and shortened ones, since the rest all receive at least one LLR.

DTX. MAG_SUM of a segment is the sum over its E_r LLRs, after the -128 clamp,
of their magnitudes (24 bits). A segment is DTX when MAG_SUM <
UCI_DTX_THRESH E_r, or when MAG_SUM is 0 (every LLR zero) whatever the
threshold. A DTX segment is not decoded, and its payload bits are written as
zeros.

Polar decoding
~~~~~~~~~~~~~~

The decoder is defined bit-exactly. It runs the successive-cancellation
recursion of the encoder d = u G_N, G_N the n-th Kronecker power of
[[1, 0], [1, 1]], over the N decoder input values with list size 8.

LLR arithmetic. Every LLR in the tree is 8-bit signed in -127 to 127. A node
of 2M values a_0 .. a_(M-1), b_0 .. b_(M-1) (first half a, second half b)
gives its first child f(a_j, b_j) and, once the first child's partial sums
x_j are known, its second child g(a_j, b_j, x_j). Its own partial sums are
(x XOR x', x'), x' being the second child's.

* f(a, b) = sign(a) sign(b) min(abs(a), abs(b)), with the sign of 0 taken
  as +.
* g(a, b, u) = sat127(b + (1 - 2u) a), saturated to -127 to 127.
* The hard decision of a leaf LLR l is bit 0 when l >= 0 and bit 1 when
  l < 0.

Path metric. Each path has an unsigned 12-bit metric that saturates at 4095.
At a leaf with LLR l and bit u the metric grows by abs(l) when u differs from
the hard decision of l, and by 0 otherwise. Decoding starts with one active path
in slot 0 with metric 0.

Parity-check register. Each path has 5 bits y0 to y4, zero at the start. At
every index i from 0 to N - 1, frozen ones included, the register first
rotates, (y0, y1, y2, y3, y4) becoming (y1, y2, y3, y4, y0). A parity-check
index then takes u_i = y0. An information index sets y0 to y0 XOR u_i once
u_i is decided. A frozen index takes u_i = 0 and changes nothing else.

Leaves.

* Frozen and parity-check leaves take their value (0, or the path's own y0)
  on every path, and the metric grows when that value disagrees with the
  leaf LLR. There is no selection at these leaves.
* At an information leaf, CRC bits included, every active path p proposes
  candidate 2p with bit 0 and candidate 2p + 1 with bit 1, each with metric
  PM_p plus its penalty, saturated at 4095. The candidates are ranked by
  metric, ties going to the smaller candidate index. The first min(8,
  candidates) survive and take path slots 0, 1, 2 and on in rank order, slot s
  becoming a copy of its candidate's parent path with the new bit.
* After the selection the metric of the rank-0 survivor, m0, is subtracted
  from every survivor (normalization), and the block's metric offset OFS,
  a 12-bit register that starts at 0, becomes min(OFS + m0, 4095).

CRC per path. The K information-index bits of a path, in index order and
without the parity-check bits, are its c_0 to c_(K-1): the segment's payload
(filler first in segment 0) and then its CRC. They enter the path's CRC
register in that order.

Choice of the output path. At the end the active paths are ranked by final
metric, ties going to the smaller slot.

* CRC11: the output is the first path in rank order whose CRC remainder is
  zero. If none has one, the output is the rank-0 path and the segment
  reports a CRC failure.
* CRC6: only the rank-0 path's CRC is checked. The output is the rank-0 path,
  with a CRC failure when its remainder is nonzero.

The segment reports as its metric min(OFS + PM_0, 4095), PM_0 being the final
metric of the rank-0 path. This is the rank-0 path's metric without
normalization, saturated, so a large value marks a noisy or absent
transmission whatever the CRC says.

UCI payload
~~~~~~~~~~~

The payload bits a_0 to a_(A-1) are segment 0's c bits after its filler bit
and before its CRC, followed by segment 1's c bits before its CRC. Segment 0
gives floor(A / 2) bits and segment 1 ceil(A / 2) bits when C = 2, and
segment 0 gives all A bits when C = 1.

Bit *t* is written to byte PAYLOAD_ADDR + floor(t / 8), bit 7 - (t mod 8), so
the first bit is the MSB of the first byte (the uplink hard-bit order).
ceil(A / 8) bytes are written, in INCR bursts of 16-byte beats that never
cross a 4 KB boundary. Write strobes are all ones except on the last beat,
where only the bytes up to PAYLOAD_ADDR + ceil(A / 8) - 1 are enabled. The
unused low bits of the last byte are zero.

A DTX segment contributes zeros. A job that ends early (LLR read error or
abort) writes only the segments before the end. Its completion reports the
number of payload bits written, W, which is 0, floor(A / 2) (C = 2 only)
or A. Then
ceil(W / 8) bytes are written with the strobe rule above applied to W, and
bytes past them are not written. A job with W = 0 writes no payload.

UCI completion
~~~~~~~~~~~~~~

A UCI job's completion is written after every payload write response of the
job. Completion record, 32 bytes:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 0
     - [15:0]
     - TAG (0 for DESC_ERR)
   * -
     - [23:16]
     - Status
   * -
     - [31:24]
     - C (0 for DESC_ERR, UCI_SMALL_A and UCI_BAD_A, otherwise 1 or 2)
   * - 1
     - [0]
     - DTX_0, segment 0 was DTX
   * -
     - [1]
     - DTX_1, segment 1 was DTX
   * -
     - [2]
     - CRC_FAIL_0, segment 0 was decoded and failed its CRC
   * -
     - [3]
     - CRC_FAIL_1, segment 1 was decoded and failed its CRC
   * -
     - [4]
     - LLR_ERR, an LLR read of the job returned SLVERR or DECERR
   * -
     - [5]
     - OUT_ERR, a payload write of the job returned an error response
   * -
     - [6]
     - ABORT_SEEN, an abort request found the job
   * - 2
     - [15:0]
     - Payload bits written, W
   * -
     - [31:16]
     - Ring index
   * - 3
     - [11:0]
     - METRIC_0, reported metric of segment 0
   * -
     - [27:16]
     - METRIC_1, reported metric of segment 1
   * - 4
     - [23:0]
     - MAG_SUM_0 of segment 0
   * - 5
     - [23:0]
     - MAG_SUM_1 of segment 1
   * - 6, 7
     - [63:0]
     - COOKIE (0 for DESC_ERR)

Other bits are 0. Fields of a segment that the job does not have (C = 1) or
did not reach are 0. METRIC is 0 for a segment that was not decoded. MAG_SUM
is given for every segment whose LLRs were all read with OKAY (decoded or
DTX), and is 0 otherwise. A rejected job has every field of words 1 to 5
zero except ABORT_SEEN, which may be set, and the ring index.

UCI status, highest precedence first:

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - Meaning
   * - DESC_ERR
     - 0x01
     - The descriptor read returned an error response
   * - validation codes
     - 0x30 to 0x33, 0x1E
     - See UCI validation
   * - ABORTED
     - 0x20
     - An abort request found the job
   * - UCI_LLR_ERR
     - 0x34
     - An LLR read returned an error response
   * - OUTPUT_ERR
     - 0x21
     - A payload write returned an error response
   * - UCI_DTX
     - 0x35
     - At least one segment was DTX
   * - UCI_CRC_FAIL
     - 0x36
     - At least one decoded segment failed its CRC
   * - OK
     - 0x00
     - Every segment was decoded and passed its CRC

UCI errors
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Descriptor read error
     - No LLR read. Completion with DESC_ERR, UCI_IRQ_STATUS.DESC_ERR set.
   * - Validation failure
     - No LLR read, nothing decoded or written. Completion with the rule's
       code, UCI_IRQ_STATUS.REJECT set.
   * - SLVERR or DECERR on an LLR beat
     - A segment is decoded only if every beat that carries its LLRs returned
       OKAY. The job ends before the first segment with a failed beat (a beat
       can carry the end of segment 0 and the start of segment 1, and then
       both segments count it). Outstanding LLR beats are drained. The LLR
       reader presents no AR of the job later than two cycles after the R
       handshake of the failed beat at the port, and the register slice of
       ``m_axi_sys`` delays each AR by at least one more cycle. The segments
       before it are decoded and written. Completion with UCI_LLR_ERR,
       LLR_ERR set, W as written, UCI_IRQ_STATUS.LLR_ERR set.
   * - MAG_SUM below UCI_DTX_THRESH E_r, or every LLR of a segment zero
     - The segment is not decoded and its payload bits are written as zeros.
       Completion with UCI_DTX (unless a higher status applies), DTX_r set.
   * - No path passes the CRC (CRC11), or the rank-0 path fails it (CRC6)
     - The rank-0 path's payload is written. Completion with UCI_CRC_FAIL
       (unless a higher status applies), CRC_FAIL_r set.
   * - Write error on the payload
     - The remaining payload writes of the job are still issued. Completion
       after the last response, with OUTPUT_ERR, OUT_ERR set and W counting
       every bit written. UCI_IRQ_STATUS.OUT_ERR set.
   * - Completion write error
     - The UCI rings halt (see UCI rings), and the same completion is written
       again after UCI_RESTART.
   * - UCI_ABORT naming a job in the table whose completion has not started
     - The job ends at the next segment boundary. The abort is taken when the
       LLR reader starts a segment. Segments whose reads had started are
       recovered, decoded and written in full, and a segment in decode always
       finishes. A job aborted before its first segment starts reads nothing
       and writes W = 0. One aborted while segment 0 is read or decoded
       writes segment 0 only. One aborted after segment 1 has started writes
       both. With n segments started when UCI_ABORT is written, n or n + 1
       segments (at most C) are written. The completion carries ABORTED
       (unless DESC_ERR or a validation code takes precedence) with
       ABORT_SEEN set and W as written.
   * - UCI_ABORT naming a tag not in the UCI table, or only jobs whose
       descriptor read is still outstanding or whose completion is being
       written
     - Ignored. UCI_ABORT_STATUS bit 1 set, bit 0 cleared.

UCI system port
~~~~~~~~~~~~~~~

The UCI path adds three requesters to ``m_axi_sys``, each with its own AXI ID
after the five of the uplink and downlink:

.. list-table::
   :header-rows: 1

   * - ID
     - Requester
     - Transfers
   * - 5
     - UCI job queue (SYS_ID_UCQ)
     - Descriptor reads and completion writes
   * - 6
     - UCI LLR reader (SYS_ID_POL_SRC)
     - LLR reads
   * - 7
     - UCI payload writer (SYS_ID_POL_OUT)
     - Payload writes

The rules of the Downlink system port hold for all eight requesters. AR and
AW are granted by round robin per burst, W beats follow AW order, and a
requester presents AW only when it can supply every W beat of that burst
without waiting.

LLR reads. Each segment's LLRs are read as the 16-byte beats that hold bytes
LLR_ADDR + r E_r to LLR_ADDR + (r + 1) E_r - 1, in address order, in INCR
bursts that never cross a 4 KB boundary. A beat shared by the two segments is
read once for each. Bytes of a beat outside the segment are ignored.

Every reader of ``m_axi_sys`` (uplink and downlink descriptor fetches, the
downlink payload reader, the UCI descriptor fetch and the LLR reader) issues
an AR only for beats it has room to take, so it never holds RREADY low on the
shared R channel and one reader never blocks another's read data.

UCI throughput
~~~~~~~~~~~~~~

Rate recovery takes at least one LLR per cycle, with no lost cycle at a
column turn or a skipped position of the triangle. Two channel buffers
alternate, so the recovery of segment r + 1 (of the same job or the next)
overlaps the decoding of segment r.

The targets below assume memory that returns read data and write responses
after 100 cycles, and are measured from the job's first descriptor read to
its completion's write response.

* HARQ-ACK, A = 20 and E_UCI = 1,024 (K = 31, N = 256), path idle: within
  4,000 cycles.
* Largest job, A = 1,706 and E_UCI = 16,384 (two segments, E_r = 8,192,
  N = 1,024), path idle: within 24,000 cycles.
* UCI slot: eight UEs, each with HARQ-ACK (A = 20, E_UCI = 1,024), CSI part 1
  (A = 64, E_UCI = 2,048) and CSI part 2 (A = 400, E_UCI = 4,096, two
  segments), 24 jobs. Each UE's CSI part 2 descriptor is submitted 500 cycles
  after its CSI part 1 completion is written. Every completion is written
  within 172,800 cycles of the first UCI descriptor read, with the uplink RV2
  slot and the downlink slot running beside it, and those two still finish
  within 172,800 cycles.

UCI completion time
~~~~~~~~~~~~~~~~~~~

Every UCI job is bounded in time as well. Its first completion write has its
address accepted within T_uci cycles of the later of two events: the job's
descriptor read, and the first OKAY completion write of the UCI job before it.
The bound holds under the memory conditions of the uplink's completion time.

.. code-block:: text

   T_uci = C (E_r + 3 N + 4 (K + n_PC)) + 1000

For a DESC_ERR or rejected UCI job T_uci is 1,000 cycles. Each segment is
charged its LLRs at one per cycle, three cycles per decoder input position
and four per information or parity-check bit. The 1,000 cycles cover the
payload writes, the completion issue and the memory latency of the last
exchanges.

UCI requests that meet
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - UCI_DESC_TAIL written in the cycle the fetch logic compares it
     - The fetch sees the old value and the new descriptors are fetched in
       later cycles. No descriptor is lost or fetched twice.
   * - UCI_ABORT written in the cycle the LLR reader starts a segment of the
       job
     - Either outcome of the UCI errors table is allowed, so that segment is
       written in full or not at all.
   * - Two UCI_ABORT writes for one job
     - The second has the same effect as the first.
   * - UCI_CMPL_TAIL written in the cycle a completion advances
       UCI_CMPL_HEAD
     - Both take effect. UCI_IRQ_STATUS.CMPL follows the new values in the
       next cycle.
   * - UCI_IRQ_STATUS write-one-to-clear in the cycle the same cause is set
       again
     - The cause stays set.
   * - A UCI job fetched while an uplink or downlink job is in progress
     - The UCI job waits for neither. The three rings keep their own order,
       and none of them orders the others.
   * - UCI, uplink and downlink transfers on ``m_axi_sys`` in the same cycle
     - Each channel grants one burst per requester in round robin, so a UCI
       burst waits at most one burst of each other requester that presents
       one. Read data and write responses return by ID, every reader has room
       for the beats it requested, and W follows AW order, so no requester
       stalls another's responses.
   * - A UCI payload write and an uplink hard-bit write to overlapping
       addresses
     - A software error. The order of the two writes is undefined.
   * - UCI completion ring halted by a completion write error
     - Only the UCI rings halt. The uplink and downlink rings continue, and
       accepted UCI jobs keep reading, decoding and writing payloads.


Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - DESC_TAIL written in the cycle the fetch logic compares it
     - The fetch sees the old value and the new descriptors are fetched in later
       cycles. No descriptor is lost or fetched twice.
   * - ABORT naming a job whose completion is being written, a job whose
       descriptor read is still outstanding, or a tag held by no staged job
       and no job in the job table
     - Ignored. ABORT_STATUS bit 1 is set, bit 0 cleared. A job whose
       completion write failed and waits for RESTART counts as being written.
   * - ABORT naming a job that is staged or in the job table
     - The job completes with ABORTED unless its status is already a rejection
       or descriptor error, which keep precedence. ABORT_SEEN is set. Blocks
       already decoded keep their results but the status is ABORTED. A job
       that its deadline aborted before the write may complete with ABORTED
       or DEADLINE.
   * - ABORT write and a deadline reaching the same job in the same cycle
     - The job completes with ABORTED.
   * - Two ABORT writes for one job
     - The second has the same effect as the first.
   * - Completion ring full
     - Cannot happen: fetch is gated on DESC_HEAD - CMPL_TAIL < size.
   * - CMPL_TAIL written in the cycle a completion advances CMPL_HEAD
     - Both take effect. IRQ_STATUS.CMPL follows the new values in the next
       cycle.
   * - HARQ header read of a combine job against a write-back of an earlier job
       with the same HARQ_BASE
     - The read waits until the earlier job has completed.
   * - HARQ write of a job against a write-back of an earlier job with the same
       HARQ_BASE
     - The write waits until the earlier job has completed.
   * - IRQ_STATUS write-one-to-clear in the cycle the same cause is set again
     - The cause stays set.
