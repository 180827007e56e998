import dataclasses
import struct

import numpy as np

from . import polar, scl, uci

BEAT_BYTES = 16
DESC_BYTES = 64
CMPL_BYTES = 32
MASK48 = (1 << 48) - 1
MASK64 = (1 << 64) - 1
A_FIELD_MASK = (1 << 11) - 1
METRIC_MASK = (1 << 12) - 1
MAG_MASK = (1 << 24) - 1

# COMPLETION FLAGS
FLAG_DTX = (1 << 0, 1 << 1)
FLAG_CRC_FAIL = (1 << 2, 1 << 3)
FLAG_LLR_ERR = 1 << 4
FLAG_OUT_ERR = 1 << 5
FLAG_ABORT_SEEN = 1 << 6

# UCI_IRQ_STATUS CAUSES
IRQ_DESC_ERR = 1 << 1
IRQ_FATAL = 1 << 2
IRQ_LLR_ERR = 1 << 3
IRQ_OUT_ERR = 1 << 4
IRQ_REJECT = 1 << 5


@dataclasses.dataclass
class UciDescriptor:
    tag: int = 0
    a: int = 0
    e_uci: int = 0
    llr_addr: int = 0
    payload_addr: int = 0
    cookie: int = 0

    def pack(self):
        return struct.pack(
            "<4I4Q2Q",
            self.tag & 0xFFFF,
            self.a & A_FIELD_MASK,
            self.e_uci & 0xFFFFFFFF,
            0,
            self.llr_addr & MASK48,
            self.payload_addr & MASK48,
            0,
            0,
            0,
            self.cookie & MASK64,
        )

    @classmethod
    def unpack(cls, data):
        """Fields as the block reads them, unused bits ignored."""
        if len(data) != DESC_BYTES:
            raise ValueError(f"{len(data)} descriptor bytes")
        tag, a, e_uci, _ = struct.unpack_from("<4I", data, 0x00)
        llr_addr, payload_addr = struct.unpack_from("<2Q", data, 0x10)
        (cookie,) = struct.unpack_from("<Q", data, 0x38)
        return cls(tag & 0xFFFF, a & A_FIELD_MASK, e_uci, llr_addr & MASK48, payload_addr & MASK48, cookie)


@dataclasses.dataclass
class UciEvents:
    """What happens to one job.

    llr_error_beats: beat indices from LLR_ADDR whose reads return SLVERR or
    DECERR. out_error_beats: beat indices from PAYLOAD_ADDR whose write fails.
    abort_before: an abort request found the job and is taken when the LLR
    reader would start this segment (C or more: after the last segment has
    started). For a rejected job it only sets ABORT_SEEN.
    """

    desc_err: bool = False
    llr_error_beats: tuple = ()
    out_error_beats: tuple = ()
    abort_before: int = None
    cmpl_write_error: bool = False


@dataclasses.dataclass
class Segment:
    recovery: polar.Recovery
    dtx: bool
    result: object = None  # scl.Result of a decoded segment

    @property
    def crc_fail(self):
        return self.result is not None and not self.result.crc_ok


@dataclasses.dataclass
class UciResult:
    index: int
    status: int
    c_field: int = 0
    flags: int = 0
    bits_written: int = 0
    metrics: tuple = (0, 0)
    mag_sums: tuple = (0, 0)
    code: object = None  # uci.Code of an accepted job
    segments: list = dataclasses.field(default_factory=list)  # segments read in full
    payload_bits: np.ndarray = None  # a_0 .. a_(W-1)
    payload: bytes = b""  # bytes written at PAYLOAD_ADDR
    llr_beats: int = 0  # beat reads, a shared beat once per segment, at most this many after a read error
    record: bytes = b""
    halted: bool = False  # the first completion write fails, rewritten after UCI_RESTART
    irq: int = 0  # UCI_IRQ_STATUS causes set by the job
    counted: dict = dataclasses.field(default_factory=dict)  # increments of UCI_CNT_REJECTED, _BLOCKS, _CRC_FAIL, _DTX


def completion(tag, status, c_field, flags, bits_written, ring_index, metrics, mag_sums, cookie):
    words = (
        (tag & 0xFFFF) | (status & 0xFF) << 16 | (c_field & 0xFF) << 24,
        flags,
        (bits_written & 0xFFFF) | (ring_index & 0xFFFF) << 16,
        (metrics[0] & METRIC_MASK) | (metrics[1] & METRIC_MASK) << 16,
        mag_sums[0] & MAG_MASK,
        mag_sums[1] & MAG_MASK,
    )
    return struct.pack("<6IQ", *words, cookie & MASK64)


def segment_beats(code, r):
    """First and last beat, from LLR_ADDR, that carry segment r's LLRs."""
    first = r * code.e_r
    return first // BEAT_BYTES, (first + code.e_r - 1) // BEAT_BYTES


def llr_stop(code, error_beats):
    """First segment with a failed beat, or None."""
    for r in range(code.c):
        low, high = segment_beats(code, r)
        if any(low <= beat <= high for beat in error_beats):
            return r
    return None


def run_job(index, desc, llr_memory, dtx_threshold=0, events=None):
    """Expected outcome of one UCI job.

    desc: UciDescriptor, or the 64 descriptor bytes. llr_memory: the bytes
    from LLR_ADDR on (at least C E_r of them when every segment is read).
    dtx_threshold: UCI_DTX_THRESH[6:0].
    """
    events = events or UciEvents()
    if not isinstance(desc, UciDescriptor):
        desc = UciDescriptor.unpack(bytes(desc))
    aborted = events.abort_before is not None
    counted = {"rejected": 0, "blocks": 0, "crc_fail": 0, "dtx": 0}

    # DESCRIPTOR READ ERROR
    if events.desc_err:
        flags = FLAG_ABORT_SEEN if aborted else 0
        counted["rejected"] = 1
        res = UciResult(index=index, status=uci.ST_DESC_ERR, flags=flags, irq=IRQ_DESC_ERR, counted=counted)
        res.payload_bits = np.zeros(0, dtype=np.uint8)
        res.record = completion(0, uci.ST_DESC_ERR, 0, flags, 0, index, (0, 0), (0, 0), 0)
        return _finish(res, events)

    # VALIDATION
    status, code = uci.validate(desc.a, desc.e_uci, desc.llr_addr, desc.payload_addr)
    small = status in (uci.ST_UCI_SMALL_A, uci.ST_UCI_BAD_A)
    c_field = 0 if small else uci.segments(desc.a, desc.e_uci)
    if status != uci.ST_OK:
        flags = FLAG_ABORT_SEEN if aborted else 0
        counted["rejected"] = 1
        res = UciResult(index=index, status=status, c_field=c_field, flags=flags, irq=IRQ_REJECT, counted=counted)
        res.payload_bits = np.zeros(0, dtype=np.uint8)
        res.record = completion(desc.tag, status, c_field, flags, 0, index, (0, 0), (0, 0), desc.cookie)
        return _finish(res, events)

    # SEGMENTS READ AND DECODED
    end = code.c
    if aborted:
        end = min(end, events.abort_before)
    stop = llr_stop(code, events.llr_error_beats)
    llr_err = stop is not None and stop < end
    if llr_err:
        end = stop
    kinds = polar.construct(code)
    memory = np.frombuffer(bytes(llr_memory), dtype=np.uint8).astype(np.int64)
    segments = []
    for r in range(end):
        recovery = polar.Recovery(memory[r * code.e_r : (r + 1) * code.e_r], code)
        segment = Segment(recovery=recovery, dtx=recovery.dtx(dtx_threshold))
        if not segment.dtx:
            segment.result = scl.decode(recovery.llr, kinds, code.crc_name)
        segments.append(segment)

    # Reads stop at the failed segment's last beat at the latest, and the
    # segments after it are never started.
    started = min(code.c, events.abort_before) if aborted else code.c
    if llr_err:
        started = stop + 1
    beats = sum(segment_beats(code, r)[1] - segment_beats(code, r)[0] + 1 for r in range(started))

    # PAYLOAD
    payload_bits = uci.payload_of(segments, code, end)
    written = len(payload_bits)
    payload = uci.pack(payload_bits)
    write_beats = -(-len(payload) // BEAT_BYTES)
    out_err = any(0 <= beat < write_beats for beat in events.out_error_beats)

    # COMPLETION
    flags = 0
    metrics = [0, 0]
    mag_sums = [0, 0]
    for r, segment in enumerate(segments):
        mag_sums[r] = segment.recovery.mag_sum
        if segment.dtx:
            flags |= FLAG_DTX[r]
            counted["dtx"] += 1
            continue
        counted["blocks"] += 1
        metrics[r] = int(segment.result.metric)
        if segment.crc_fail:
            flags |= FLAG_CRC_FAIL[r]
            counted["crc_fail"] += 1
    irq = 0
    if llr_err:
        flags |= FLAG_LLR_ERR
        irq |= IRQ_LLR_ERR
    if out_err:
        flags |= FLAG_OUT_ERR
        irq |= IRQ_OUT_ERR
    if aborted:
        flags |= FLAG_ABORT_SEEN
        status = uci.ST_ABORTED
    elif llr_err:
        status = uci.ST_UCI_LLR_ERR
    elif out_err:
        status = uci.ST_OUTPUT_ERR
    elif flags & (FLAG_DTX[0] | FLAG_DTX[1]):
        status = uci.ST_UCI_DTX
    elif flags & (FLAG_CRC_FAIL[0] | FLAG_CRC_FAIL[1]):
        status = uci.ST_UCI_CRC_FAIL
    else:
        status = uci.ST_OK
    res = UciResult(
        index=index,
        status=status,
        c_field=c_field,
        flags=flags,
        bits_written=written,
        metrics=tuple(metrics),
        mag_sums=tuple(mag_sums),
        code=code,
        segments=segments,
        payload_bits=payload_bits,
        payload=payload,
        llr_beats=beats,
        irq=irq,
        counted=counted,
    )
    res.record = completion(desc.tag, status, c_field, flags, written, index, metrics, mag_sums, desc.cookie)
    return _finish(res, events)


def _finish(res, events):
    if events.cmpl_write_error:
        res.halted = True
        res.irq |= IRQ_FATAL
    return res


def run(descriptors, llr_memories, dtx_threshold=0, events=None):
    """Jobs of one UCI ring in order. Job i has ring index i mod 2^16, and no
    job depends on another (there is no DUP_TAG rule for UCI)."""
    events = events or {}
    return [
        run_job(index & 0xFFFF, desc, llr_memories[index], dtx_threshold, events.get(index, UciEvents()))
        for index, desc in enumerate(descriptors)
    ]
