import copy
import dataclasses
import struct

from . import seg, top

MAX_CELLS = 4
JOB_SLOTS = 8
SLACK_RESET = 192000
SLACK_MASK = (1 << 30) - 1
TIME_MASK = 0xFFFF_FFFF
WINDOW = 1 << 30  # a deadline at most this many ticks after TIME

# STATUS CODES AND FLAGS
ST_BAD_CELL = 0x40
ST_BAD_DEADLINE = 0x41
ST_DEADLINE = 0x42
JF_LATE = 1 << 10

# IRQ_STATUS
IRQ_CMPL = 1 << 0
IRQ_DESC_ERR = 1 << 1
IRQ_FATAL = 1 << 2
IRQ_OUT_ERR = 1 << 5
IRQ_REJECT = 1 << 6
IRQ_MODE_ERR = 1 << 7
IRQ_MISS0 = 8  # bit of cell 0, cells 1 to 3 follow
IRQ_CMPL1 = 13  # read-only completion level of cell 1, cells 2 and 3 follow

# REGISTER OFFSETS
PAGE = 0x100
CTRL = 0x004
STATUS = 0x008
RESTART = 0x00C
DESC_BASE_LO = 0x010
DESC_BASE_HI = 0x014
RING_LOG2 = 0x018
DESC_TAIL = 0x01C
DESC_HEAD = 0x020
CMPL_BASE_LO = 0x024
CMPL_BASE_HI = 0x028
CMPL_HEAD = 0x02C
CMPL_TAIL = 0x030
IRQ_STATUS = 0x040
IRQ_ENABLE = 0x044
FATAL_INDEX = 0x048
ABORT = 0x050
ABORT_STATUS = 0x054
DTX_THRESH = 0x060
TIMEOUT = 0x064
SLACK = 0x090
CNT_CMPL = 0x094
CNT_MISS = 0x098
MODE = 0x0A0
TIME = 0x0A4
TIME_DIV = 0x0A8
FATAL_CELL = 0x0AC
ID = 0x000
ID_VALUE = 0x575A_0100
GLOBAL_OFFSETS = (RESTART, IRQ_STATUS, IRQ_ENABLE, FATAL_INDEX, ABORT, ABORT_STATUS, DTX_THRESH, TIMEOUT,
                  MODE, TIME, TIME_DIV, FATAL_CELL)
CELL_OFFSETS = (CTRL, STATUS, DESC_BASE_LO, DESC_BASE_HI, RING_LOG2, DESC_TAIL, DESC_HEAD, CMPL_BASE_LO,
                CMPL_BASE_HI, CMPL_HEAD, CMPL_TAIL, SLACK, CNT_CMPL, CNT_MISS)

# Completion record bytes that a deadline abort leaves open
RECORD_FLAGS_HIGH = 5  # job flags [15:8]
ABORT_SEEN_BIT = 1 << 1  # JF_ABORT_SEEN in byte 5
LATE_BIT = 1 << 2  # JF_LATE in byte 5
RECORD_ITERATIONS = 6
RECORD_FAILED = 8


def signed(value):
    value &= TIME_MASK
    return value - (1 << 32) if value >> 31 else value


def is_late(time, deadline):
    return signed(time - deadline) >= 0


@dataclasses.dataclass
class Descriptor(seg.Descriptor):
    deadline_valid: int = 0
    deadline: int = 0

    def pack(self):
        raw = bytearray(super().pack())
        word6 = struct.unpack_from("<I", raw, 0x18)[0] | (self.deadline_valid & 1) << 31
        struct.pack_into("<2I", raw, 0x18, word6, self.deadline & TIME_MASK)
        return bytes(raw)


@dataclasses.dataclass
class Job:
    cell: int
    index: int  # free-running ring index
    desc: Descriptor = None  # None after a descriptor read error
    status: int = seg.ST_OK
    sg: object = None
    c_field: int = 0
    key: int = 0
    deadline_mode: bool = False
    seq: int = None
    phase: str = "staged"  # staged, stream, decode, closing, done
    requested: bool = False
    cancelled: bool = False
    soft_abort: bool = False
    dl_abort: bool = False
    late_at_entry: bool = False
    late_after_decode: bool = False  # deadline abort raised once every block had ended
    abort_phase: str = None  # phase in which the first abort reached the job
    beats_taken: int = 0
    stream: str = "none"  # none, queued, begun, ended
    sent: int = 0  # beats the source has sent
    late_flag: bool = None  # decided when the completion write is first issued

    @property
    def tag(self):
        return 0 if self.desc is None else self.desc.tag

    @property
    def has_deadline(self):
        return self.deadline_mode and self.desc is not None and bool(self.desc.deadline_valid)

    @property
    def accepted(self):
        return self.status == seg.ST_OK

    @property
    def cut(self):
        """Beats of its own stream the job kept when an abort closed it, None when it had all."""
        if self.abort_phase == "staged":
            return 0
        if self.abort_phase == "stream":
            return self.beats_taken
        return None

    @property
    def outcome(self):
        """How the completion is known: exact, deadline (some block cut off) or either."""
        if not self.accepted or self.soft_abort or not self.dl_abort:
            return "exact"
        if self.abort_phase == "staged":
            return "exact"
        if self.abort_phase == "decode":
            return "either"
        return "deadline"


class Scheduler:
    """Transaction-level job queue of the deadline mode.

    Every change runs to rest before the next one: fetches and moves go first, then the
    source sends its streams, then jobs finish and complete. A stream therefore always
    begins with every posted descriptor staged, and a held stream or decode (hold,
    hold_decode) keeps a job where the vectors hold it in the testbench.
    """

    def __init__(self, staging_depth=2, lanes=384):
        self.staging_depth = staging_depth
        self.lanes = lanes
        self.streams = {}  # tag -> beats
        self.descriptors = [dict() for _ in range(MAX_CELLS)]  # ring index -> Descriptor
        self.desc_faults = set()  # (cell, ring index)
        self.cmpl_faults = set()  # (cell, ring index), first write only
        self.auto_consume = True
        self.reset()

    def reset(self):
        self.mode = 0
        self.time = 0
        self.time_div = 0
        self.slack = [SLACK_RESET] * MAX_CELLS
        self.ctrl = [0] * MAX_CELLS
        self.desc_base = [0] * MAX_CELLS
        self.cmpl_base = [0] * MAX_CELLS
        self.ring_log2 = [1] * MAX_CELLS
        self.desc_tail = [0] * MAX_CELLS
        self.desc_head = [0] * MAX_CELLS
        self.cmpl_head = [0] * MAX_CELLS
        self.cmpl_tail = [0] * MAX_CELLS
        self.cnt_cmpl = [0] * MAX_CELLS
        self.cnt_miss = [0] * MAX_CELLS
        self.irq_status = 0
        self.irq_enable = 0
        self.abort_status = 0
        self.fatal_index = 0
        self.fatal_cell = 0
        self.halted = False
        self.dtx_thresh = 0
        self.timeout = 0
        self.staged = [[] for _ in range(MAX_CELLS)]
        self.table = []  # jobs in sequence order
        self.seq = 0
        self.fetch_next = 0
        self.move_next = 0
        self.waiting = None  # requested job whose stream has not begun
        self.queue = []  # source queue, jobs in request order
        self.holds = {}  # tag -> beat before which the source stops
        self.decode_holds = set()  # tags whose blocks stay in the engines
        self.requests = []  # (cell, tag, cancel) in transfer order
        self.completions = []  # jobs in completion write order
        self.jobs = []  # every fetched job, in fetch order

    # REGISTERS

    def write(self, addr, data):
        page, offset = addr // PAGE, addr % PAGE
        data &= 0xFFFF_FFFF
        if page >= MAX_CELLS:
            return
        if offset in GLOBAL_OFFSETS and page:
            return
        if offset == CTRL:
            self.ctrl[page] = data & 3
        elif offset == DESC_BASE_LO:
            self.desc_base[page] = self.desc_base[page] & ~0xFFFF_FFFF | data & ~0x3F
        elif offset == DESC_BASE_HI:
            self.desc_base[page] = self.desc_base[page] & 0xFFFF_FFFF | (data & 0xFFFF) << 32
        elif offset == CMPL_BASE_LO:
            self.cmpl_base[page] = self.cmpl_base[page] & ~0xFFFF_FFFF | data & ~0x1F
        elif offset == CMPL_BASE_HI:
            self.cmpl_base[page] = self.cmpl_base[page] & 0xFFFF_FFFF | (data & 0xFFFF) << 32
        elif offset == RING_LOG2:
            value = data & 0xF
            self.ring_log2[page] = value if 1 <= value <= 12 else 1
        elif offset == DESC_TAIL:
            self.desc_tail[page] = data & 0xFFFF
        elif offset == CMPL_TAIL:
            self.cmpl_tail[page] = data & 0xFFFF
        elif offset == SLACK:
            self.slack[page] = data & SLACK_MASK
        elif offset == RESTART:
            if data & 1:
                self.halted = False
        elif offset == IRQ_STATUS:
            self.irq_status &= ~(data & 0xFFF & ~IRQ_CMPL)
        elif offset == IRQ_ENABLE:
            self.irq_enable = data & 0xFFF
        elif offset == ABORT:
            if data >> 31:
                self.abort(data & 0xFFFF)
        elif offset == DTX_THRESH:
            self.dtx_thresh = data & 0x7F
        elif offset == TIMEOUT:
            self.timeout = data & 0xFF_FFFF
        elif offset == MODE:
            if self.idle():
                self.mode = data & 1
            else:
                self.irq_status |= IRQ_MODE_ERR
        elif offset == TIME:
            self.set_time(data)
            return
        elif offset == TIME_DIV:
            self.time_div = data & 0xFFFF
        self.settle()

    def read(self, addr):
        page, offset = addr // PAGE, addr % PAGE
        if page >= MAX_CELLS or (offset in GLOBAL_OFFSETS + (ID,) and page):
            return 0
        if offset == ID:
            return ID_VALUE
        if offset == CTRL:
            return self.ctrl[page]
        if offset == STATUS:
            running = self.ctrl[page] & 1 and not self.halted
            idle = not self.staged[page] and not any(job.cell == page for job in self.table)
            value = int(bool(running)) | int(self.halted) << 1
            if page:
                return value | int(idle) << 2
            return value | int(not self.table) << 2 | len(self.table) << 4
        if offset == DESC_HEAD:
            return self.desc_head[page] & 0xFFFF
        if offset == DESC_TAIL:
            return self.desc_tail[page]
        if offset == CMPL_HEAD:
            return self.cmpl_head[page] & 0xFFFF
        if offset == CMPL_TAIL:
            return self.cmpl_tail[page]
        if offset == RING_LOG2:
            return self.ring_log2[page]
        if offset == SLACK:
            return self.slack[page]
        if offset == CNT_CMPL:
            return self.cnt_cmpl[page] & 0xFFFF_FFFF
        if offset == CNT_MISS:
            return self.cnt_miss[page] & 0xFFFF_FFFF
        if offset == IRQ_STATUS:
            value = self.irq_status | int(self.cmpl_pending(0))
            for cell in range(1, MAX_CELLS):
                value |= int(self.cmpl_pending(cell)) << (IRQ_CMPL1 + cell - 1)
            return value
        if offset == IRQ_ENABLE:
            return self.irq_enable
        if offset == ABORT_STATUS:
            return self.abort_status
        if offset == FATAL_INDEX:
            return self.fatal_index
        if offset == FATAL_CELL:
            return self.fatal_cell
        if offset == MODE:
            return self.mode | int(self.idle()) << 8
        if offset == TIME:
            return self.time
        if offset == TIME_DIV:
            return self.time_div
        return 0

    def cmpl_pending(self, cell):
        return (self.cmpl_head[cell] - self.cmpl_tail[cell]) & 0xFFFF != 0

    def irq(self):
        level = any(self.cmpl_pending(cell) and self.ctrl[cell] & 2 for cell in range(MAX_CELLS))
        return level or bool(self.irq_status & self.irq_enable & 0xFFE)

    def idle(self):
        return not any(self.ctrl[cell] & 1 for cell in range(MAX_CELLS)) and not any(self.staged) and not self.table

    # TIME AND ABORTS

    def set_time(self, value):
        self.time = value & TIME_MASK
        self.late_scan()
        self.settle()

    def advance(self, ticks):
        self.set_time(self.time + ticks)

    def late_scan(self):
        for job in self.table:
            if not job.has_deadline or not job.accepted or job.soft_abort or job.dl_abort:
                continue
            if not is_late(self.time, job.desc.deadline):
                continue
            if job.phase in ("stream", "decode"):
                job.dl_abort = True
                self.close(job)
            elif job.phase == "closing" and job.late_flag is None:
                # Every block ended, so the abort only sets ABORT_SEEN and the status stays
                # the job's own. A job whose completion write has started is left alone.
                job.late_after_decode = True

    def abort(self, tag, settle=True):
        """Software abort by tag. Returns ABORT_STATUS."""
        found = None
        for job in [j for cell in self.staged for j in cell] + self.table:
            if job.desc is not None and job.tag == tag and job.phase != "done":
                found = job
                break
        if found is None:
            self.abort_status = 2
            return 2
        self.abort_status = 1
        if not found.soft_abort:
            found.soft_abort = True
            if found.phase == "staged":
                found.abort_phase = "staged"
            elif found.accepted and not found.dl_abort:
                self.close(found)
        if settle:
            self.settle()
        return 1

    def abort_with_time(self, tag, time):
        """An ABORT write and a change of TIME in the same cycle, the abort wins."""
        self.abort(tag, settle=False)
        self.set_time(time)

    def close(self, job):
        """A job in the table stops at the abort, keeping the beats it has taken."""
        if job.abort_phase is None:
            job.abort_phase = job.phase if job.phase in ("stream", "decode") else "closing"
        if job.phase == "stream":
            job.phase = "decode"
        if job.requested and job.stream in ("queued", "begun") and not job.cancelled:
            job.cancelled = True
            self.requests.append((job.cell, job.tag, 1))

    # SOURCE CONTROL

    def hold(self, tag, beat):
        self.holds[tag] = beat

    def release(self, tag):
        self.holds.pop(tag, None)
        self.settle()

    def hold_decode(self, tag):
        self.decode_holds.add(tag)

    def release_decode(self, tag):
        self.decode_holds.discard(tag)
        self.settle()

    def find(self, tag, cell=None):
        for job in reversed(self.jobs):
            if job.tag == tag and job.desc is not None and (cell is None or job.cell == cell):
                return job
        raise KeyError(f"no job with tag {tag:04x}")

    # SETTLING

    def settle(self):
        while self.fetch() or self.move() or self.send() or self.finish() or self.complete():
            pass

    def fetch(self):
        if self.halted:
            return False
        cells = [0] if not self.mode else range(MAX_CELLS)
        for step in range(MAX_CELLS):
            cell = (self.fetch_next + step) % MAX_CELLS
            if cell not in cells or not self.ctrl[cell] & 1:
                continue
            size = 1 << self.ring_log2[cell]
            posted = (self.desc_tail[cell] - self.desc_head[cell]) & 0xFFFF
            room = (self.desc_head[cell] - self.cmpl_tail[cell]) & 0xFFFF < size
            if posted and room and len(self.staged[cell]) < self.staging_depth:
                self.stage(cell)
                self.fetch_next = (cell + 1) % MAX_CELLS
                return True
        return False

    def stage(self, cell):
        index = self.desc_head[cell]
        self.desc_head[cell] = (index + 1) & 0xFFFF
        size = 1 << self.ring_log2[cell]
        job = Job(cell=cell, index=index, deadline_mode=bool(self.mode))
        if (cell, index) in self.desc_faults:
            self.desc_faults.discard((cell, index))
            job.status = seg.ST_DESC_ERR
            self.irq_status |= IRQ_DESC_ERR
        else:
            job.desc = copy.copy(self.descriptors[cell][index % size])
            present = [j.tag for j in self.table if j.desc is not None and j.phase != "done"]
            present += [j.tag for staged in self.staged for j in staged if j.desc is not None]
            job.status, job.sg, job.c_field = seg.validate(job.desc, self.lanes, present)
            if job.status == seg.ST_OK and self.mode:
                if job.desc.tag >> 14 != cell:
                    job.status = ST_BAD_CELL
                elif job.desc.deadline_valid and signed(job.desc.deadline - self.time) > WINDOW:
                    job.status = ST_BAD_DEADLINE
            if job.status != seg.ST_OK:
                job.sg = None
                self.irq_status |= IRQ_REJECT
        if job.has_deadline:
            job.key = job.desc.deadline
        else:
            job.key = (self.time + self.slack[cell]) & TIME_MASK
        self.staged[cell].append(job)
        self.jobs.append(job)
        return job

    def needs_stream(self, job):
        if not job.accepted or job.soft_abort:
            return False
        return not (job.has_deadline and is_late(self.time, job.desc.deadline))

    def move(self):
        if len(self.table) >= JOB_SLOTS:
            return False
        if not self.mode:
            if not self.staged[0]:
                return False
            self.place(self.staged[0][0])
            return True
        # Both steps take the cells from the one after the last compare winner, and only
        # the compare moves that starting point.
        heads = [self.staged[cell][0] for cell in self.rr_order(self.move_next) if self.staged[cell]]
        free = [job for job in heads if not self.needs_stream(job)]
        if free:
            self.place(free[0])
            return True
        if self.waiting is not None or not heads:
            return False
        # Keys lie within 2^31 of each other, so ordering by the distance from TIME is the
        # order of their signed differences. Heads are already in round-robin order.
        best = min(heads, key=lambda job: signed(job.key - self.time))
        self.move_next = (best.cell + 1) % MAX_CELLS
        self.place(best)
        return True

    @staticmethod
    def rr_order(first):
        return [(first + step) % MAX_CELLS for step in range(MAX_CELLS)]

    def place(self, job):
        self.staged[job.cell].remove(job)
        job.seq = self.seq
        self.seq += 1
        self.table.append(job)
        if job.accepted and not self.needs_stream(job) and not job.soft_abort:
            job.late_at_entry = True
            job.dl_abort = True
            job.abort_phase = "staged"
        if not job.accepted or job.soft_abort or job.late_at_entry:
            job.phase = "closing"
            return
        job.phase = "stream"
        job.stream = "queued"
        self.queue.append(job)
        if self.mode:
            job.requested = True
            self.waiting = job
            self.requests.append((job.cell, job.tag, 0))

    def send(self):
        """The source sends the stream at the head of its queue up to its hold or end."""
        while self.queue and self.queue[0].stream == "ended":
            self.queue.pop(0)
        if not self.queue:
            return False
        job = self.queue[0]
        beats = self.streams.get(job.tag, [])
        if job.cancelled:
            # the answer to a cancel ends the stream at once
            job.stream = "ended"
            self.begun(job)
            return True
        limit = min(self.holds.get(job.tag, len(beats)), len(beats))
        if job.sent >= limit:
            return False
        count = 1 if job.stream == "queued" else limit - job.sent
        job.sent += count
        if job.phase == "stream":
            job.beats_taken = job.sent
        self.begun(job)
        if job.sent == len(beats):
            job.stream = "ended"
            if job.phase == "stream":
                job.phase = "decode"
        else:
            job.stream = "begun"
        return True

    def begun(self, job):
        if self.waiting is job:
            self.waiting = None

    def finish(self):
        for job in self.table:
            if job.phase == "decode" and job.tag not in self.decode_holds:
                job.phase = "closing"
                return True
        return False

    def complete(self):
        if self.halted or not self.table or self.table[0].phase != "closing":
            return False
        job = self.table[0]
        if job.late_flag is None:
            job.late_flag = (
                job.has_deadline and self.status_of(job) != ST_DEADLINE and is_late(self.time, job.desc.deadline)
            )
        if (job.cell, job.index) in self.cmpl_faults:
            self.cmpl_faults.discard((job.cell, job.index))
            self.halted = True
            self.irq_status |= IRQ_FATAL
            self.fatal_index = job.index & 0xFFFF
            self.fatal_cell = job.cell
            return True
        self.table.pop(0)
        job.phase = "done"
        self.completions.append(job)
        cell = job.cell
        self.cmpl_head[cell] = (self.cmpl_head[cell] + 1) & 0xFFFF
        if self.auto_consume:
            self.cmpl_tail[cell] = self.cmpl_head[cell]
        self.cnt_cmpl[cell] += 1
        if self.missed(job):
            self.cnt_miss[cell] += 1
            self.irq_status |= 1 << (IRQ_MISS0 + cell)
        return True

    def missed(self, job):
        """The completion carries DEADLINE or LATE, as far as the model can tell."""
        return self.status_of(job) == ST_DEADLINE or bool(job.late_flag)

    def status_of(self, job):
        """The status as far as it does not depend on the decode. A preempted job whose every
        block may have finished counts as OK here, and its LATE flag makes it a miss anyway."""
        if not job.accepted:
            return job.status
        if job.soft_abort:
            return seg.ST_ABORTED
        if job.dl_abort and job.outcome in ("exact", "deadline"):
            return ST_DEADLINE
        return seg.ST_OK

    # SUMMARY

    def order(self):
        return [(cell, tag) for cell, tag, cancel in self.requests if not cancel]

    def cancels(self):
        return [(cell, tag) for cell, tag, cancel in self.requests if cancel]

    def by_seq(self):
        return sorted((job for job in self.jobs if job.seq is not None), key=lambda job: job.seq)


# EXPECTED DATA


class OverlayMemory(top.Memory):
    """Writes of one job on top of the memory left by the jobs before it."""

    def __init__(self, base):
        super().__init__()
        self.base = base

    def read(self, addr, length):
        return bytes(self.data.get(addr + i, self.base.data.get(addr + i, 0)) for i in range(length))


@dataclasses.dataclass
class BlockForms:
    hard_addr: int
    hard: bytes
    decoded: dict = None  # report line of form d: pass, bytes, mask
    aborted: dict = None  # form a


@dataclasses.dataclass
class Expectation:
    job: Job
    cls: str  # exact, preempt, any
    status: int = 0
    flags: int = 0
    record_addr: int = 0
    records: list = dataclasses.field(default_factory=list)  # (form, bytes, mask)
    blocks: list = dataclasses.field(default_factory=list)
    harq: list = dataclasses.field(default_factory=list)  # (addr, length) the job may write


SCRATCH_BASE = 1 << 47  # descriptor address of single runs, which no fault names


def single_run(sched, job, beats, base, faults, cut=None):
    """top.run on one job, with its own writes kept apart from the memory before it."""
    cfg = top.Config(
        desc_base=SCRATCH_BASE,
        cmpl_base=0,
        ring_log2=sched.ring_log2[job.cell],
        dtx_thresh=sched.dtx_thresh,
        timeout=sched.timeout,
        lanes=sched.lanes,
    )
    mem = OverlayMemory(base)
    aborts = {} if cut is False else {0: top.JobAbort(cut_beats=cut)}
    desc = copy.copy(job.desc)
    results, _ = top.run(cfg, [desc], beats, mem, faults, aborts)
    for addr in list(mem.written):
        if addr < 0x100:
            del mem.written[addr]
    return results[0], mem


def record_bytes(job, status, flags, iterations=0, failed=0):
    res = top.JobResult(index=job.index, status=status, c_field=job.c_field, flags=flags,
                        max_iterations=iterations, failed_blocks=failed)
    cookie = 0 if job.desc is None else job.desc.cookie
    return top.completion(job.tag, res, job.index, cookie)


def record_mask(open_bits=0, iterations=False, failed=False):
    mask = bytearray([0xFF] * 32)
    mask[RECORD_FLAGS_HIGH] &= ~open_bits & 0xFF
    if iterations:
        mask[RECORD_ITERATIONS] = top.MASK_NO_ITERATIONS
    if failed:
        mask[RECORD_FAILED] = 0
    return bytes(mask)


def block_ranges(job, res=None):
    """(address, length) of each block's hard bits."""
    sg = job.sg
    per_block = (sg.kp - sg.l_cb) // 8
    return [(job.desc.out_addr + r * per_block, per_block) for r in range(sg.c)]


def evaluate(sched, memory, faults=(), any_jobs=(), keep_harq=True):
    """Expected outcome of every completed job, in sequence order.

    memory holds the preload and receives the writes of exact jobs and the HARQ writes of
    preempted ones. any_jobs holds (cell, ring index) of jobs whose outcome the run leaves
    open (overload), whose HARQ images are then not predicted.
    """
    out = []
    memory.keep_harq = keep_harq
    for job in sched.by_seq():
        if job.phase != "done":
            raise ValueError(f"job {job.cell}/{job.index} did not complete")
        size = 1 << sched.ring_log2[job.cell]
        addr = sched.cmpl_base[job.cell] + 32 * (job.index & (size - 1))
        exp = Expectation(job=job, cls="exact", record_addr=addr)
        out.append(exp)
        if not job.accepted:
            flags = top.JF_ABORT_SEEN if job.soft_abort else 0
            flags |= JF_LATE if job.late_flag else 0
            exp.status, exp.flags = job.status, flags
            exp.records.append(("exact", record_bytes(job, job.status, flags), record_mask()))
            continue

        beats = sched.streams.get(job.tag, [])
        mine = [("sys" if k == "slverr_sys" else "harq", a) for k, a in faults]
        if (job.cell, job.index) in any_jobs:
            evaluate_any(exp, sched, job, beats, memory, mine)
            continue
        cut = job.cut
        if job.soft_abort:
            res, mem = single_run(sched, job, beats if cut is None else beats[:cut], memory, mine, cut)
            flags = res.flags | (JF_LATE if job.late_flag else 0)
            keep(exp, job, res, mem, memory, seg.ST_ABORTED, flags, record_mask())
            continue
        if job.late_at_entry:
            res, mem = single_run(sched, job, [], memory, mine, 0)
            keep(exp, job, res, mem, memory, ST_DEADLINE, res.flags | top.JF_ABORT_SEEN, record_mask())
            continue
        if not job.dl_abort:
            res, mem = single_run(sched, job, beats, memory, mine, False)
            flags = res.flags | (JF_LATE if job.late_flag else 0)
            flags |= top.JF_ABORT_SEEN if job.late_after_decode else 0
            keep(exp, job, res, mem, memory, res.status, flags, record_mask())
            continue
        evaluate_preempt(exp, sched, job, beats, memory, mine, cut)
    return out


def keep(exp, job, res, mem, memory, status, flags, mask):
    exp.status, exp.flags = status, flags
    rec = record_bytes(job, status, flags, res.max_iterations, res.failed_blocks)
    if res.masked_iterations:
        mask = bytearray(mask)
        mask[RECORD_ITERATIONS] &= top.MASK_NO_ITERATIONS
        mask = bytes(mask)
    exp.records.append(("exact", rec, mask))
    exp.harq = list(res.harq_writes)
    merge(mem, memory, harq_writes=res.harq_writes)


def merge(mem, memory, only=None, harq_writes=()):
    """Copy one job's writes into the memory, only the listed ranges when only is given.
    Long runs drop the HARQ images here to keep the memory small."""
    if not getattr(memory, "keep_harq", True):
        for addr, length in harq_writes:
            for offset in range(length):
                mem.data.pop(addr + offset, None)
            mem.written.pop(addr, None)
        if only is not None:
            return
    for addr, value in mem.data.items():
        memory.data[addr] = value
    for addr, length in mem.written.items():
        if only is None or any(a <= addr < a + n for a, n in only):
            memory.written[addr] = max(memory.written.get(addr, 0), length)
    memory.headers |= mem.headers
    memory.unchecked += mem.unchecked
    if only is None:
        memory.masks.update(mem.masks)


def forms(job, decoded, aborted, fully, any_mask=False):
    blocks = []
    for r, (addr, length) in enumerate(block_ranges(job, aborted)):
        form = BlockForms(hard_addr=addr, hard=bytes(length))
        if fully[r]:
            start = addr - job.desc.out_addr
            form.hard = decoded.hard_bytes[start : start + length]
            rep = decoded.reports[r]
            form.decoded = {"pass": int(rep["passed"]), "bytes": rep["bytes"], "mask": bytes([0xFF] * 16)}
        rep = aborted.reports[r]
        mask = bytearray([0xFF] * 16)
        if rep["masked"]:
            mask[0] = top.MASK_NO_ITERATIONS
        if any_mask:
            mask = bytearray(16)
            mask[1] = top.BF_ABORTED | top.BF_NOT_DECODED
            mask[2] = 0xFF
            mask[12:15] = b"\xff\xff\xff"
        form.aborted = {"pass": 0, "bytes": rep["bytes"], "mask": bytes(mask)}
        blocks.append(form)
    return blocks


def closed_stream(beats):
    """A prefix of a stream ended by an early TLAST."""
    beats = [copy.copy(beat) for beat in beats]
    if beats:
        beats[-1].tlast = 1
    return beats


def received_blocks(job, taken):
    """Blocks whose every LLR arrived within the first taken beats."""
    llrs = min(taken * top.BEAT_LLRS, job.desc.g)
    ends = []
    total = 0
    for e in job.sg.e:
        total += e
        ends.append(total)
    return [end <= llrs for end in ends]


def evaluate_preempt(exp, sched, job, beats, memory, faults, cut):
    exp.cls = "preempt"
    taken = len(beats) if cut is None else cut
    cut_res, cut_mem = single_run(sched, job, beats[:taken], memory, faults, taken if cut is not None else None)
    fully = received_blocks(job, taken)
    full_res = None
    if any(fully):
        full_res, _ = single_run(sched, job, closed_stream(beats[:taken]), memory, faults, False)
    exp.blocks = forms(job, full_res, cut_res, fully)
    exp.harq = list(cut_res.harq_writes)
    merge(cut_mem, memory, only=cut_res.harq_writes, harq_writes=cut_res.harq_writes)

    some = cut_res.flags & ~top.JF_TB_CRC_OK | top.JF_ABORT_SEEN
    exp.status, exp.flags = ST_DEADLINE, some
    exp.records.append(("some", record_bytes(job, ST_DEADLINE, some), record_mask(0, True, True)))

    # A DTX block counts as not decoded, so such a job always takes DEADLINE
    if all(fully) and not full_res.flags & top.JF_DTX:
        flags = full_res.flags | JF_LATE | top.JF_ABORT_SEEN
        rec = record_bytes(job, full_res.status, flags, full_res.max_iterations, full_res.failed_blocks)
        exp.records.append(("all", rec, record_mask()))


def evaluate_any(exp, sched, job, beats, memory, faults):
    exp.cls = "any"
    cut_res, cut_mem = single_run(sched, job, [], memory, faults, 0)
    full_res, full_mem = single_run(sched, job, beats, memory, faults, False)
    exp.blocks = forms(job, full_res, cut_res, [True] * job.sg.c, any_mask=True)
    exp.harq = sorted(set(cut_res.harq_writes) | set(full_res.harq_writes))
    exp.status, exp.flags = ST_DEADLINE, cut_res.flags
    open_bits = ABORT_SEEN_BIT | LATE_BIT
    some_mask = bytearray(record_mask(open_bits, True, True))
    some_mask[4] &= ~top.JF_TRUNCATED & 0xFF
    exp.records.append(("some", record_bytes(job, ST_DEADLINE, cut_res.flags & ~top.JF_ABORT_SEEN), bytes(some_mask)))
    rec = record_bytes(job, full_res.status, full_res.flags, full_res.max_iterations, full_res.failed_blocks)
    exp.records.append(("all", rec, record_mask(open_bits)))


def allow_deadline(exp, memory):
    """An ABORT write that meets the deadline: the job may also complete with DEADLINE.

    Only for a job aborted before its stream began, whose blocks are all empty markers.
    Its hard bits and reports move from the memory to the block forms.
    """
    job = exp.job
    assert exp.cls == "exact" and exp.status == seg.ST_ABORTED and job.cut == 0
    for addr, length in block_ranges(job, None):
        memory.written.pop(addr, None)
    exp.blocks = []
    for r, (addr, length) in enumerate(block_ranges(job, None)):
        report = memory.read(job.desc.rpt_addr + 16 * r, 16)
        memory.written.pop(job.desc.rpt_addr + 16 * r, None)
        exp.blocks.append(BlockForms(hard_addr=addr, hard=bytes(length),
                                     aborted={"pass": 0, "bytes": report, "mask": bytes([0xFF] * 16)}))
    memory.written.pop(job.desc.out_addr, None)
    _, aborted, mask = exp.records[0]
    flags = exp.flags & ~JF_LATE
    exp.records = [("some", aborted, record_mask(failed=True)),
                   ("some", record_bytes(job, ST_DEADLINE, flags), record_mask(failed=True))]
    exp.cls = "preempt"
