import collections
import dataclasses
import struct

import numpy as np

from . import crc, harq, ldpc, rm, scramble, seg, tables

# Job flags
JF_TRUNCATED = 1 << 0
JF_OVERRUN = 1 << 1
JF_TIMEOUT = 1 << 2
JF_DTX = 1 << 3
JF_PRIOR_ABSENT = 1 << 4
JF_HARQ_INTEGRITY = 1 << 5
JF_HARQ_WR_ERR = 1 << 6
JF_NO_DATA = 1 << 7
JF_TB_CRC_OK = 1 << 8
JF_ABORT_SEEN = 1 << 9

# Block flags
BF_DTX = 1 << 0
BF_ABORTED = 1 << 1
BF_PRIOR_ABSENT = 1 << 2
BF_HARQ_INTEGRITY = 1 << 3
BF_HARQ_WR_ERR = 1 << 4
BF_NO_DATA = 1 << 5
BF_TRUNCATED = 1 << 6
BF_NOT_DECODED = 1 << 7

BEAT_LLRS = 16
MASK_NO_ITERATIONS = 0xC0  # ITERATIONS sits in bits [5:0] of report byte 0 and completion byte 6
JOB_SLOTS = 8
RECENT_TAGS = 8
TAIL_GUARD = 1 << 20  # drop and discard cycles that close the current job

# Completion-time bound, interface specification section "Completion time"
ROW_OVERHEAD = 7
DECISION_DRAIN = 36
READOUT_LATENCY = 16
SETUP_CYCLES = 8
CRC_BITS_PER_CYCLE = 128
FIXED_DRAIN = 1000
BOUND_LATENCY = 100  # memory latency up to which the bound holds


@dataclasses.dataclass
class Beat:
    tuser: int
    tlast: int
    data: bytes  # 16 bytes, lane 0 first
    # The beat reaches the block after its job's completion record was formed,
    # so an overrun it shows is reported on no job.
    after_completion: bool = False
    # Jobs that the inactivity timeout closes one after another while the source stalls
    # before this beat. The test makes the stall longer than TIMEOUT for each of them.
    timeouts_before: int = 0


@dataclasses.dataclass
class Config:
    desc_base: int = 0x1000_0000
    cmpl_base: int = 0x1100_0000
    ring_log2: int = 4
    dtx_thresh: int = 0
    timeout: int = 0
    lanes: int = 384


class Memory:
    """Sparse byte memory with a record of the ranges the block writes."""

    def __init__(self):
        self.data = {}
        self.written = {}  # address -> length, per write
        self.headers = set()  # HARQ header addresses
        self.unchecked = []  # (addr, length) written through a faulted burst
        self.checked_length = {}  # address -> bytes to compare, when fewer than written
        self.masks = {}  # address -> bits of that byte to compare

    def write(self, addr, payload, record=True):
        for offset, value in enumerate(payload):
            self.data[addr + offset] = value
        if record:
            self.written[addr] = max(self.written.get(addr, 0), len(payload))

    def read(self, addr, length):
        return bytes(self.data.get(addr + offset, 0) for offset in range(length))


class FaultSet:
    """Error responses armed for the first access of a burst holding an address."""

    def __init__(self, faults):
        self.pending = list(faults)

    def hit(self, port, addr, length):
        for fault in self.pending:
            kind, where = fault
            if kind == port and addr <= where < addr + length:
                self.pending.remove(fault)
                return True
        return False


@dataclasses.dataclass
class JobAbort:
    """An abort that finds its job. cut_beats is the number of the job's own beats
    taken before the abort lands, or None when the job has already closed at the stream."""

    cut_beats: int = None


@dataclasses.dataclass
class JobResult:
    index: int
    status: int = seg.ST_OK
    c_field: int = 0
    flags: int = 0
    max_iterations: int = 0
    failed_blocks: int = 0
    reports: list = dataclasses.field(default_factory=list)
    hard_bytes: bytes = b""
    harq_writes: list = dataclasses.field(default_factory=list)  # (addr, length)
    out_error: bool = False
    masked_iterations: bool = False  # ITERATIONS depends on when the abort reached an engine


# STREAM POLICING


@dataclasses.dataclass
class StreamState:
    llrs: np.ndarray
    received: np.ndarray
    count: int = 0
    closed: bool = False
    truncated: bool = False
    overrun: bool = False
    timed_out: bool = False


def police(jobs, beats, timeout, cuts=None):
    """Split the stream into per-job LLRs following the policing rules.

    jobs holds (tag, kind, g) with kind 'accepted', 'rejected' or 'silent' (DUP_TAG
    and descriptor errors, which take no beats). cuts maps a job index to the number
    of its own beats after which an abort closes it.

    The inactivity timeout closes a job at a stall marked on a beat and once the stream has
    ended. Dropped and discarded beats neither advance nor restart it. They advance the tail
    guard instead, one beat per cycle, which closes the current job at TAIL_GUARD.
    """
    cuts = cuts or {}
    states = []
    for _, kind, g in jobs:
        length = g if kind == "accepted" else 0
        states.append(StreamState(np.zeros(length, dtype=np.int32), np.zeros(length, dtype=bool)))
    recent = collections.deque(maxlen=RECENT_TAGS)
    current = 0
    discard = None  # job that got its G LLRs without TLAST
    dropped = {"recent": 0, "stray": 0}
    taken = [0] * len(jobs)  # beats consumed per job
    guard = {"job": None, "cycles": 0}  # tail guard of the current job

    # A job that takes no beats (DUP_TAG, DESC_ERR) takes its place among the recent jobs but
    # enters no tag, and no later beat is claimed by it.
    def close(index, truncated):
        st = states[index]
        st.closed = True
        if truncated and jobs[index][1] == "accepted" and st.count < len(st.llrs):
            st.truncated = True
        recent.append(None if jobs[index][1] == "silent" else jobs[index][0])

    # Rule 2 looks at every later job in the job table. The oldest job that cannot yet have
    # left the table is the first accepted job at or after the current one, since a rejected
    # job completes without waiting for its stream, so the table can reach seven jobs past it.
    def table_end(index):
        while index < len(jobs) and jobs[index][1] != "accepted":
            index += 1
        return min(index + JOB_SLOTS, len(jobs))

    def advance():
        nonlocal current
        while current < len(jobs):
            if jobs[current][1] == "silent":
                close(current, False)
            elif current in cuts and taken[current] >= cuts[current]:
                close(current, True)
            else:
                break
            current += 1

    def time_out():
        nonlocal current
        if not timeout:
            raise ValueError(f"job {current} never closes at the stream and TIMEOUT is 0")
        states[current].timed_out = jobs[current][1] == "accepted"
        close(current, True)
        current += 1
        advance()

    def drop_cycle():
        if current >= len(jobs) or not timeout:
            return
        if guard["job"] != current:
            guard["job"], guard["cycles"] = current, 0
        guard["cycles"] += 1
        if guard["cycles"] >= TAIL_GUARD:
            time_out()

    def consume(index, beat):
        nonlocal current, discard
        tag, kind, g = jobs[index]
        st = states[index]
        taken[index] += 1
        guard["job"], guard["cycles"] = index, 0
        if kind == "accepted":
            take = min(BEAT_LLRS, g - st.count)
            lanes = np.frombuffer(beat.data, dtype=np.int8)[:take].astype(np.int32)
            st.llrs[st.count : st.count + take] = lanes
            st.received[st.count : st.count + take] = True
            st.count += take
            if st.count == g:
                current = index + 1
                st.closed = True
                if not beat.tlast:
                    discard = index
                recent.append(tag)
                return
        if beat.tlast:
            close(index, True)
            current = index + 1

    for beat in beats:
        advance()
        for _ in range(beat.timeouts_before):
            if current < len(jobs):
                time_out()
        if discard is not None:
            if beat.tuser == jobs[discard][0]:
                if not beat.after_completion:
                    states[discard].overrun = True
                if beat.tlast:
                    discard = None
                drop_cycle()
                continue
            discard = None

        if current < len(jobs) and beat.tuser == jobs[current][0]:
            consume(current, beat)
            advance()
            continue
        later = [
            j
            for j in range(current + 1, table_end(current))
            if jobs[j][1] != "silent" and jobs[j][0] == beat.tuser
        ]
        if later:
            for j in range(current, later[0]):
                close(j, True)
            current = later[0]
            consume(current, beat)
            advance()
            continue
        if beat.tuser in recent:
            dropped["recent"] += 1
            drop_cycle()
            continue
        if current >= len(jobs):
            raise ValueError("beat offered with no job current, the stream would stall")
        dropped["stray"] += 1
        drop_cycle()

    advance()
    while current < len(jobs):
        time_out()
    return states, dropped


# DATA PATH


def decode_job(desc, sg, stream, cfg, mem, faults, result, aborted=False):
    llrs = scramble.condition(stream.llrs, desc.c_init, stream.received, not desc.descr_off)
    fs, fe = sg.filler_range()
    blocks_hard = []
    start = 0
    passed_all = True
    for r, e in enumerate(sg.e):
        block_llrs = llrs[start : start + e]
        received = stream.received[start : start + e]
        start += e

        # Blocks the abort reached before any of their LLRs are empty markers.
        # A combine marker reads its prior for the flags and writes nothing. A failed
        # header-only write of a flush marker flags it as any other HARQ write does.
        if aborted and not received.any():
            marker = BF_ABORTED | BF_NOT_DECODED
            if desc.combine:
                usable, integrity, _, _ = read_prior(desc, sg, r, mem, faults)
                marker |= prior_flags(usable, integrity)
            elif write_header(desc, sg, r, 0, 0, mem, faults, result):
                marker |= BF_HARQ_WR_ERR
            blocks_hard.append(np.zeros(sg.kp - sg.l_cb, dtype=np.uint8))
            result.reports.append(report(0, 0, 0, marker, r, 0, 0, e, False))
            passed_all = False
            continue

        flags = 0
        mags = np.abs(block_llrs)
        sat_cnt = int(np.count_nonzero(mags == 127))
        mag_sum = int(mags.sum())
        if not received.all():
            flags |= BF_TRUNCATED
        dtx = cfg.dtx_thresh != 0 and mag_sum < cfg.dtx_thresh * e
        if dtx:
            flags |= BF_DTX

        image = harq.image_base(desc.harq_base, r)
        prior = np.zeros(sg.ncb, dtype=np.int32)
        prior_bitmap = 0
        integrity = False
        if desc.combine:
            usable, integrity, prior, prior_bitmap = read_prior(desc, sg, r, mem, faults)
            flags |= prior_flags(usable, integrity)

        # A combine DTX block keeps its image, usable or not
        if dtx:
            if not desc.combine and write_header(desc, sg, r, 0, 0, mem, faults, result):
                flags |= BF_HARQ_WR_ERR
            blocks_hard.append(np.zeros(sg.kp - sg.l_cb, dtype=np.uint8))
            result.reports.append(report(0, 0, 0, flags | BF_NOT_DECODED, r, sat_cnt, mag_sum, e, False))
            passed_all = False
            continue

        soft, touched = rm.recover(block_llrs, prior, desc.qm, sg.k0, sg.ncb, fs, fe, sg.zc)
        has_data = touched | prior_bitmap

        if integrity:
            if write_header(desc, sg, r, 0, 0, mem, faults, result):
                flags |= BF_HARQ_WR_ERR
        else:
            wr_err = write_header(desc, sg, r, 0, 0, mem, faults, result)
            for j in range(66):
                if (touched >> j) & 1:
                    values = soft[j * sg.zc : (j + 1) * sg.zc]
                    values = np.pad(values, (0, sg.zc - len(values)))
                    line = harq.pack_line(values, sg.zc, desc.harq_id, r, j)
                    wr_err |= write_harq(image + harq.line_offset(j), line, mem, faults, result)
            if wr_err:
                write_header(desc, sg, r, 0, 0, mem, faults, result)
                flags |= BF_HARQ_WR_ERR
            else:
                wr_err = write_header(desc, sg, r, 1, prior_bitmap | touched, mem, faults, result)
                if wr_err:
                    flags |= BF_HARQ_WR_ERR

        # A block with LLRs still goes through rate recovery and write-back, but the
        # engine stops it. Only a block that was complete before the abort can have
        # run iterations, and how many depends on timing.
        if aborted:
            blocks_hard.append(np.zeros(sg.kp - sg.l_cb, dtype=np.uint8))
            flags |= BF_ABORTED | BF_NOT_DECODED
            result.reports.append(report(0, 0, 0, flags, r, sat_cnt, mag_sum, e, False, has_data))
            result.reports[-1]["masked"] = bool(received.all())
            passed_all = False
            continue

        res = ldpc.decode(
            soft,
            has_data,
            desc.bg2,
            sg.zc,
            sg.kp,
            sg.k,
            sg.ncb,
            desc.max_iter,
            desc.et_mode,
            desc.offset,
            sg.cb_crc_sel,
        )
        if res.no_data:
            flags |= BF_NO_DATA
        if sg.cb_crc_sel == seg.CRC_SEL_NONE:
            passed = res.syn_ok and not res.no_data
        else:
            passed = res.crc_ok
        passed_all &= bool(passed)
        result.reports.append(
            report(res.iterations, res.syn_ok, res.crc_ok, flags, r, sat_cnt, mag_sum, e, passed, has_data)
        )
        blocks_hard.append(res.hard[: sg.kp - sg.l_cb])

    tb_bits = np.concatenate(blocks_hard)
    assert len(tb_bits) == sg.b
    if sg.c > 1:
        tb_pass = passed_all and crc.remainder(tb_bits, "24A") == 0
    else:
        tb_pass = passed_all
    result.hard_bytes = np.packbits(tb_bits).tobytes()
    return tb_pass


def report(iterations, syn_ok, crc_ok, flags, r, sat_cnt, mag_sum, e, passed, has_data=0):
    word0 = (iterations & 0x3F) | syn_ok << 6 | crc_ok << 7 | (flags & 0xFF) << 8 | (r & 0xFF) << 16
    return {
        "iterations": iterations,
        "syn_ok": syn_ok,
        "crc_ok": crc_ok,
        "flags": flags,
        "passed": bool(passed),
        "masked": False,
        "has_data": has_data,
        "bytes": struct.pack("<4I", word0, sat_cnt & 0xFFFFFF, mag_sum & 0xFFFFFFFF, e & 0xFFFFFF),
    }


def read_prior(desc, sg, r, mem, faults):
    """Returns (usable, integrity failure, prior soft values, bitmap)."""
    empty = np.zeros(sg.ncb, dtype=np.int32)
    image = harq.image_base(desc.harq_base, r)
    if faults.hit("harq", image, harq.HEADER_BYTES):
        return False, True, empty, 0
    head = harq.unpack_header(mem.read(image, harq.HEADER_BYTES))
    if head["magic"] != harq.MAGIC:
        return False, False, empty, 0
    if not head["crc_ok"]:
        return False, True, empty, 0
    expected = (desc.harq_id, desc.bg2, 1, sg.zc, sg.ncb, sg.kp, r)
    found = (head["harq_id"], head["bg2"], head["valid"], head["zc"], head["ncb"], head["kp"], head["r"])
    if found != expected:
        return False, False, empty, 0

    prior = np.zeros(66 * sg.zc, dtype=np.int32)
    integrity = False
    size = harq.line_bytes(sg.zc)
    for j in range(66):
        if not (head["bitmap"] >> j) & 1:
            continue
        addr = image + harq.line_offset(j)
        if faults.hit("harq", addr, size):
            integrity = True
            continue
        values = harq.unpack_line(mem.read(addr, size), sg.zc, desc.harq_id, r, j)
        if values is None:
            integrity = True
            continue
        prior[j * sg.zc : (j + 1) * sg.zc] = values
    if integrity:
        return True, True, empty, 0
    return True, False, prior[: sg.ncb], head["bitmap"]


def prior_flags(usable, integrity):
    if integrity:
        return BF_HARQ_INTEGRITY
    return 0 if usable else BF_PRIOR_ABSENT


def write_harq(addr, payload, mem, faults, result):
    error = faults.hit("harq", addr, len(payload))
    mem.write(addr, payload)
    result.harq_writes.append((addr, len(payload)))
    return error


def write_header(desc, sg, r, valid, bitmap, mem, faults, result):
    raw = harq.pack_header(desc.harq_id, desc.bg2, valid, sg.zc, sg.ncb, sg.kp, r, bitmap)
    addr = harq.image_base(desc.harq_base, r)
    mem.headers.add(addr)
    return write_harq(addr, raw, mem, faults, result)


# COMPLETION TIME


def row_degrees(bg2):
    degrees = collections.Counter(row for row, _, _ in tables.base_graph(bg2))
    return [degrees[row] for row in range(tables.graph_dims(bg2)[0])]


def rows_cycles(bg2, has_data):
    """Cycles of one pass over the active rows."""
    degrees = row_degrees(bg2)
    return sum(degrees[row] + ROW_OVERHEAD for row in ldpc.active_rows(bg2, has_data))


def readout_cycles(sg):
    return sg.k // sg.zc + -(-sg.k // CRC_BITS_PER_CYCLE) + READOUT_LATENCY


def harq_cycles(sg):
    """Every line of the circular buffer read and written at four beats in five cycles."""
    lines = -(-sg.ncb // sg.zc)
    beats = -(-sg.zc // harq.BEAT_BYTES) + 1
    return -(-5 * 2 * lines * beats // 4)


def block_allowance(desc, sg, has_data):
    """Allowance of one block: iterations, load, check pass, readout and HARQ lines."""
    rows = rows_cycles(desc.bg2, has_data)
    iteration = rows
    if desc.et_mode != seg.ET_OFF:
        iteration += DECISION_DRAIN
    if desc.et_mode == seg.ET_CRC:
        iteration += readout_cycles(sg)
    load = SETUP_CYCLES + sg.n // sg.zc + 2
    check = rows + DECISION_DRAIN
    return desc.max_iter * iteration + load + check + readout_cycles(sg) + harq_cycles(sg)


def job_allowance(desc, sg, reports):
    """The completion-time bound of an accepted job without the fixed drain."""
    stream = -(-desc.g // BEAT_LLRS)
    return stream + sum(block_allowance(desc, sg, b["has_data"]) for b in reports)


# JOB LEVEL


def completion(desc_tag, res, ring_index, cookie):
    word0 = (desc_tag & 0xFFFF) | (res.status & 0xFF) << 16 | (res.c_field & 0xFF) << 24
    word1 = (res.flags & 0xFFFF) | (res.max_iterations & 0x3F) << 16
    word2 = (res.failed_blocks & 0xFF) | (ring_index & 0xFFFF) << 16
    return struct.pack("<4IQ2I", word0, word1, word2, 0, cookie & ((1 << 64) - 1), 0, 0)


def validate_all(cfg, descriptors, faults, departed=None):
    """Validation results in ring order, (status, Segmentation or None, C) per job.

    A job is fetched once the job eight before it has left the table, so at most the seven
    jobs before it share the table. departed maps a job to the number of leading jobs known
    to have left the table when it is validated. A descriptor error has no tag to compare.
    """
    departed = departed or {}
    size = 1 << cfg.ring_log2
    checked = []
    for index, desc in enumerate(descriptors):
        addr = cfg.desc_base + 64 * (index % size)
        if faults.hit("sys", addr, 64):
            checked.append((seg.ST_DESC_ERR, None, 0))
            continue
        first = max(0, index - JOB_SLOTS + 1, departed.get(index, 0))
        in_table = [descriptors[j].tag for j in range(first, index) if checked[j][0] != seg.ST_DESC_ERR]
        checked.append(seg.validate(desc, cfg.lanes, in_table))
    return checked


def stream_jobs(descriptors, checked):
    """(tag, kind, G) per job for the stream policing."""
    jobs = []
    for desc, (status, _, _) in zip(descriptors, checked):
        if status == seg.ST_OK:
            jobs.append((desc.tag, "accepted", desc.g))
        elif status in (seg.ST_DESC_ERR, seg.ST_DUP_TAG):
            jobs.append((desc.tag, "silent", 0))
        else:
            jobs.append((desc.tag, "rejected", 0))
    return jobs


def run(cfg, descriptors, beats, mem, faults=(), aborts=None, departed=None):
    """Model a whole run. Returns the per-job results and the policing counts.

    descriptors is the list of Descriptor objects in ring order, mem holds the
    preloaded memory and receives every write of the block. aborts maps a job
    index to the JobAbort that found it, and departed is passed to validate_all.
    """
    aborts = aborts or {}
    faults = FaultSet(faults)
    size = 1 << cfg.ring_log2
    checked = validate_all(cfg, descriptors, faults, departed)
    jobs = stream_jobs(descriptors, checked)
    cuts = {index: a.cut_beats for index, a in aborts.items() if a.cut_beats is not None}
    streams, dropped = police(jobs, beats, cfg.timeout, cuts)

    results = []
    for index, (desc, (status, sg, c_field), stream) in enumerate(zip(descriptors, checked, streams)):
        res = JobResult(index=index, status=status, c_field=c_field)
        results.append(res)
        tag = 0 if status == seg.ST_DESC_ERR else desc.tag
        aborted = index in aborts
        if status == seg.ST_OK:
            tb_pass = decode_job(desc, sg, stream, cfg, mem, faults, res, aborted)
            flags = JF_ABORT_SEEN if aborted else 0
            flags |= JF_TRUNCATED if stream.truncated else 0
            flags |= JF_OVERRUN if stream.overrun else 0
            flags |= JF_TIMEOUT if stream.timed_out else 0
            for block_bit, job_bit in (
                (BF_DTX, JF_DTX),
                (BF_PRIOR_ABSENT, JF_PRIOR_ABSENT),
                (BF_HARQ_INTEGRITY, JF_HARQ_INTEGRITY),
                (BF_HARQ_WR_ERR, JF_HARQ_WR_ERR),
                (BF_NO_DATA, JF_NO_DATA),
            ):
                if any(b["flags"] & block_bit for b in res.reports):
                    flags |= job_bit
            if tb_pass:
                flags |= JF_TB_CRC_OK
            res.flags = flags
            res.max_iterations = max(b["iterations"] for b in res.reports)
            res.masked_iterations = any(b["masked"] for b in res.reports)
            res.failed_blocks = sum(1 for b in res.reports if not b["passed"])

            out_error = faults.hit("sys", desc.out_addr, len(res.hard_bytes))
            mem.write(desc.out_addr, res.hard_bytes)
            if out_error:
                mem.unchecked.append((desc.out_addr, len(res.hard_bytes)))
            for r, b in enumerate(res.reports):
                addr = desc.rpt_addr + 16 * r
                if faults.hit("sys", addr, 16):
                    out_error = True
                    mem.unchecked.append((addr, 16))
                mem.write(addr, b["bytes"])
                if b["masked"]:
                    mem.masks[addr] = MASK_NO_ITERATIONS
            res.out_error = out_error
            if aborted:
                res.status = seg.ST_ABORTED
            elif out_error:
                res.status = seg.ST_OUTPUT_ERR
            elif not tb_pass:
                res.status = seg.ST_DECODE_FAIL
        elif aborted:
            res.flags = JF_ABORT_SEEN
        cmpl_addr = cfg.cmpl_base + 32 * (index % size)
        cookie = 0 if status == seg.ST_DESC_ERR else desc.cookie
        mem.write(cmpl_addr, completion(tag, res, index, cookie))
        mem.masks.pop(cmpl_addr + 6, None)
        if res.masked_iterations:
            mem.masks[cmpl_addr + 6] = MASK_NO_ITERATIONS
    return results, dropped
