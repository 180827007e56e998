import dataclasses
import struct

import numpy as np

from . import ldpc, rm, seg, tables, tx

# DOWNLINK STATUS
ST_PAYLOAD_ERR = 0x23

DL_SLOTS = 4
BEAT_BYTES = 16
CMPL_BYTES = 32
DESC_BYTES = 64
MASK48 = (1 << 48) - 1


@dataclasses.dataclass
class DlDescriptor:
    tag: int = 0
    crc_type: int = seg.CRC_24A
    bg2: int = 0
    lbrm: int = 0
    rv: int = 0
    qm: int = 2
    layers: int = 1
    zc: int = 384
    tbs: int = 0
    g: int = 0
    nref: int = 0
    payload_addr: int = 0
    out_addr: int = 0
    cookie: int = 0

    def pack(self):
        word0 = (
            (self.tag & 0xFFFF)
            | (self.crc_type & 3) << 16
            | (self.bg2 & 1) << 18
            | (self.lbrm & 1) << 19
            | (self.rv & 3) << 21
            | (self.qm & 0xF) << 24
            | (self.layers & 7) << 28
        )
        return struct.pack(
            "<8I4Q",
            word0,
            self.zc & 0x1FF,
            self.tbs & 0xFFFFFFFF,
            self.g & 0xFFFFFFFF,
            self.nref & 0xFFFFFFFF,
            0,
            0,
            0,
            self.payload_addr & MASK48,
            self.out_addr & MASK48,
            0,
            self.cookie & ((1 << 64) - 1),
        )


# VALIDATION


def validate(desc, lanes=tables.MAX_LANES, tags_in_table=()):
    """Return (status, Segmentation or None, C for the completion record)."""
    # The uplink rules up to BAD_NCB apply unchanged. The decoder fields are given
    # legal values so that only the downlink address and tag rules follow.
    shared = seg.Descriptor(
        tag=desc.tag,
        crc_type=desc.crc_type,
        bg2=desc.bg2,
        lbrm=desc.lbrm,
        rv=desc.rv,
        qm=desc.qm,
        layers=desc.layers,
        zc=desc.zc,
        max_iter=1,
        et_mode=seg.ET_OFF,
        offset=0,
        tbs=desc.tbs,
        g=desc.g,
        nref=desc.nref,
    )
    status, sg, c_field = seg.validate(shared, lanes)
    if status != seg.ST_OK:
        return status, None, c_field
    if (desc.payload_addr & MASK48) % BEAT_BYTES or (desc.out_addr & MASK48) % BEAT_BYTES:
        return seg.ST_BAD_ALIGN, None, c_field
    if desc.tag in tags_in_table:
        return seg.ST_DUP_TAG, None, c_field
    return seg.ST_OK, sg, c_field


# ENCODING


def payload_bits(payload, tbs):
    """TB bits from payload bytes, MSB of the first byte first."""
    data = np.frombuffer(bytes(payload[: tbs // 8]), dtype=np.uint8)
    return np.unpackbits(data)


def block_payload_range(sg, tbs, r):
    """Payload bits [start, end) carried by block r. The TB CRC is not read from memory."""
    per_block = sg.kp - sg.l_cb
    start = r * per_block
    return min(start, tbs), min(start + per_block, tbs)


def block_beats(sg, tbs, r):
    """First and last payload beat (from PAYLOAD_ADDR) holding a bit of block r, or None."""
    start, end = block_payload_range(sg, tbs, r)
    if start >= end:
        return None
    return start // (8 * BEAT_BYTES), (end - 1) // (8 * BEAT_BYTES)


def payload_beats(tbs):
    return -(-tbs // (8 * BEAT_BYTES))


def block_codeword(block, bg2, zc):
    """Codeword columns (columns x Zc) of one block, filler encoded as zero."""
    return ldpc.encode(block, bg2, zc)


def rate_match_block(cw, desc, sg, e):
    """E_r output bits of one block from its codeword, in interleaved order."""
    fs, fe = sg.filler_range()
    buffer = cw.reshape(-1)[2 * sg.zc :]
    return rm.rate_match(buffer, e, desc.qm, sg.k0, sg.ncb, fs, fe)


def encode_job(desc, sg, payload):
    """Coded bits of every block of an accepted job, one array of E_r bits per block."""
    bits = payload_bits(payload, desc.tbs)
    blocks = tx.code_blocks(bits, desc.crc_type, sg)
    return [rate_match_block(block_codeword(b, desc.bg2, sg.zc), desc, sg, e) for b, e in zip(blocks, sg.e)]


def pack_bits(bits):
    """Output bytes, bit t at byte t / 8 bit 7 - t mod 8, zero tail."""
    return np.packbits(np.asarray(bits, dtype=np.uint8)).tobytes()


# COMPLETION


def completion(tag, status, c_field, blocks_written, abort_seen, ring_index, cookie):
    word0 = (tag & 0xFFFF) | (status & 0xFF) << 16 | (c_field & 0xFF) << 24
    word1 = (blocks_written & 0xFF) | (1 if abort_seen else 0) << 16
    word2 = (ring_index & 0xFFFF) << 16
    return struct.pack("<4IQ2I", word0, word1, word2, 0, cookie & ((1 << 64) - 1), 0, 0)


@dataclasses.dataclass
class DlEvents:
    """What happens to one job. payload_errors holds payload beat indices (from
    PAYLOAD_ADDR) answered with an error. out_error_addr is a coded-bit address whose
    write burst fails. abort_before is the block before which an abort ends the job.
    With abort_window the block being read when the abort is written may finish too.
    abort_queued marks a job aborted before the payload reader took it, which reads
    nothing."""

    desc_err: bool = False
    payload_errors: tuple = ()
    out_error_addr: int = None
    abort_before: int = None
    abort_window: bool = False
    abort_queued: bool = False
    cmpl_write_error: bool = False


@dataclasses.dataclass
class DlResult:
    index: int
    status: int = seg.ST_OK
    c_field: int = 0
    blocks_written: int = 0
    abort_seen: bool = False
    block_bits: list = dataclasses.field(default_factory=list)  # E_r coded bits of every block
    block_ends: list = dataclasses.field(default_factory=list)  # cumulative bit count after block r
    coded: bytes = b""  # bytes written at OUT_ADDR
    record: bytes = b""
    halted: bool = False  # first completion write fails, rewritten after DL_RESTART
    payload_read: bool = False
    outcomes: list = dataclasses.field(default_factory=list)  # legal (BLOCKS_WRITTEN, status) pairs


def abort_outcomes(c, stop, abort_before, window):
    """Legal (BLOCKS_WRITTEN, status) pairs of an aborted job, nominal first. stop is the
    first block touching a failed payload beat, or None. A failed beat of a block the
    reader had not started when the abort was taken is drained with the rest, so
    PAYLOAD_ERR is only legal when the job stopped right before that block."""
    low = abort_before
    high = min(c, abort_before + (1 if window else 0))
    if stop is not None:
        low = min(low, stop)
        high = min(high, stop)
    outcomes = []
    for written in range(low, high + 1):
        if written == stop:
            outcomes.append((written, ST_PAYLOAD_ERR))
        outcomes.append((written, seg.ST_ABORTED))
    return outcomes


def payload_stop(sg, tbs, failed_beats):
    """Index of the first block that touches a failed beat, or None."""
    if not failed_beats:
        return None
    for r in range(sg.c):
        span = block_beats(sg, tbs, r)
        if span and any(span[0] <= b <= span[1] for b in failed_beats):
            return r
    return None


def run_job(index, desc, payload, events=None, tags_in_table=(), lanes=tables.MAX_LANES):
    events = events or DlEvents()
    res = DlResult(index=index)
    if events.desc_err:
        res.status = seg.ST_DESC_ERR
        res.record = completion(0, seg.ST_DESC_ERR, 0, 0, False, index, 0)
        res.halted = events.cmpl_write_error
        return res

    status, sg, c_field = validate(desc, lanes, tags_in_table)
    res.status = status
    res.c_field = c_field
    aborted = events.abort_before is not None
    res.abort_seen = aborted
    if status == seg.ST_OK:
        res.payload_read = not (aborted and events.abort_queued)
        res.block_bits = encode_job(desc, sg, payload)
        res.block_ends = np.cumsum([len(b) for b in res.block_bits]).tolist()
        stop = payload_stop(sg, desc.tbs, events.payload_errors) if res.payload_read else None
        if aborted:
            res.outcomes = abort_outcomes(sg.c, stop, events.abort_before, events.abort_window)
        elif stop is not None:
            res.outcomes = [(stop, ST_PAYLOAD_ERR)]
        else:
            res.outcomes = [(sg.c, seg.ST_OK)]
        written, res.status = res.outcomes[0]
        res.blocks_written = written
        res.coded = pack_bits(np.concatenate(res.block_bits[:written])) if written else b""
        if events.out_error_addr is not None:
            hit = desc.out_addr <= events.out_error_addr < desc.out_addr + len(res.coded)
            if hit and res.status == seg.ST_OK:
                res.status = seg.ST_OUTPUT_ERR
    res.record = completion(desc.tag, res.status, res.c_field, res.blocks_written, res.abort_seen, index, desc.cookie)
    res.halted = events.cmpl_write_error
    return res


def run(descriptors, payloads, events=None, lanes=tables.MAX_LANES):
    """Model a downlink run. DUP_TAG compares against the previous DL_SLOTS - 1 jobs
    that were not descriptor errors, which assumes they are still in the table."""
    events = events or {}
    results = []
    for index, desc in enumerate(descriptors):
        ev = events.get(index, DlEvents())
        earlier = [
            descriptors[j].tag
            for j in range(max(0, index - DL_SLOTS + 1), index)
            if not events.get(j, DlEvents()).desc_err
        ]
        results.append(run_job(index, desc, payloads[index], ev, earlier, lanes))
    return results
