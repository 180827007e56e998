import argparse
import dataclasses
import os
import sys

import numpy as np

from . import gen_top, harq, sched, seg, top
from .sched import PAGE

DESC_BASE = 0x1000_0000
CMPL_BASE = 0x1100_0000
RING_STRIDE = 0x10_0000
RESET_RING_OFFSET = 0x8_0000  # rings programmed after a reset
TIME_DIV_SLOW = 0xFFFF  # directed tests move TIME by writes, a tick is 65,536 cycles
TIME_START = 0x7000_0000
FAR = 1 << 24  # a deadline no tick of a directed run can reach
DRAIN_DELAY = 1000  # cycles for beats in the input buffer to be taken before a TIME write
WINDOW_MARGIN = 64  # ticks past the window, so a few ticks before validation do not let it in

SLOT_CYCLES = 192_000
# The uplink RV2 slot case decodes 141 BG1 Zc 384 blocks of 8 iterations within 172,800
# cycles, so the load is counted in such blocks at 1,225 cycles each.
BLOCK_CYCLES = 1225
LARGE_BLOCK_TBS = 8424  # TBS + 24 of a Zc 384 block with its CRC24B

# Job shapes: one BG2 block with a stream long enough for a cell to restage its head
# (630 beats), and small multi-block shapes for the data tests.
SHAPES = {
    "one": dict(tbs=1000, bg2=1, rate=0.5),
    "long": dict(tbs=2000, bg2=1, rate=0.2),
    "two": dict(tbs=4008, bg2=1, rate=0.5),
    "three": dict(tbs=8016, bg2=1, rate=0.5),
}


class SchedRun:
    def __init__(self, seed):
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.stim = gen_top.TopRun(seed)
        self.model = sched.Scheduler()
        self.model.auto_consume = False  # the script never writes CMPL_TAIL, rings are sized to the jobs
        self.preload = top.Memory()
        self.faults = []
        self.commands = []
        self.holds = []
        self.streams = {}  # tag -> (cell, beats, order)
        self.counts = [0] * sched.MAX_CELLS  # descriptors written per cell since the last reset
        self.ring_log2 = [4] * sched.MAX_CELLS
        self.cells = 4
        self.ring_offset = 0
        self.latency = {"sys": (10, 40), "harq": (20, 100)}
        self.gap_pct = 10
        self.source_latency = (5, 60)
        self.cancel_beats_max = 16
        self.certain_order = True
        self.any_jobs = set()
        self.check_harq = True
        self.extra_harq = []  # image ranges of jobs cut off by a reset
        self.notes = []
        self.busy_until = 0  # last cycle of an at command
        self.ties = []  # tags whose ABORT write meets their deadline
        self.slot_bound = 0  # watchdog cycles after the last post of slot traffic

    # COMMANDS

    def wr(self, addr, data):
        self.commands.append(f"wr {addr:03x} {data & 0xFFFF_FFFF:x}")
        self.model.write(addr, data)

    def rd(self, addr, mask=0xFFFF_FFFF):
        self.commands.append(f"rd {addr:03x} {self.model.read(addr) & mask:x} {mask:x}")

    def wait(self, *words):
        self.commands.append(" ".join(str(word) for word in words))

    def at(self, cycle):
        self.busy_until = max(self.busy_until, cycle)
        self.wait("at", cycle)

    def time(self, value):
        self.wr(sched.TIME, value)

    def release(self, tag):
        self.wait("release", f"{tag:04x}")
        self.model.release(tag)

    def hold(self, tag, beat):
        self.holds.append((tag, beat))
        self.model.hold(tag, beat)

    def abort(self, tag):
        self.wr(sched.ABORT, 1 << 31 | tag)

    # SETUP

    def start(self, mode=1, time=TIME_START, time_div=TIME_DIV_SLOW, cells=4, ring_log2=4, slack=None):
        self.cells = cells
        self.wr(sched.TIME_DIV, time_div)
        self.time(time)
        for cell in range(cells):
            self.ring_log2[cell] = ring_log2
            page = PAGE * cell
            self.wr(page + sched.DESC_BASE_LO, self.desc_base(cell))
            self.wr(page + sched.CMPL_BASE_LO, self.cmpl_base(cell))
            self.wr(page + sched.RING_LOG2, ring_log2)
            if slack is not None:
                self.wr(page + sched.SLACK, slack[cell])
        if mode:
            self.wr(sched.MODE, 1)

    def desc_base(self, cell):
        return DESC_BASE + RING_STRIDE * cell + self.ring_offset

    def cmpl_base(self, cell):
        return CMPL_BASE + RING_STRIDE * cell + self.ring_offset

    def enable(self, *cells):
        for cell in cells:
            self.wr(PAGE * cell + sched.CTRL, 1)

    def post(self, cell, upto=None):
        self.wr(PAGE * cell + sched.DESC_TAIL, self.counts[cell] if upto is None else upto)

    # JOBS

    def job(self, cell, deadline=None, shape="one", tag=None, accepted=True, order="req", **changes):
        """Write a descriptor into a cell's ring (not yet posted). Returns it.

        accepted is False for a job the block rejects. Overrides make it fail today's
        validation, and without them it fails on its cell or deadline."""
        params = dict(SHAPES[shape]) if isinstance(shape, str) else dict(shape)
        params.update(changes)
        index = self.counts[cell]
        if tag is None:
            tag = cell << 14 | (index + 1 + (0x100 if self.ring_offset else 0))
        override = params.pop("override", {})
        valid = accepted or not override
        desc, _, _ = self.stim.add_job(tag=tag, expect_ok=valid, override=override, **params)
        beats = self.stim.streams[-1]
        fields = {f.name: getattr(desc, f.name) for f in dataclasses.fields(seg.Descriptor)}
        out = sched.Descriptor(**fields)
        if deadline is not None:
            out.deadline_valid, out.deadline = 1, deadline & sched.TIME_MASK
        size = 1 << self.ring_log2[cell]
        assert index < size, "the ring would wrap over a descriptor"
        self.model.descriptors[cell][index % size] = out
        self.preload.write(self.desc_base(cell) + 64 * (index % size), out.pack(), record=False)
        if accepted:
            assert tag not in self.streams, f"tag {tag:04x} has a stream already"
            self.streams[tag] = (cell, beats, order)
            self.model.streams[tag] = beats
        self.counts[cell] += 1
        return out

    def combine_on(self, cell, first, bits, deadline=None, rv=2, **changes):
        """A combine retransmission of first's transport block on first's HARQ base."""
        index = self.counts[cell]
        new, llrs = self.stim.reprocess(first, bits, rv=rv, combine=1, **changes)
        new.tag = cell << 14 | (index + 1)
        fields = {f.name: getattr(new, f.name) for f in dataclasses.fields(seg.Descriptor)}
        out = sched.Descriptor(**fields)
        if deadline is not None:
            out.deadline_valid, out.deadline = 1, deadline
        size = 1 << self.ring_log2[cell]
        self.model.descriptors[cell][index % size] = out
        self.preload.write(self.desc_base(cell) + 64 * (index % size), out.pack(), record=False)
        beats = self.stim.beats(new.tag, llrs)
        self.streams[new.tag] = (cell, beats, "req")
        self.model.streams[new.tag] = beats
        self.counts[cell] += 1
        return out

    def prior(self, desc, bits):
        self.stim.preload_prior(desc, bits)
        self.preload.data.update(self.stim.preload.data)

    def desc_error(self, cell, index):
        self.model.desc_faults.add((cell, index))
        self.faults.append(("slverr_sys", self.desc_base(cell) + 64 * index + 16))

    def cmpl_error(self, cell, index):
        self.model.cmpl_faults.add((cell, index))
        self.faults.append(("slverr_sys", self.cmpl_base(cell) + 32 * index))

    def beats_of(self, tag):
        return len(self.streams[tag][1])

    def block_beats(self, desc, blocks):
        """Beats that carry the LLRs of the first blocks, the last one partly."""
        sg = seg.validate(desc)[1]
        return -(-sum(sg.e[:blocks]) // top.BEAT_LLRS)

    def reset(self, cycles=20):
        """Reset in mid-traffic. Jobs so far are left unchecked, their HARQ images allowed."""
        self.wait("reset", cycles)
        for job in self.model.jobs:
            if job.sg is not None:
                self.extra_harq.append((job.desc.harq_base, job.desc.harq_base + harq.STRIDE * job.sg.c))
        self.model.reset()
        self.counts = [0] * sched.MAX_CELLS
        self.ring_offset = RESET_RING_OFFSET
        self.model.descriptors = [dict() for _ in range(sched.MAX_CELLS)]

    # FILES

    def max_cycles(self):
        if self.slot_bound:
            return self.busy_until + self.slot_bound
        cycles = 50_000 + self.busy_until
        lat = max(self.latency["sys"][1], self.latency["harq"][1], self.source_latency[1])
        for cell, beats, _ in self.streams.values():
            cycles += 400 + 4 * lat + 2 * len(beats)
        for job in self.model.jobs:
            if job.sg is not None:
                cycles += job.sg.c * (job.desc.max_iter * 2500 + 40 * lat + 2000)
        return cycles

    def write(self, out):
        memory = top.Memory()
        memory.data.update(self.preload.data)
        expectations = sched.evaluate(self.model, memory, self.faults, self.any_jobs, self.check_harq)
        for exp in expectations:
            if exp.job.tag in self.ties and exp.job.desc is not None:
                sched.allow_deadline(exp, memory)
        files = {}

        def emit(name, line):
            files.setdefault(name, []).append(line)

        # CONFIGURATION
        for key, value in (
            ("dtx_thresh", self.model.dtx_thresh),
            ("timeout", self.model.timeout),
            ("max_cycles", self.max_cycles()),
            ("sys_lat_min", self.latency["sys"][0]),
            ("sys_lat_max", self.latency["sys"][1]),
            ("harq_lat_min", self.latency["harq"][0]),
            ("harq_lat_max", self.latency["harq"][1]),
            ("gap_pct", self.gap_pct),
            ("cells", self.cells),
            ("source_lat_min", self.source_latency[0]),
            ("source_lat_max", self.source_latency[1]),
            ("cancel_beats_max", self.cancel_beats_max),
        ):
            emit("config.txt", f"{key} {value}")
        for cell in range(self.cells):
            emit(
                "config.txt",
                f"cell {cell} {self.desc_base(cell):x} {self.cmpl_base(cell):x} {self.ring_log2[cell]} "
                f"{self.counts[cell]}",
            )

        # STIMULUS
        files["mem_init.txt"] = [f"{a:x} {p.hex()}" for a, p in gen_top.chunks(self.preload.data, sorted(self.preload.data))]
        files["commands.txt"] = list(self.commands)
        files["streams.txt"] = []
        for tag, (cell, beats, order) in self.streams.items():
            emit("streams.txt", f"stream {cell} {tag:04x} {len(beats)} {order}")
            for beat in beats:
                emit("streams.txt", f"{beat.tuser:04x} {beat.tlast} {beat.data[::-1].hex()}")
        if self.holds:
            files["source.txt"] = [f"hold {tag:04x} {beat}" for tag, beat in self.holds]
        if self.certain_order and self.model.mode:
            files["requests.txt"] = [f"{cell} {tag:04x} {cancel}" for cell, tag, cancel in self.model.requests]
        if self.faults:
            files["faults.txt"] = [f"{kind} {addr:x}" for kind, addr in self.faults]

        # EXPECTED RESULTS
        for note in self.notes:
            emit("expect.txt", f"# {note}")
        ranges = set(self.extra_harq)
        for exp in sorted(expectations, key=lambda e: (e.job.cell, e.job.index)):
            job = exp.job
            deadline = job.desc.deadline if job.desc is not None else 0
            valid = job.desc.deadline_valid if job.desc is not None else 0
            emit(
                "sched_jobs.txt",
                f"{job.cell} {job.index} {job.tag:04x} {exp.cls} {exp.status:02x} {exp.flags:03x} {valid} {deadline:x}",
            )
            emit(
                "expect.txt",
                f"# cell {job.cell} job {job.index} tag {job.tag:04x} seq {job.seq} {exp.cls} "
                f"status {exp.status:02x} flags {exp.flags:03x}",
            )
            ranges |= {(a, a + n) for a, n in exp.harq}
            if exp.cls == "exact":
                _, record, mask = exp.records[0]
                memory.write(exp.record_addr, record)
                for offset, bits in enumerate(mask):
                    if bits != 0xFF:
                        memory.masks[exp.record_addr + offset] = bits
                continue
            emit("outcomes.txt", f"job {job.cell} {job.index} {job.tag:04x} {exp.cls} {job.sg.c}")
            for r, forms in enumerate(exp.blocks):
                emit("outcomes.txt", f"hard {job.cell} {job.index} {r} {forms.hard_addr:x} {forms.hard.hex()}")
                for name, line in (("d", forms.decoded), ("a", forms.aborted)):
                    if line is not None:
                        emit(
                            "outcomes.txt",
                            f"report {job.cell} {job.index} {r} {name} {line['pass']} "
                            f"{job.desc.rpt_addr + 16 * r:x} {line['bytes'].hex()} {line['mask'].hex()}",
                        )
            for form, record, mask in exp.records:
                emit(
                    "outcomes.txt",
                    f"record {job.cell} {job.index} {form} {exp.record_addr:x} {record.hex()} {mask.hex()}",
                )

        harq_ranges = [(a, b) for a, b in ranges]
        skip = set(memory.unchecked)
        for addr in sorted(memory.written):
            length = memory.written[addr]
            if (addr, length) in skip:
                continue
            if not self.check_harq and any(a <= addr < b for a, b in harq_ranges):
                continue
            payload = memory.read(addr, length)
            for offset in range(0, length, 64):
                emit("expect.txt", f"{addr + offset:x} {payload[offset:offset + 64].hex()}")
        files["harq_allowed.txt"] = [f"{a:x} {b:x}" for a, b in sorted(ranges)]
        if memory.masks:
            files["expect_mask.txt"] = [f"{a:x} {m:02x}" for a, m in sorted(memory.masks.items())]

        os.makedirs(out, exist_ok=True)
        for name, lines in files.items():
            with open(os.path.join(out, name), "w", encoding="ascii") as handle:
                handle.write("".join(line + "\n" for line in lines))
        return expectations

    def finish(self):
        """Wait for every completion and read the per-cell counters where they are certain."""
        for cell in range(self.cells):
            done = sum(1 for job in self.model.completions if job.cell == cell)
            if done:
                self.wait("wait_cmpl", cell, done)
        if self.any_jobs:
            return
        for cell in range(self.cells):
            self.rd(PAGE * cell + sched.CNT_CMPL)
            self.rd(PAGE * cell + sched.CNT_MISS)
        self.rd(sched.IRQ_STATUS, 0xFFE)


def deadline_draw(rng, low, high):
    return TIME_START + int(rng.integers(low, high))


# TESTS


def t_order(run):
    """Every cell keeps a staged head, so each request is decided by the order rule."""
    run.start()
    first = run.job(0, TIME_START + 900_000, shape="long")
    run.hold(first.tag, 0)
    for cell in range(4):
        for _ in range(4):
            deadline = deadline_draw(run.rng, 1000, 200_000)
            if run.rng.random() < 0.2:
                deadline = TIME_START + 50_000  # ties over cells
            run.job(cell, deadline, shape="long")
    run.post(0)
    run.enable(0)
    run.wait("wait_requested", 0, f"{first.tag:04x}")
    for cell in (1, 2, 3):
        run.post(cell)
        run.enable(cell)
    for cell in range(4):
        run.wait("wait_fetched", cell, 1 if cell == 0 else 0)
    run.wait("delay", 500)
    run.release(first.tag)
    run.finish()
    run.notes.append("every request after the first is chosen among four staged heads")


def t_slack(run):
    slack = [4000, 1500, 30_000, 900_000]
    run.start(slack=slack)
    first = run.job(0, TIME_START + 500, shape="long")
    run.hold(first.tag, 0)
    run.desc_error(1, 0)
    run.job(1, TIME_START + 700, shape="long")  # read with an error
    run.job(1, TIME_START + 1200, shape="long")  # due right after the descriptor error at the head
    run.job(1, shape="long")
    run.job(2, shape="long")
    run.job(2, TIME_START + 20_000, shape="long")
    run.job(3, shape="long")  # key far behind every deadline, still moves once they are gone
    for number in range(4):
        run.job(0, TIME_START + 2000 + 1500 * number, shape="long")
        run.job(3, TIME_START + 2500 + 1500 * number, shape="long")
    run.post(0)
    run.enable(0)
    run.wait("wait_requested", 0, f"{first.tag:04x}")
    for cell in (1, 2, 3):
        run.post(cell)
        run.enable(cell)
    for cell in range(4):
        run.wait("wait_fetched", cell, 1 if cell in (0, 1) else 0)
    run.wait("delay", 500)
    run.release(first.tag)
    run.finish()
    run.notes.append("cell 1 has a descriptor error at its head, cells 1 to 3 deadline-free jobs with SLACK keys")


def t_no_stream(run):
    run.start()
    run.wr(sched.TIMEOUT, 0)
    before = run.job(1, TIME_START + 5000, shape="two")
    run.hold(before.tag, 0)
    run.job(1, TIME_START - 10, shape="one")  # late at entry
    run.job(1, TIME_START + 5000, override={"qm": 3}, accepted=False)
    run.job(1, TIME_START + 5000)
    run.desc_error(1, 3)
    run.job(1, TIME_START + 5000, tag=0x0007, accepted=False)  # tag of cell 0
    after = run.job(1, TIME_START + 6000, shape="two")
    run.job(2, TIME_START - 20, shape="two")
    run.job(2, TIME_START + 7000, shape="one")
    run.post(1)
    run.enable(1)
    run.wait("wait_requested", 1, f"{before.tag:04x}")
    run.post(2)
    run.enable(2)
    run.wait("wait_fetched", 1, 5)
    run.wait("wait_fetched", 2, 1)
    run.wait("delay", 500)
    run.release(before.tag)
    run.finish()
    run.notes.append(f"jobs without a stream sit between requested jobs {before.tag:04x} and {after.tag:04x}")


def t_late_flush_retx(run):
    run.start()
    bits = run.rng.integers(0, 2, 3000).astype(np.uint8)
    flush = run.job(2, TIME_START - 100, tbs=3000, bg2=1, rate=0.6, process=0, tb_bits=bits)
    run.prior(flush, bits)
    run.combine_on(2, flush, bits, deadline=TIME_START + 9000, rv=0)
    run.job(3, TIME_START + 8000, shape="two")
    run.post(2)
    run.post(3)
    run.enable(2, 3)
    run.finish()
    run.notes.append("flush job 0 of cell 2 is late at entry on a valid image, job 1 combines on its base")


def t_cancel(run):
    run.start()
    early = [run.job(1, TIME_START + 1000, shape="two"), run.job(2, TIME_START + 2000, shape="two"),
             run.job(3, TIME_START + 3000, shape="three")]
    positions = [0, 1, run.block_beats(early[2], 1) + 5 + int(run.rng.integers(0, 20))]
    for desc, beat in zip(early, positions):
        run.hold(desc.tag, beat)
    for cell in range(4):
        run.job(cell, TIME_START + FAR, shape="one")
    for cell in range(4):
        run.post(cell)
    run.enable(1, 2, 3, 0)
    for desc, beat, cell in zip(early, positions, (1, 2, 3)):
        if beat:
            run.wait("wait_beats", f"{desc.tag:04x}", beat)
            run.wait("delay", DRAIN_DELAY)
        else:
            run.wait("wait_requested", cell, f"{desc.tag:04x}")
        run.time(desc.deadline)
        run.wait("wait_cancelled", cell, f"{desc.tag:04x}")
    run.finish()
    run.notes.append(f"cancels before the stream, after beat 1 and after beat {positions[2]}")


def t_preempt(run):
    """The deadline passes once the block has left rate recovery, at delays aimed at the
    engine's load, a row, the check-only pass and the CRC check of early termination. The
    completion of the job ahead fails, so the preempted job cannot complete before TIME
    is written."""
    run.start()
    victim_shape = dict(tbs=8000, bg2=0, rate=0.5)
    probe = seg.validate(run.job(0, TIME_START + FAR, shape=victim_shape))[1]
    rows = top.rows_cycles(0, (1 << 66) - 1)
    load = top.SETUP_CYCLES + probe.n // probe.zc + 2
    readout = top.readout_cycles(probe)
    aims = [
        ("load", seg.ET_OFF, int(run.rng.integers(2, load))),
        ("mid-row", seg.ET_OFF, load + 2 * rows + int(run.rng.integers(0, rows))),
        ("check pass", seg.ET_OFF, load + 8 * rows + int(run.rng.integers(0, rows // 2))),
        ("CRC check", seg.ET_CRC, load + rows + top.DECISION_DRAIN + int(run.rng.integers(0, readout))),
    ]
    run.post(0)
    run.enable(0)
    for number, (name, et, delay) in enumerate(aims):
        cell = number % 3 + 1
        deadline = TIME_START + 1000 * (number + 1)
        blocker = run.job(cell, TIME_START + FAR, shape="one")
        run.cmpl_error(cell, run.counts[cell] - 1)
        victim = run.job(cell, deadline, shape=victim_shape, et=et, ebn0=6.0)
        run.model.hold_decode(victim.tag)
        run.post(cell)
        run.enable(cell)
        run.wait("wait_harq_writes", f"{victim.tag:04x}", 1)
        run.wait("delay", delay)
        run.time(deadline)
        run.model.release_decode(victim.tag)
        run.wait("wait_rd", f"{sched.IRQ_STATUS:03x}", f"{sched.IRQ_FATAL:x}", f"{sched.IRQ_FATAL:x}")
        run.rd(sched.FATAL_CELL)
        run.rd(sched.FATAL_INDEX)
        run.wr(sched.IRQ_STATUS, sched.IRQ_FATAL)
        run.wr(sched.RESTART, 1)
        run.notes.append(
            f"{name}: deadline of {victim.tag:04x} passes {delay} cycles after its first HARQ write, "
            f"behind the failed completion of {blocker.tag:04x}"
        )
    run.job(0, TIME_START + FAR, shape="two")
    run.post(0)
    run.finish()


def t_late_stages(run):
    run.start()
    run.latency = {"sys": (10, 40), "harq": (200, 300)}

    # HARQ prefill of a combine job, with the stream held after one beat
    bits = run.rng.integers(0, 2, 4008).astype(np.uint8)
    base = run.job(1, TIME_START + FAR, tbs=4008, bg2=1, rate=0.5, process=0, tb_bits=bits)
    run.post(1)
    run.enable(1)
    run.wait("wait_cmpl", 1, 1)
    retx = run.combine_on(1, base, bits, deadline=TIME_START + 1000)
    run.any_jobs.add((1, 1))
    run.hold(retx.tag, 1)
    run.post(1)
    run.wait("wait_harq_reads", f"{retx.tag:04x}", 1)
    run.time(TIME_START + 1000)
    run.wait("wait_cancelled", 1, f"{retx.tag:04x}")

    # write-back of a flush job whose stream has ended
    flush = run.job(2, TIME_START + 2000, shape="one")
    run.model.hold_decode(flush.tag)
    run.post(2)
    run.enable(2)
    run.wait("wait_harq_writes", f"{flush.tag:04x}", 2)
    run.time(TIME_START + 2000)
    run.model.release_decode(flush.tag)

    # the completion waits behind a failed completion write
    first = run.job(3, TIME_START + FAR, shape="two")
    waiting = run.job(3, TIME_START + 3000, shape="one")
    run.cmpl_error(3, 0)
    run.post(3)
    run.enable(3)
    run.wait("wait_rd", f"{sched.IRQ_STATUS:03x}", f"{sched.IRQ_FATAL:x}", f"{sched.IRQ_FATAL:x}")
    run.wait("wait_written", f"{waiting.rpt_addr:x}")
    run.time(TIME_START + 3000)
    run.rd(sched.FATAL_CELL)
    run.rd(sched.FATAL_INDEX)
    run.wr(sched.IRQ_STATUS, sched.IRQ_FATAL)
    run.wr(sched.RESTART, 1)
    run.finish()
    run.notes.append(f"{retx.tag:04x} late in HARQ prefill, {flush.tag:04x} in write-back, {waiting.tag:04x} "
                     f"while its completion waits behind {first.tag:04x}")


def t_abort_tie(run):
    run.start()
    ahead = run.job(1, TIME_START + FAR, shape="two")
    run.hold(ahead.tag, 2)
    step = 1 + (run.seed - 1) % 4
    deadline = TIME_START + 5000
    tied = run.job(2, deadline, shape="one")
    staged = run.job(3, TIME_START + 4000, shape="one")
    run.post(1)
    run.enable(1)
    run.wait("wait_beats", f"{ahead.tag:04x}", 2)
    run.post(2)
    run.enable(2)
    run.wait("wait_requested", 2, f"{tied.tag:04x}")
    run.post(3)
    run.enable(3)
    run.wait("wait_fetched", 3, 0)
    run.wait("delay", 500)
    run.abort(staged.tag)
    run.rd(sched.ABORT_STATUS)

    # TIME ticks every cycle here, so the deadline is reached about when the ABORT write lands
    run.wr(sched.TIME_DIV, 0)
    run.commands.append(f"wr {sched.TIME:03x} {deadline - step:x}")
    run.commands.append(f"wr {sched.ABORT:03x} {1 << 31 | tied.tag:x}")
    run.model.abort_with_time(tied.tag, deadline)
    run.rd(sched.ABORT_STATUS)
    run.wr(sched.TIME_DIV, TIME_DIV_SLOW)
    run.release(ahead.tag)
    run.finish()
    run.ties.append(tied.tag)
    run.notes.append(f"ABORT of {tied.tag:04x} written {step} ticks after TIME was set {step} below its deadline")


def t_time(run):
    near_wrap = 0xFFFF_FF00
    run.start(time=near_wrap)
    first = run.job(0, near_wrap + 0x800, shape="long")
    run.hold(first.tag, 0)
    run.job(1, 0xFFFF_FF80, shape="long")  # before the wrap, late while it is the head
    run.job(1, 0xFFFF_FFF0 + 0x400, shape="long")  # past the wrap
    run.job(2, 0x0000_0200, shape="long")
    run.job(2, near_wrap + (1 << 30) + WINDOW_MARGIN, shape="one", accepted=False)  # outside the window
    run.job(3, 0x0000_0100, shape="long", tag=1 << 14 | 0x3F, accepted=False)  # tag of cell 1
    run.job(3, near_wrap + 0x90, shape="long")
    run.post(0)
    run.enable(0)
    run.wait("wait_requested", 0, f"{first.tag:04x}")
    for cell in (1, 2, 3):
        run.post(cell)
        run.enable(cell)
        run.wait("wait_fetched", cell, 1)
    run.wait("delay", 500)
    # forward past the first deadlines, then back
    run.time(near_wrap + 0x90)
    run.wait("delay", 200)
    run.time(near_wrap)
    run.release(first.tag)
    run.finish()
    run.notes.append("TIME starts 256 ticks below the wrap, moves past two deadlines and is written back")


def t_mode(run):
    run.start(mode=0)
    run.rd(sched.MODE)
    held = run.job(0, order="ring", shape="two")
    run.job(0, order="ring")
    run.hold(held.tag, 3)
    run.post(0)
    run.enable(0)
    run.wait("wait_beats", f"{held.tag:04x}", 3)
    run.wr(sched.MODE, 1)
    run.rd(sched.MODE)
    run.rd(sched.IRQ_STATUS, sched.IRQ_MODE_ERR)
    run.wr(sched.IRQ_STATUS, sched.IRQ_MODE_ERR)
    run.release(held.tag)
    run.wait("wait_cmpl", 0, 2)
    run.wr(sched.CTRL, 0)
    run.wait("wait_idle")
    run.wr(sched.MODE, 1)
    run.rd(sched.MODE)
    run.rd(sched.IRQ_STATUS, sched.IRQ_MODE_ERR)
    for cell in range(4):
        run.job(cell, TIME_START + 3000 - 500 * cell, shape="two")
    for cell in range(4):
        run.post(cell)
    run.enable(3, 2, 1, 0)
    run.finish()
    run.certain_order = False
    run.notes.append("MODE written while busy in in-order mode and then while idle")


def t_cmpl_fault(run):
    run.start()
    for cell in (1, 2, 3):
        for number in range(3):
            run.job(cell, TIME_START + 1000 * (cell + 3 * number), shape="one")
    run.cmpl_error(2, 1)
    for cell in (1, 2, 3):
        run.post(cell, 3)
    run.enable(1, 2, 3)
    run.wait("wait_rd", f"{sched.IRQ_STATUS:03x}", f"{sched.IRQ_FATAL:x}", f"{sched.IRQ_FATAL:x}")
    run.rd(sched.FATAL_CELL)
    run.rd(sched.FATAL_INDEX)
    for cell in range(4):
        run.rd(PAGE * cell + sched.STATUS, 2)
    halted = run.job(0, TIME_START + FAR, shape="one")
    run.post(0)
    run.enable(0)
    run.wait("delay", 2000)
    run.rd(sched.DESC_HEAD)
    run.wr(sched.IRQ_STATUS, sched.IRQ_FATAL)
    run.wr(sched.RESTART, 1)
    run.finish()
    run.certain_order = False
    run.notes.append(f"the completion of cell 2 job 1 fails, {halted.tag:04x} is posted while every cell is halted")


def t_shared_base(run):
    run.start()
    bits = run.rng.integers(0, 2, 4008).astype(np.uint8)
    first = run.job(1, TIME_START + 1000, tbs=4008, bg2=1, rate=0.6, process=7, tb_bits=bits, ebn0=1.5)
    run.job(1, TIME_START + 4000, shape="one")
    run.combine_on(2, first, bits, deadline=TIME_START + 2000, ebn0=3.0)
    run.job(2, TIME_START + 3000, shape="two")
    run.combine_on(3, first, bits, deadline=TIME_START + 2500, ebn0=3.0)
    run.hold(first.tag, 0)
    run.post(1)
    run.enable(1)
    run.wait("wait_requested", 1, f"{first.tag:04x}")
    run.post(2)
    run.post(3)
    run.enable(2, 3)
    run.wait("wait_fetched", 3, 0)
    run.wait("delay", 500)
    run.release(first.tag)
    run.finish()
    run.notes.append("cells 1, 2 and 3 use one HARQ base, in the order of their deadlines")


def t_reset(run):
    run.start()
    firsts = []
    for cell in range(4):
        firsts.append(run.job(cell, deadline_draw(run.rng, 1000, 4000), shape="two"))
        held = run.job(cell, deadline_draw(run.rng, 5000, 9000), shape="two")
        run.hold(held.tag, 7)

    # A held job requested ahead of a first job would stop that job's stream behind its own,
    # because the source keeps request order. Post the held jobs only once every first job
    # has its request.
    for cell in range(4):
        run.post(cell, 1)
    run.enable(0, 1, 2, 3)
    for cell, first in enumerate(firsts):
        run.wait("wait_requested", cell, f"{first.tag:04x}")
    for cell in range(4):
        run.post(cell)
    run.wait("wait_cmpl", 0, 1)
    run.wait("delay", int(run.rng.integers(0, 3000)))
    run.reset()
    run.rd(0x000)
    run.rd(sched.MODE)
    run.rd(PAGE * 2 + sched.SLACK)
    run.rd(PAGE * 1 + sched.CTRL)
    run.rd(sched.IRQ_STATUS)
    run.start()
    for cell in range(4):
        run.job(cell, deadline_draw(run.rng, 1000, 9000), shape="one")
        run.job(cell, deadline_draw(run.rng, 1000, 9000), shape="two")
    for cell in range(4):
        run.post(cell)
    run.enable(0, 1, 2, 3)
    run.finish()
    run.certain_order = False
    run.notes.append("reset while the second job of every cell is held, then new rings and jobs")


def t_random(run):
    run.start(ring_log2=5)
    run.wr(sched.TIMEOUT, 20000)
    posts = []
    for cell in range(4):
        cycle = 0
        for number in range(int(run.rng.integers(4, 8))):
            kind = run.rng.choice(["ok", "ok", "ok", "none", "late", "reject", "cell", "window", "desc"])
            shape = run.rng.choice(["one", "two", "long"])
            deadline = deadline_draw(run.rng, 1000, 100_000)
            if kind == "ok":
                run.job(cell, deadline, shape=shape)
            elif kind == "none":
                run.job(cell, shape=shape)
            elif kind == "late":
                run.job(cell, TIME_START - int(run.rng.integers(1, 1 << 20)), shape=shape)
            elif kind == "reject":
                run.job(cell, deadline, override={"max_iter": 0}, accepted=False)
            elif kind == "cell":
                run.job(cell, deadline, tag=((cell + 1) % 4) << 14 | 0x3000 | number, accepted=False)
            elif kind == "window":
                run.job(cell, TIME_START + (1 << 30) + WINDOW_MARGIN + int(run.rng.integers(0, 1 << 20)),
                        accepted=False)
            else:
                run.desc_error(cell, run.counts[cell])
                run.job(cell, deadline, shape=shape)
            cycle += int(run.rng.integers(0, 3000))
            posts.append((cycle, cell, run.counts[cell]))
    for cell in range(4):
        run.enable(cell)
    for cycle, cell, upto in sorted(posts):
        run.at(cycle)
        run.post(cell, upto)
    run.finish()
    run.certain_order = False
    run.notes.append("random posts over four cells, deadlines far from TIME or already past")


def slot_traffic(run, slots, loads, deadline_mode=True, any_slots=()):
    """Three cells with one large RV2 job per slot, the fourth with small jobs at random times."""
    run.latency = {"sys": (100, 100), "harq": (100, 100)}
    run.gap_pct = 0
    run.check_harq = False
    run.cancel_beats_max = 63
    run.certain_order = False
    run.slot_bound = 3 * SLOT_CYCLES
    capacity = SLOT_CYCLES // BLOCK_CYCLES
    events = []
    for slot in range(slots):
        start = slot * SLOT_CYCLES + 2000
        blocks = max(1, round(loads[slot] * capacity * 0.92 / 3))
        tbs = LARGE_BLOCK_TBS * blocks - 24
        for cell in range(3):
            events.append((start, cell, dict(tbs=tbs, qm=8, layers=4, rv=2, rate=0.92, ebn0=6.0), start + 3 * SLOT_CYCLES // 2))
        small_count = max(1, round(loads[slot] * capacity * 0.08 / 0.5))
        for _ in range(small_count):
            post = start + int(run.rng.integers(0, SLOT_CYCLES - 20_000))
            events.append((post, 3, dict(tbs=2000, bg2=1, rate=0.5, qm=4), post + SLOT_CYCLES))
    events.sort(key=lambda event: event[0])

    # The work of an overloaded slot runs on to its deadline aborts, and the next slot's own
    # work follows it, so a job due before both have drained may miss and is left open.
    backlog_end = max((slot * SLOT_CYCLES + 2000 + 3 * SLOT_CYCLES // 2 for slot in any_slots), default=None)
    per_cell = [sum(1 for e in events if e[1] == cell) for cell in range(4)]
    size_log2 = max(4, int(np.ceil(np.log2(max(per_cell) if deadline_mode else len(events)))))
    run.start(mode=int(deadline_mode), time=0, time_div=0, ring_log2=size_log2)
    for cell in range(4 if deadline_mode else 1):
        run.enable(cell)
    for post, cell, shape, deadline in events:
        ring = cell if deadline_mode else 0
        tag = cell << 14 | (run.counts[ring] + 1) if deadline_mode else run.counts[0] + 1
        run.model.set_time(post)
        run.job(ring, deadline, shape=shape, tag=tag, order="req" if deadline_mode else "ring")
        slot = (post - 2000) // SLOT_CYCLES
        carried = backlog_end is not None and deadline < backlog_end + loads[slot] * SLOT_CYCLES
        if slot in any_slots or carried:
            run.any_jobs.add((ring, run.counts[ring] - 1))
        run.at(post)
        run.post(ring)
    run.notes.append(f"{slots} slots of {SLOT_CYCLES} cycles at loads {loads}, in-order" if not deadline_mode
                     else f"{slots} slots of {SLOT_CYCLES} cycles at loads {loads}")


def t_mixed(run):
    slot_traffic(run, 2, [0.9, 0.9])


def t_mixed_inorder(run):
    slot_traffic(run, 2, [0.9, 0.9], deadline_mode=False)


def t_overload(run):
    slot_traffic(run, 2, [1.5, 0.7], any_slots=(0,))


TESTS = {
    "sched_order": t_order,
    "sched_slack": t_slack,
    "sched_no_stream": t_no_stream,
    "sched_late_flush_retx": t_late_flush_retx,
    "sched_cancel": t_cancel,
    "sched_preempt": t_preempt,
    "sched_late_stages": t_late_stages,
    "sched_abort_tie": t_abort_tie,
    "sched_time": t_time,
    "sched_mode": t_mode,
    "sched_cmpl_fault": t_cmpl_fault,
    "sched_shared_base": t_shared_base,
    "sched_reset": t_reset,
    "sched_random": t_random,
    "sched_mixed": t_mixed,
    "sched_mixed_inorder": t_mixed_inorder,
    "sched_overload": t_overload,
}


def build(name, seed):
    run = SchedRun(seed)
    TESTS[name](run)
    return run


def main():
    parser = argparse.ArgumentParser(description="Deadline scheduling vectors")
    parser.add_argument("--test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out")
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()
    if args.list:
        print("\n".join(TESTS))
        return 0
    if args.test not in TESTS or not args.out:
        parser.error("--test NAME and --out DIR are required, see --list")
    expectations = build(args.test, args.seed).write(args.out)
    for exp in expectations:
        job = exp.job
        print(f"cell {job.cell} job {job.index} tag {job.tag:04x} seq {job.seq} {exp.cls} status {exp.status:02x}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
