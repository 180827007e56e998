import argparse
import copy
import os
import re
import sys

import numpy as np

from . import filler_search, harq, seg, top, tx, uci_mux

OUT_BASE = 0x2000_0000
OUT_STRIDE = 0x4_0000
RPT_BASE = 0x3000_0000
RPT_STRIDE = 0x1000
HARQ_BASE = 0x4000_0000
HARQ_PROCESS_STRIDE = 0x60_0000
# The retransmission of dr14_retx_same_cycle takes its next stream beat 371 cycles after
# its last descriptor beat, a few cycles after its validation. The completion response of
# the older job is swept over the cycles before that, one offset per round, so seeds 1 to 6
# take every offset once.
MEET_FIRST = 358
MEET_SPAN = 18
# overrun_at_record releases the write responses of its overrun job FLAG_FIRST to
# FLAG_FIRST + FLAG_SPAN - 1 cycles after it releases the held extra beat, one offset per
# seed. The last response then follows the beat by 1 to 6 cycles.
FLAG_FIRST = 0
FLAG_SPAN = 6
# A job validated after an earlier one has left the table gets its last descriptor beat this
# many cycles after the completion response of the earlier job.
DEPART_GAP = 20
# The tail tests run at TIMEOUT 200 with 425-beat jobs, so more than 200 drop or discard
# cycles pass while the next job is current. The stall of tail_stall outlasts the timeout.
TAIL_TIMEOUT = 200
TAIL_STALL = 600
TAIL_LLRS = 6800


class TopRun:
    def __init__(self, seed, ring_log2=4):
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.cfg = top.Config(ring_log2=ring_log2)
        self.descriptors = []
        self.streams = []  # beat list per job, in job order
        self.preload = top.Memory()
        self.faults = []
        self.latency = {"sys": (10, 40), "harq": (20, 100)}
        self.gap_pct = 10
        self.notes = []
        self.aborts = []  # (tag, when, arg)
        self.hold = None  # stream position held until every abort is written and the release below
        self.release_job = None  # the hold also lasts until this job has been fetched
        self.release_delay = 0  # cycles the hold lasts beyond that
        self.first_ring = None  # jobs in the first doorbell, the rest rung at the end of the hold
        self.engine_balance = False
        self.sys_write_hold = 0  # cycles the system write channel is held from its first address
        self.sys_aw_ready_pct = None  # AWREADY percentage of the system memory
        self.sys_w_before_aw = False  # system memory takes W beats before their address
        self.labels = None  # (kind, variant) per job in jobs.txt
        self.meets = []  # (first, second, offset): completion response of first against descriptor of second
        self.flag_meets = []  # (job, beat, offset): write responses of job against its held extra beat
        self.harq_orders = []  # (job, other): first HARQ read of job before the completion of other
        self.open_at_abort = set()  # jobs without beats whose abort lands before they close at the stream
        self.departed = {}  # job -> jobs before it that have left the table when it is validated

    # JOBS

    def add_job(
        self,
        tbs,
        crc_type=None,
        bg2=0,
        qm=2,
        layers=1,
        rv=0,
        combine=0,
        rate=0.6,
        g=None,
        max_iter=8,
        et=seg.ET_OFF,
        offset=1,
        process=None,
        lbrm=0,
        nref=0,
        ebn0=4.0,
        amplitude=10.0,
        tb_bits=None,
        tag=None,
        override=None,
        expect_ok=True,
    ):
        index = len(self.descriptors)
        if crc_type is None:
            crc_type = seg.CRC_24A if tbs > 3824 else seg.CRC_16
        geometry = seg.code_block_geometry(tbs, crc_type, bg2)
        c, kp = geometry[1], geometry[4]
        unit = qm * layers
        if g is None:
            g = max(unit * c, int(c * kp / rate) // unit * unit)
        process = index if process is None else process
        desc = seg.Descriptor(
            tag=0x100 + index if tag is None else tag,
            crc_type=crc_type,
            bg2=bg2,
            lbrm=lbrm,
            combine=combine,
            rv=rv,
            qm=qm,
            layers=layers,
            zc=geometry[6] or 0,
            max_iter=max_iter,
            et_mode=et,
            offset=offset,
            tbs=tbs,
            g=g,
            nref=nref,
            c_init=int(self.rng.integers(1 << 31)),
            harq_id=0x40 + process,
            harq_base=HARQ_BASE + HARQ_PROCESS_STRIDE * process,
            out_addr=OUT_BASE + OUT_STRIDE * index,
            rpt_addr=RPT_BASE + RPT_STRIDE * index,
            cookie=int(self.rng.integers(1 << 63)) | 1 << 63,
        )
        for key, value in (override or {}).items():
            setattr(desc, key, value)
        self.descriptors.append(desc)

        status, sg, _ = seg.validate(desc, self.cfg.lanes)
        assert (status == seg.ST_OK) == expect_ok, f"job {index} status {status:02x}"
        if status != seg.ST_OK:
            self.streams.append(self.beats(desc.tag, self.rng.integers(-128, 128, 40)))
            return desc, None, None
        if tb_bits is None:
            tb_bits = self.rng.integers(0, 2, tbs).astype(np.uint8)
        llrs = self.transmit(desc, sg, tb_bits, amplitude, ebn0)
        self.streams.append(self.beats(desc.tag, llrs))
        return desc, tb_bits, llrs

    def coded_bits(self, desc, sg, tb_bits):
        blocks = tx.code_blocks(tb_bits, desc.crc_type, sg)
        return np.concatenate([tx.transmit_block(b, desc.bg2, sg, e, desc.qm) for b, e in zip(blocks, sg.e)])

    def transmit(self, desc, sg, tb_bits, amplitude, ebn0):
        bits = tx.scramble_bits(self.coded_bits(desc, sg, tb_bits), desc.c_init)
        sigma = tx.sigma_for(amplitude, sg.b / desc.g, ebn0)
        return tx.noisy_llrs(bits, amplitude, sigma, self.rng)

    def beats(self, tag, llrs, tlast=True):
        llrs = np.asarray(llrs, dtype=np.int64)
        out = []
        for start in range(0, len(llrs), top.BEAT_LLRS):
            lanes = llrs[start : start + top.BEAT_LLRS]
            # lanes past G on the last beat carry junk, which must be ignored
            junk = self.rng.integers(-128, 128, top.BEAT_LLRS - len(lanes))
            data = (np.concatenate([lanes, junk]) & 0xFF).astype(np.uint8).tobytes()
            out.append(top.Beat(tag, 0, data))
        if out and tlast:
            out[-1].tlast = 1
        return out

    def reprocess(self, desc, tb_bits, llr_scale=None, **changes):
        """Retransmission of a transport block with some descriptor fields changed."""
        new = copy.copy(desc)
        index = len(self.descriptors)
        new.tag = 0x100 + index
        new.out_addr = OUT_BASE + OUT_STRIDE * index
        new.rpt_addr = RPT_BASE + RPT_STRIDE * index
        new.c_init = int(self.rng.integers(1 << 31))
        amplitude = changes.pop("amplitude", 10.0)
        ebn0 = changes.pop("ebn0", 4.0)
        for key, value in changes.items():
            setattr(new, key, value)
        status, sg, _ = seg.validate(new, self.cfg.lanes)
        assert status == seg.ST_OK
        self.descriptors.append(new)
        llrs = self.transmit(new, sg, tb_bits, amplitude, ebn0)
        self.streams.append(self.beats(new.tag, llrs))
        return new, llrs

    def preload_prior(self, desc, tb_bits, amplitude=10.0, ebn0=3.0):
        """Place the HARQ images a flush transmission of desc would leave behind."""
        scratch = TopRun(int(self.rng.integers(1 << 31)))
        flush = copy.copy(desc)
        flush.combine = 0
        flush.rv = 0
        _, sg, _ = seg.validate(flush, self.cfg.lanes)
        scratch.descriptors.append(flush)
        llrs = scratch.transmit(flush, sg, tb_bits, amplitude, ebn0)
        scratch.streams.append(scratch.beats(flush.tag, llrs))
        mem = top.Memory()
        results, _ = top.run(scratch.cfg, scratch.descriptors, sum(scratch.streams, []), mem)
        for addr, length in results[0].harq_writes:
            self.preload.write(addr, mem.read(addr, length), record=False)

    # ABORTS

    def stream_offset(self, job):
        return sum(len(stream) for stream in self.streams[:job])

    def abort(self, tag, when, arg):
        """Queue an ABORT write. when is 'beats' (stream position), 'harq_reads' or
        'harq_writes' (requests or responses inside the job's own HARQ images)."""
        assert when in ("beats", "harq_reads", "harq_writes")
        self.aborts.append((tag, when, arg))

    def abort_at_beat(self, job, beats):
        """Abort job after it has taken beats of its own stream, with the stream held there."""
        self.hold = self.stream_offset(job) + beats
        self.abort(self.descriptors[job].tag, "beats", self.hold)

    def validate_after(self, first, second):
        """Validate job second only after job first, and every job before it, has left the table."""
        self.meets.append((first, second, -DEPART_GAP))
        self.departed[second] = first + 1

    def job_aborts(self):
        """The aborts that find their job, as the model sees them."""
        tags = {desc.tag: index for index, desc in enumerate(self.descriptors)}
        beats = [beat for stream in self.streams for beat in stream]
        found = {}
        for tag, _, _ in self.aborts:
            if tag not in tags:
                continue
            index = tags[tag]
            cut = None
            if self.hold is not None:
                taken = sum(1 for beat in beats[: self.hold] if beat.tuser == tag)
                if taken < len(self.streams[index]) or index in self.open_at_abort:
                    cut = taken
            found[index] = top.JobAbort(cut_beats=cut)
        return found

    # MODEL AND FILES

    def evaluate(self):
        mem = top.Memory()
        mem.data.update(self.preload.data)
        faults = [("sys" if kind == "slverr_sys" else "harq", addr) for kind, addr in self.faults]
        beats = [beat for stream in self.streams for beat in stream]
        results, dropped = top.run(self.cfg, self.descriptors, beats, mem, faults, self.job_aborts(), self.departed)
        return mem, results, dropped, beats

    def max_cycles(self):
        cycles = 20000
        lat = max(self.latency["sys"][1], self.latency["harq"][1])
        for desc in self.descriptors:
            status, sg, _ = seg.validate(desc, self.cfg.lanes)
            cycles += 200 + 2 * lat
            if status == seg.ST_OK:
                cycles += 2 * desc.g // top.BEAT_LLRS
                cycles += sg.c * (desc.max_iter * 2500 + 40 * lat + 2000)
        return cycles + self.sys_write_hold

    def bound_applies(self):
        """The run keeps to the conditions of the completion-time bound."""
        slowest = max(self.latency["sys"][1], self.latency["harq"][1])
        held = self.aborts or self.sys_write_hold or self.meets or self.flag_meets or self.hold is not None
        held = held or self.sys_aw_ready_pct is not None
        # The bound is for uplink jobs; a downlink-only run has none to check.
        return slowest <= top.BOUND_LATENCY and not held and bool(self.descriptors)

    def bound_lines(self, results):
        """jobs.txt: closing beat and decode allowance of every job."""
        closing, _ = closing_beats(self)
        lines = ["# index kind variant status closing_beat allowance_cycles"]
        for index, (desc, res) in enumerate(zip(self.descriptors, results)):
            kind, variant = self.labels[index] if self.labels else ("-", "-")
            allowance = 0
            if res.status in (seg.ST_OK, seg.ST_DECODE_FAIL, seg.ST_OUTPUT_ERR):
                _, sg, _ = seg.validate(desc, self.cfg.lanes)
                allowance = top.job_allowance(desc, sg, res.reports)
            close = "timeout" if closing[index] is None else str(closing[index])
            lines.append(f"{index} {kind} {variant} {res.status:02x} {close} {allowance}")
        return lines

    def write(self, out, bound=None):
        mem, results, dropped, beats = self.evaluate()
        size = 1 << self.cfg.ring_log2
        assert len(self.descriptors) <= size

        files = {}

        def emit(name, line):
            files.setdefault(name, []).append(line)

        cfg = self.cfg
        emit("config.txt", f"desc_base {cfg.desc_base:x}")
        emit("config.txt", f"cmpl_base {cfg.cmpl_base:x}")
        for key, value in (
            ("ring_log2", cfg.ring_log2),
            ("dtx_thresh", cfg.dtx_thresh),
            ("timeout", cfg.timeout),
            ("jobs", len(self.descriptors)),
            ("max_cycles", self.max_cycles()),
            ("sys_lat_min", self.latency["sys"][0]),
            ("sys_lat_max", self.latency["sys"][1]),
            ("harq_lat_min", self.latency["harq"][0]),
            ("harq_lat_max", self.latency["harq"][1]),
            ("gap_pct", self.gap_pct),
        ):
            emit("config.txt", f"{key} {value}")
        if self.engine_balance:
            emit("config.txt", "engine_balance 1")
        if self.sys_write_hold:
            emit("config.txt", f"sys_write_hold {self.sys_write_hold}")
        if self.sys_aw_ready_pct is not None:
            emit("config.txt", f"sys_aw_ready_pct {self.sys_aw_ready_pct}")
        if self.sys_w_before_aw:
            emit("config.txt", "sys_w_before_aw 1")
        for first, second, offset in self.meets:
            emit("config.txt", f"meet {first} {second} {offset}")
        for job, beat, offset in self.flag_meets:
            emit("config.txt", f"flag_meet {job} {beat} {offset}")
        for job, other in self.harq_orders:
            emit("config.txt", f"harq_before_cmpl {job} {other}")

        files["mem_init.txt"] = []
        for index, desc in enumerate(self.descriptors):
            emit("mem_init.txt", f"{cfg.desc_base + 64 * index:x} {desc.pack().hex()}")
        for addr, payload in chunks(self.preload.data, sorted(self.preload.data)):
            emit("mem_init.txt", f"{addr:x} {payload.hex()}")

        files["stream.txt"] = []
        for beat in beats:
            emit("stream.txt", f"{beat.tuser:04x} {beat.tlast} {beat.data[::-1].hex()}")

        for note in self.notes:
            emit("expect.txt", f"# {note}")
        emit("expect.txt", f"# dropped beats: {dropped['recent']} of closed jobs, {dropped['stray']} stray")
        for res, desc in zip(results, self.descriptors):
            fails = sum(1 for b in res.reports if not b["passed"])
            emit(
                "expect.txt",
                f"# job {res.index} tag {desc.tag:04x} status {res.status:02x} flags {res.flags:03x} "
                f"blocks {len(res.reports)} failed {fails} iterations {res.max_iterations}",
            )
        skip = set(mem.unchecked)
        for addr in sorted(mem.written):
            length = mem.written[addr]
            if (addr, length) in skip:
                continue
            length = min(length, mem.checked_length.get(addr, length))
            payload = mem.read(addr, length)
            for offset in range(0, length, 64):
                emit("expect.txt", f"{addr + offset:x} {payload[offset:offset + 64].hex()}")

        allowed = sorted({(a, a + n) for res in results for a, n in res.harq_writes})
        files["harq_allowed.txt"] = [f"{a:x} {b:x}" for a, b in allowed]
        if self.faults:
            files["faults.txt"] = [f"{kind} {addr:x}" for kind, addr in self.faults]
        if bound or (bound is None and self.bound_applies()):
            files["jobs.txt"] = self.bound_lines(results)
        if mem.masks:
            files["expect_mask.txt"] = [f"{addr:x} {mask:02x}" for addr, mask in sorted(mem.masks.items())]
        if self.aborts or self.hold is not None:
            known = {desc.tag for desc in self.descriptors}
            if self.hold is not None:
                emit("aborts.txt", f"hold {self.hold}")
            if self.release_job is not None:
                emit("aborts.txt", f"fetched {self.release_job}")
            if self.release_delay:
                emit("aborts.txt", f"delay {self.release_delay}")
            if self.first_ring is not None:
                emit("aborts.txt", f"ring {self.first_ring}")
            for tag, when, arg in self.aborts:
                emit("aborts.txt", f"abort {tag:04x} {when} {arg} {1 if tag in known else 2}")

        os.makedirs(out, exist_ok=True)
        for name, lines in files.items():
            with open(os.path.join(out, name), "w", encoding="ascii") as handle:
                handle.write("".join(line + "\n" for line in lines))
        return results


def closing_beats(run):
    """Index of the beat that closes each job at the stream, or None for the timeout."""
    faults = top.FaultSet([("sys" if k == "slverr_sys" else "harq", a) for k, a in run.faults])
    checked = top.validate_all(run.cfg, run.descriptors, faults, run.departed)
    jobs = top.stream_jobs(run.descriptors, checked)
    beats = [beat for stream in run.streams for beat in stream]

    # A prefix of the stream closes every job before the one the model reports
    # as never closing, so the closing beat is found by bisection.
    def open_job(count):
        try:
            top.police(jobs, beats[:count], 0)
        except ValueError as error:
            found = re.search(r"job (\d+) never closes", str(error))
            if found:
                return int(found.group(1))
            raise
        return len(jobs)

    result = []
    for index in range(len(jobs)):
        if open_job(len(beats)) <= index:
            result.append(None)
            continue
        low, high = 0, len(beats)
        while low < high:
            middle = (low + high) // 2
            if open_job(middle) > index:
                high = middle
            else:
                low = middle + 1
        result.append(low - 1)
    return result, len(beats)


def chunks(data, addresses, width=32):
    """Group a sparse byte map into runs of at most width bytes."""
    run_start = None
    run = bytearray()
    for addr in addresses:
        if run_start is not None and addr == run_start + len(run) and len(run) < width:
            run.append(data[addr])
            continue
        if run_start is not None:
            yield run_start, bytes(run)
        run_start, run = addr, bytearray([data[addr]])
    if run_start is not None:
        yield run_start, bytes(run)


# TESTS


def t_smoke(run):
    run.add_job(8192, rate=0.75, ebn0=4.5)


def t_qm_layers_rv(run):
    for qm, layers, rv, rate in ((1, 1, 0, 0.8), (2, 2, 3, 0.7), (4, 3, 1, 0.4), (6, 4, 2, 0.4), (8, 2, 0, 0.8)):
        run.add_job(8192, qm=qm, layers=layers, rv=rv, rate=rate, ebn0=4.5)


def t_multi_block(run):
    run.add_job(40016, qm=8, rate=0.8, ebn0=4.5, et=seg.ET_CRC)


def t_back_to_back(run):
    run.add_job(1000, bg2=1, rate=0.4, qm=4)
    run.add_job(5000, rate=0.7, qm=6, et=seg.ET_SYNDROME)
    run.add_job(3000, bg2=1, rate=0.5, qm=2, layers=2)
    run.add_job(504, rate=0.5, qm=2)
    run.add_job(5000, bg2=1, rate=0.5, qm=8, et=seg.ET_CRC)
    run.add_job(208, bg2=1, rate=0.3, qm=1)


def t_small_zc(run):
    run.add_job(8, crc_type=seg.CRC_NONE, bg2=1, g=40, qm=2, et=seg.ET_SYNDROME, ebn0=6.0)
    run.add_job(16, crc_type=seg.CRC_NONE, bg2=0, g=64, qm=1, ebn0=6.0)
    run.add_job(40, crc_type=seg.CRC_NONE, bg2=1, g=96, qm=4, ebn0=6.0)


def t_repetition(run):
    run.add_job(200, bg2=1, g=3000, qm=2, amplitude=4.0, ebn0=3.0)
    run.add_job(1000, g=8000, qm=4, rv=2, amplitude=30.0, ebn0=3.0)


def t_lbrm_rv3(run):
    desc, bits, _ = run.add_job(8192, lbrm=1, nref=12000, g=10400, qm=2)
    run.reprocess(desc, bits, rv=3, combine=1, g=10400)
    run.add_job(3000, bg2=1, lbrm=1, nref=4000, rv=3, g=6000, qm=2)


def t_crc16_single(run):
    run.add_job(3824, rate=0.6, et=seg.ET_CRC)
    run.add_job(2000, bg2=1, rate=0.5, et=seg.ET_CRC, qm=4)


def t_reject(run):
    run.cfg.ring_log2 = 5
    bad = [
        dict(tbs=1000, override={"crc_type": 3}),
        dict(tbs=1000, override={"crc_type": seg.CRC_24A}),
        dict(tbs=1004),
        dict(tbs=1000, override={"zc": 384}),
        dict(tbs=10000),
        dict(tbs=600376, bg2=1, g=600000),
        dict(tbs=1000, override={"qm": 3}),
        dict(tbs=1000, override={"layers": 5}),
        dict(tbs=1000, g=1001),
        dict(tbs=1000, lbrm=1, nref=100),
        dict(tbs=1000, override={"max_iter": 33}),
        dict(tbs=1000, override={"et_mode": 3}),
        dict(tbs=1000, override={"offset": 16}),
        dict(tbs=1000, override={"out_addr": OUT_BASE + 8}),
    ]
    for number, params in enumerate(bad):
        if number % 2 == 0:
            run.add_job(1000 + 8 * number, rate=0.5, qm=2)
        run.add_job(**params, expect_ok=False)
    twin, _, _ = run.add_job(6000, rate=0.5, qm=2)
    run.descriptors.append(copy.copy(twin))
    run.descriptors[-1].cookie ^= 0xFFFF
    run.streams.append([])
    run.add_job(800, rate=0.5)
    run.notes.append("DUP_TAG relies on its twin (the job before it) still being in the job table")


def t_combine(run):
    desc, bits, _ = run.add_job(8192, rate=0.85, ebn0=1.0, process=0)
    run.reprocess(desc, bits, rv=2, combine=1, ebn0=3.0)


def t_dr1_combine_load(run):
    run.latency = {"sys": (5, 10), "harq": (300, 500)}
    desc, bits, _ = run.add_job(24984, rate=0.8, qm=6, process=0, ebn0=2.0)
    run.reprocess(desc, bits, rv=2, combine=1, ebn0=3.0)


def t_dr2_flush_then_retx(run):
    run.latency = {"sys": (20, 20), "harq": (400, 400)}
    desc, bits, _ = run.add_job(6000, rate=0.8, et=seg.ET_SYNDROME, process=0, ebn0=1.5)
    run.reprocess(desc, bits, rv=2, combine=1, ebn0=3.0)
    run.add_job(2000, bg2=1, rate=0.5, process=1)


def t_dr6_dtx_flush(run):
    run.cfg.dtx_thresh = 20
    run.add_job(4000, rate=0.6, amplitude=30.0, process=0)
    desc, bits, _ = run.add_job(3000, bg2=1, rate=0.6, amplitude=3.0, process=1)
    run.reprocess(desc, bits, rv=0, combine=1, amplitude=30.0)


def t_qm_change_retx(run):
    desc, bits, _ = run.add_job(8192, qm=4, rate=0.8, ebn0=1.5, process=0)
    run.reprocess(desc, bits, rv=2, combine=1, qm=6, g=desc.g * 3 // 2 // 6 * 6)


def t_trunc(run):
    run.add_job(4000, rate=0.6)
    stream = run.streams[-1]
    del stream[len(stream) * 6 // 10 :]
    stream[-1].tlast = 1
    run.add_job(2000, bg2=1, rate=0.5)


def t_overrun(run):
    run.add_job(4000, rate=0.6)
    stream = run.streams[-1]
    stream[-1].tlast = 0
    extra = run.beats(stream[-1].tuser, run.rng.integers(-128, 128, 48))
    stream.extend(extra)
    run.add_job(2000, bg2=1, rate=0.5)


def t_foreign_tag(run):
    run.add_job(4000, rate=0.6)
    stream = run.streams[-1]
    del stream[len(stream) // 2 :]
    stream.extend(run.beats(0x7777, run.rng.integers(-128, 128, 32)))
    run.add_job(2000, bg2=1, rate=0.5)


def t_late_beats(run):
    run.add_job(4000, rate=0.6)
    stream = run.streams[-1]
    tag = stream[0].tuser
    del stream[len(stream) // 2 :]
    stream[-1].tlast = 1
    run.add_job(2000, bg2=1, rate=0.5)
    late = run.beats(tag, run.rng.integers(-128, 128, 64))
    run.streams[-1][4:4] = late[:2]
    run.streams[-1][0:0] = late[2:]
    run.add_job(1200, rate=0.5)


def t_lost_streams(run):
    run.add_job(2000, rate=0.6)
    run.add_job(3000, bg2=1, rate=0.6)
    run.add_job(1504, rate=0.6)
    run.streams[1] = []
    run.streams[2] = []
    run.add_job(4000, rate=0.6)
    run.add_job(1000, bg2=1, rate=0.5)


def t_dtx(run):
    run.cfg.dtx_thresh = 12
    desc, _, llrs = run.add_job(20496, rate=0.8, qm=2, amplitude=24.0)
    _, sg, _ = seg.validate(desc)
    start = sg.e[0]
    scaled = llrs.copy()
    scaled[start : start + sg.e[1]] = np.round(scaled[start : start + sg.e[1]] / 8)
    run.streams[-1] = run.beats(desc.tag, scaled)
    run.add_job(2000, bg2=1, rate=0.5, amplitude=24.0)


def t_slverr_harq(run):
    bits = run.rng.integers(0, 2, 20496).astype(np.uint8)
    desc, _, _ = run.add_job(20496, rate=0.8, rv=2, combine=1, tb_bits=bits, process=0)
    run.preload_prior(desc, bits)
    run.faults.append(("slverr_harq", desc.harq_base))
    run.faults.append(("slverr_harq", harq.image_base(desc.harq_base, 1) + harq.line_offset(3) + 40))
    run.add_job(2000, bg2=1, rate=0.5, process=1)


def t_slverr_out(run):
    desc, _, _ = run.add_job(4000, rate=0.6)
    run.faults.append(("slverr_sys", desc.out_addr))
    run.add_job(2000, bg2=1, rate=0.5)


def t_timeout(run):
    run.cfg.timeout = 3000
    run.add_job(2000, bg2=1, rate=0.5)
    run.add_job(4000, rate=0.6)
    stream = run.streams[-1]
    del stream[len(stream) // 3 :]
    run.add_job(1000, bg2=1, rate=0.5)
    run.streams[-1] = []
    run.notes.append("the last two jobs are closed by the timeout after the stream ends")


def t_desc_err(run):
    run.add_job(2000, bg2=1, rate=0.5)
    desc, _, _ = run.add_job(4000, rate=0.6)
    run.streams[-1] = []
    run.faults.append(("slverr_sys", run.cfg.desc_base + 64 * 1 + 16))
    run.add_job(1000, bg2=1, rate=0.5)


def t_desc_err_late_tags(run):
    t_desc_err(run)
    bad = run.descriptors[1]
    run.streams[-1][0:0] = run.beats(0, run.rng.integers(-128, 128, 16)) + run.beats(
        bad.tag, run.rng.integers(-128, 128, 16)
    )
    run.notes.append(
        "job 1 is a descriptor error, which closes at the stream with no tag, so the beats with tag 0 "
        "and with its descriptor's tag, sent after job 0's stream, are both stray"
    )


def t_tag_reuse_unvalidated(run):
    run.cfg.timeout = 3000
    first, _, _ = run.add_job(2000, bg2=1, rate=0.5)
    run.add_job(2000, bg2=1, rate=0.5, tag=first.tag)
    run.validate_after(0, 1)
    run.add_job(1000, bg2=1, rate=0.5)
    run.notes.append(
        "job 1 reuses job 0's tag and is validated only after job 0 has left the table, while its "
        "beats, which match job 0's tag in the late-beat history, wait at the stream"
    )


def t_random(run):
    choices = (
        dict(tbs=8192, rate=0.8),
        dict(tbs=40016, rate=0.85, qm=8),
        dict(tbs=1000, bg2=1, rate=0.3, qm=4),
        dict(tbs=304, bg2=1, rate=0.2, qm=2, layers=2),
        dict(tbs=5000, bg2=1, rate=0.5, qm=6),
        dict(tbs=24, crc_type=seg.CRC_NONE, bg2=1, g=80),
        dict(tbs=12008, rate=0.7, qm=6, layers=3),
    )
    jobs = int(run.rng.integers(4, 8))
    for _ in range(jobs):
        params = dict(choices[int(run.rng.integers(len(choices)))])
        params["et"] = int(run.rng.integers(2 if params.get("crc_type") == seg.CRC_NONE else 3))
        params["max_iter"] = int(run.rng.integers(2, 13))
        params["offset"] = int(run.rng.integers(0, 4))
        params["rv"] = int(run.rng.choice([0, 0, 3]))
        params["ebn0"] = float(run.rng.uniform(1.0, 5.0))
        desc, bits, _ = run.add_job(**params)
        if run.rng.random() < 0.3:
            run.reprocess(desc, bits, rv=2, combine=1, ebn0=float(run.rng.uniform(1.0, 5.0)))


def tail_run(run):
    """First job of a tail test. Its stream is sent without gaps, like every tail behind it."""
    run.cfg.timeout = TAIL_TIMEOUT
    run.gap_pct = 0
    run.latency = {"sys": (10, 20), "harq": (20, 60)}
    return run.add_job(1000, bg2=1, qm=2, g=TAIL_LLRS, max_iter=4, ebn0=3.0)[0]


def tail_job(run, et):
    """Small job behind a tail, which must decode as in a clean run."""
    return run.add_job(32, crc_type=seg.CRC_16, bg2=1, qm=8, layers=3, rv=1, g=792, max_iter=3, et=et, ebn0=6.0)[0]


def check_tail_jobs(run, jobs):
    results = run.evaluate()[1]
    for index in jobs:
        res = results[index]
        assert res.status == seg.ST_OK and res.flags == top.JF_TB_CRC_OK, f"job {index} {res.flags:03x}"
    return results


def t_tail_stall(run):
    tail_run(run)
    tail_job(run, seg.ET_CRC)
    tail_job(run, seg.ET_OFF)
    run.hold = 8
    run.release_delay = TAIL_STALL
    run.first_ring = 1
    run.streams[0][run.hold].timeouts_before = 1
    results = check_tail_jobs(run, (1, 2))
    assert results[0].flags & (top.JF_TIMEOUT | top.JF_TRUNCATED) == top.JF_TIMEOUT | top.JF_TRUNCATED
    run.notes.append(
        f"job 0 takes 8 beats and the stream stalls for {TAIL_STALL} cycles, so job 0 times out. Jobs 1 and 2 "
        "are rung after the stall and fetched before the rest of job 0's stream and their own follow without "
        "gaps: the rule-3 drops must not time out job 1"
    )


def t_tail_overrun(run):
    first = tail_run(run)
    stream = run.streams[0]
    stream[-1].tlast = 0
    stream.extend(run.beats(first.tag, run.rng.integers(-128, 128, 600 * top.BEAT_LLRS)))
    tail_job(run, seg.ET_CRC)
    results = check_tail_jobs(run, (1,))
    assert results[0].flags & top.JF_OVERRUN
    run.notes.append(
        "job 0 gets its G LLRs without TLAST and 600 more beats, TLAST on the last, without gaps: the "
        "discarded beats must not time out job 1"
    )


def t_tail_abort(run):
    tail_run(run)
    tail_job(run, seg.ET_CRC)
    run.abort_at_beat(0, 40)
    check_tail_jobs(run, (1,))
    run.notes.append(
        "job 0 is aborted after its 40th beat, and the rest of its stream follows without gaps: the rule-3 "
        "drops must not time out job 1"
    )


def filler_job(run, case):
    """The block of filler_search.BLOCKS[case] as one job, with the outcomes that the filler
    decisions take as 0 and as their posterior signs."""
    geometry = filler_search.CASES[case]
    seed, ebn0, amplitude = filler_search.BLOCKS[case]
    desc, _, _ = run.add_job(
        geometry["tbs"],
        crc_type=seg.CRC_16,
        bg2=1,
        qm=2,
        g=geometry["g"],
        max_iter=geometry["max_iter"],
        et=seg.ET_CRC,
        offset=1,
        override={"descr_off": 1},
    )
    tb_bits, llrs = filler_search.channel(filler_search.descriptor(**geometry), seed, ebn0, amplitude)
    run.streams[-1] = run.beats(desc.tag, llrs)
    _, specified, sign = filler_search.outcomes(case, seed, ebn0, amplitude)
    assert filler_search.fits(case, tb_bits, specified, sign)
    res = run.evaluate()[1][-1]
    assert res.status == seg.ST_OK and res.max_iterations == specified.iterations
    assert res.hard_bytes[: len(tb_bits) // 8] == np.packbits(tb_bits).tobytes()
    return specified, sign


def t_filler_crc_pass(run):
    specified, sign = filler_job(run, "a")
    run.notes.append(
        f"with filler decisions 0 the block passes its CRC after {specified.iterations} iterations, with the "
        f"filler posterior signs (lowest {specified.filler_min}) every check up to {sign.iterations} fails"
    )


def t_filler_iterations(run):
    specified, sign = filler_job(run, "b")
    run.notes.append(
        f"a filler posterior falls to {specified.filler_min}, and the block passes after "
        f"{specified.iterations} iterations with filler decisions 0 and after {sign.iterations} with their signs"
    )


def t_abort_before_stream(run):
    run.add_job(4000, rate=0.6)
    run.add_job(20496, rate=0.8, qm=2)
    run.add_job(2000, bg2=1, rate=0.5)
    run.abort_at_beat(1, 0)
    run.notes.append("job 1 is aborted once fetched and before its first beat, so every block is a marker")


def t_abort_mid_block(run):
    desc, _, _ = run.add_job(20496, rate=0.8, qm=2)
    _, sg, _ = seg.validate(desc)
    run.add_job(4000, rate=0.6)
    run.abort_at_beat(0, sg.e[0] // top.BEAT_LLRS // 2)
    run.abort(desc.tag, "beats", run.hold)
    run.notes.append("job 0 is aborted twice half way through block 0, the second write changes nothing")


def t_abort_mid_prefill(run):
    bits = run.rng.integers(0, 2, 8192).astype(np.uint8)
    desc, _, _ = run.add_job(8192, rate=0.7, rv=2, combine=1, tb_bits=bits, process=0)
    run.preload_prior(desc, bits)
    run.add_job(4000, rate=0.6, process=1)
    run.latency = {"sys": (10, 40), "harq": (300, 500)}
    run.hold = 4
    run.abort(desc.tag, "harq_reads", 3)
    run.notes.append("job 0 is aborted after its third HARQ read, with its stream held after 4 beats")


def t_abort_mid_decode(run):
    run.latency = {"sys": (10, 40), "harq": (20, 60)}
    desc, _, _ = run.add_job(8192, rate=0.8, max_iter=32, et=seg.ET_OFF, process=0)
    run.add_job(4000, rate=0.6, process=1)
    writes = len(run.evaluate()[1][0].harq_writes)
    run.abort(desc.tag, "harq_writes", writes)
    run.notes.append(f"job 0 is aborted after its {writes} HARQ write responses, during its 32 iterations")


def t_abort_unknown_tag(run):
    run.add_job(8192, rate=0.75)
    run.add_job(2000, bg2=1, rate=0.5)
    run.hold = len(run.streams[0]) // 2
    run.abort(0x7777, "beats", run.hold)
    run.notes.append("an ABORT of tag 7777 is written half way through job 0 and must be ignored")


def t_r2_4_same_base_flush(run):
    run.cfg.dtx_thresh = 20
    run.latency = {"sys": (20, 20), "harq": (100, 100)}
    first, _, _ = run.add_job(4000, rate=0.6, et=seg.ET_SYNDROME, amplitude=30.0, process=0)
    bits = run.rng.integers(0, 2, 4000).astype(np.uint8)
    second, _ = run.reprocess(first, bits, amplitude=3.0)
    run.reprocess(second, bits, rv=2, combine=1, amplitude=30.0)
    run.notes.append("job 2 must find the invalid header of the DTX job 1 and report PRIOR_ABSENT")


def t_engine_balance(run):
    run.add_job(12008, rate=0.7, qm=6, max_iter=32, et=seg.ET_OFF)
    run.engine_balance = True


def t_harq_wr_err_line(run):
    desc, bits, _ = run.add_job(20496, rate=0.7, qm=4, process=0, ebn0=2.0)
    run.faults.append(("slverr_harq", harq.image_base(desc.harq_base, 1) + harq.line_offset(5) + 40))
    run.reprocess(desc, bits, rv=2, combine=1, qm=4, ebn0=3.0)
    run.notes.append("a line write of block 1 fails, so job 1 must find block 1 without a valid prior")


def t_harq_wr_err_header(run):
    desc, bits, _ = run.add_job(20496, rate=0.7, qm=4, process=0, ebn0=2.0)
    run.faults.append(("slverr_harq", harq.image_base(desc.harq_base, 1) + 8))
    run.reprocess(desc, bits, rv=2, combine=1, qm=4, ebn0=3.0)
    run.notes.append("the first header write of block 1 fails, so job 1 must find block 1 without a valid prior")


def t_harq_wr_err_dtx_header(run):
    run.cfg.dtx_thresh = 20
    desc, _, _ = run.add_job(3000, bg2=1, rate=0.6, amplitude=3.0, process=0)
    run.faults.append(("slverr_harq", harq.image_base(desc.harq_base, 0) + 8))
    run.add_job(2000, bg2=1, rate=0.5, amplitude=30.0, process=1)
    run.notes.append(
        "job 0's block is DTX, so its only HARQ write is the VALID 0 header, which fails: the block "
        "must carry HARQ_WR_ERR and the job its flag"
    )


def t_harq_meta_reserved(run):
    bits = run.rng.integers(0, 2, 8192).astype(np.uint8)
    desc, _, _ = run.add_job(8192, rate=0.8, rv=2, combine=1, tb_bits=bits, process=0)
    run.preload_prior(desc, bits)
    _, sg, _ = seg.validate(desc, run.cfg.lanes)
    image = harq.image_base(desc.harq_base, 0)
    bitmap = harq.unpack_header(run.preload.read(image, 32))["bitmap"]
    column = (bitmap & -bitmap).bit_length() - 1
    meta = image + harq.line_offset(column) + harq.data_beats(sg.zc) * harq.BEAT_BYTES
    run.preload.write(meta + 8 + int(run.rng.integers(24)), b"\x01", record=False)
    run.add_job(2000, bg2=1, rate=0.5, process=1)
    run.notes.append(
        f"a reserved meta word of prior line {column} of job 0 is not zero, so the block must be "
        "flagged HARQ_INTEGRITY and decoded from its new LLRs alone"
    )


def t_combine_dtx(run):
    run.cfg.dtx_thresh = 12
    bits = run.rng.integers(0, 2, 20496).astype(np.uint8)
    desc, _, llrs = run.add_job(20496, rate=0.8, rv=2, combine=1, tb_bits=bits, process=0, amplitude=24.0)
    run.preload_prior(desc, bits)
    _, sg, _ = seg.validate(desc)
    start = sg.e[0]
    scaled = llrs.copy()
    scaled[start : start + sg.e[1]] = np.round(scaled[start : start + sg.e[1]] / 8)
    run.streams[-1] = run.beats(desc.tag, scaled)
    run.reprocess(desc, bits, rv=3, combine=1, amplitude=24.0)
    run.notes.append("block 1 of job 0 is DTX and keeps the preloaded image, which job 1 combines with")


def flip_header_bit(run, desc, r):
    """Breaks the header CRC of block r's image and keeps its magic."""
    addr = harq.image_base(desc.harq_base, r) + 4 + int(run.rng.integers(24))
    run.preload.write(addr, bytes([run.preload.data[addr] ^ 1 << int(run.rng.integers(8))]), record=False)


def flip_line_bit(run, desc, r):
    """Breaks the CRC of one line in block r's bitmap, returns its column."""
    _, sg, _ = seg.validate(desc, run.cfg.lanes)
    image = harq.image_base(desc.harq_base, r)
    bitmap = harq.unpack_header(run.preload.read(image, harq.HEADER_BYTES))["bitmap"]
    columns = [j for j in range(66) if (bitmap >> j) & 1]
    column = columns[int(run.rng.integers(len(columns)))]
    addr = image + harq.line_offset(column) + int(run.rng.integers(sg.zc))
    run.preload.write(addr, bytes([run.preload.data[addr] ^ 1 << int(run.rng.integers(8))]), record=False)
    return column


def absent_priors(run, desc):
    """Block 0 without an image, block 1 with a VALID 0 header, block 2 with another HARQ_ID."""
    _, sg, _ = seg.validate(desc, run.cfg.lanes)
    images = [harq.image_base(desc.harq_base, r) for r in range(3)]
    bitmap = harq.unpack_header(run.preload.read(images[2], harq.HEADER_BYTES))["bitmap"]
    run.preload.write(images[0], bytes(harq.HEADER_BYTES), record=False)
    invalid = harq.pack_header(desc.harq_id, desc.bg2, 0, sg.zc, sg.ncb, sg.kp, 1, 0)
    run.preload.write(images[1], invalid, record=False)
    stale = harq.pack_header(desc.harq_id ^ 0x100, desc.bg2, 1, sg.zc, sg.ncb, sg.kp, 2, bitmap)
    run.preload.write(images[2], stale, record=False)


def combine_marker_jobs(run, retransmit=True):
    """A clean job, then a three-block combine job on a preloaded prior that is aborted once
    fetched and before its first beat, then its retransmission on the same base and a clean
    job on another base."""
    run.add_job(4000, rate=0.6)
    bits = run.rng.integers(0, 2, 20496).astype(np.uint8)
    desc, _, _ = run.add_job(20496, rate=0.8, rv=2, combine=1, tb_bits=bits)
    run.preload_prior(desc, bits)
    run.abort_at_beat(1, 0)
    if retransmit:
        run.reprocess(desc, bits, rv=3, combine=1)
    run.add_job(2000, bg2=1, rate=0.5, process=3)
    return desc


def t_combine_abort_marker(run):
    combine_marker_jobs(run)
    run.notes.append(
        "combine job 1 is aborted before its first beat over a valid prior, so its markers read the "
        "prior, write nothing and job 2 combines with the untouched image"
    )


def t_combine_abort_marker_integrity(run):
    desc = combine_marker_jobs(run)
    flip_header_bit(run, desc, 0)
    column = flip_line_bit(run, desc, 1)

    # The read error is taken by marker 2 only if the marker reads its lines.
    image = harq.image_base(desc.harq_base, 2)
    bitmap = harq.unpack_header(run.preload.read(image, harq.HEADER_BYTES))["bitmap"]
    failed = bitmap.bit_length() - 1
    run.faults.append(("slverr_harq", image + harq.line_offset(failed) + 40))
    run.notes.append(
        f"combine job 1 is aborted before its first beat, the header CRC of block 0 and line {column} "
        f"of block 1 are broken and the read of line {failed} of block 2 fails, so every marker reports "
        "HARQ_INTEGRITY and writes nothing. Job 2 finds the first two failures and combines block 2"
    )


def t_combine_abort_marker_absent(run):
    desc = combine_marker_jobs(run, retransmit=False)
    absent_priors(run, desc)
    run.notes.append(
        "combine job 1 is aborted before its first beat, block 0 has no image, block 1 a VALID 0 header "
        "and block 2 another HARQ_ID, so every marker reports PRIOR_ABSENT and writes nothing"
    )


def t_combine_dtx_unusable(run):
    run.cfg.dtx_thresh = 12
    bits = run.rng.integers(0, 2, 20496).astype(np.uint8)
    desc, _, _ = run.add_job(20496, rate=0.8, rv=2, combine=1, tb_bits=bits, process=0)
    run.streams[-1] = run.beats(desc.tag, run.rng.integers(-2, 3, desc.g))
    run.preload_prior(desc, bits)
    first, _, _ = run.add_job(20496, rate=0.8, rv=2, combine=1, tb_bits=bits, process=1)
    run.streams[-1] = run.beats(first.tag, run.rng.integers(-2, 3, first.g))
    run.preload_prior(first, bits)
    flip_header_bit(run, first, 0)
    column = flip_line_bit(run, first, 1)
    absent, _, _ = run.add_job(20496, rate=0.8, rv=2, combine=1, tb_bits=bits, process=2)
    run.streams[-1] = run.beats(absent.tag, run.rng.integers(-2, 3, absent.g))
    run.preload_prior(absent, bits)
    absent_priors(run, absent)
    run.add_job(2000, bg2=1, rate=0.5, amplitude=24.0, process=3)
    run.notes.append(
        f"every block of combine jobs 0 to 2 is DTX. Job 0 has valid priors, job 1 a broken header CRC "
        f"in block 0 and line {column} of block 1, job 2 no image, a VALID 0 header and another HARQ_ID, "
        "and no block writes its image"
    )


def t_rob_full(run):
    run.latency = {"sys": (10, 40), "harq": (20, 60)}
    run.add_job(100008, qm=8, rate=0.85, max_iter=3, et=seg.ET_OFF, ebn0=5.0)
    run.sys_write_hold = 30000
    run.notes.append("the system write channel is held from its first address, so finished blocks fill the reorder buffer")


def t_abort_mid_writeback(run):
    run.latency = {"sys": (10, 40), "harq": (150, 250)}
    desc, bits, _ = run.add_job(8192, rate=0.5, max_iter=32, et=seg.ET_OFF, process=0)
    run.abort(desc.tag, "harq_writes", 1)
    run.reprocess(desc, bits, rv=2, combine=1)
    run.notes.append("job 0 is aborted once its first header write is answered, with its line writes in flight")


def t_abort_rejected(run):
    run.add_job(8192, rate=0.6, max_iter=32, et=seg.ET_OFF)
    rejected, _, _ = run.add_job(1000, override={"qm": 3}, expect_ok=False)
    run.streams[-1] = run.beats(rejected.tag, run.rng.integers(-128, 128, 160))
    run.add_job(2000, bg2=1, rate=0.5)
    run.hold = run.stream_offset(1) + 3
    run.abort(rejected.tag, "beats", run.hold)
    run.notes.append("job 1 is rejected and aborted after 3 of its 10 beats, the rest are dropped")


def t_readout_overlap(run):
    run.add_job(8192, rate=0.75, ebn0=4.5)
    run.add_job(1000, bg2=1, rate=0.5, qm=2)
    run.notes.append("with one engine, the Zc 104 block of job 1 loads while the Zc 384 readout of job 0 drains")


def t_overrun_slot_reuse(run):
    desc, _, _ = run.add_job(4000, rate=0.6)
    stream = run.streams[-1]
    stream[-1].tlast = 0
    run.hold = len(stream)
    stream.extend(run.beats(desc.tag, run.rng.integers(-128, 128, 16)))
    stream[-1].after_completion = True
    run.add_job(1000, override={"qm": 3}, expect_ok=False)
    run.streams[-1] = []
    for _ in range(6):
        run.add_job(1000, bg2=1, rate=0.5)
    run.add_job(2000, bg2=1, rate=0.5)
    last, _, _ = run.add_job(1000, bg2=1, rate=0.5)
    run.abort(last.tag, "beats", run.hold)
    run.notes.append(
        "the overrun beat of job 0 is held until job 9 is fetched, so job 0 has completed without OVERRUN "
        "and job 8 holds its slot"
    )


def t_dr14_retx_same_cycle(run, rounds=3):
    run.cfg.ring_log2 = 5
    run.latency = {"sys": (20, 40), "harq": (60, 120)}
    flush = dict(tbs=3000, bg2=1, rate=0.8, et=seg.ET_SYNDROME, ebn0=1.5)
    first, bits, _ = run.add_job(**flush)
    for number in range(rounds):
        run.reprocess(first, bits, rv=2, combine=1, ebn0=3.0)
        offset = MEET_FIRST + (rounds * (run.seed - 1) + number) % MEET_SPAN
        run.meets.append((len(run.descriptors) - 2, len(run.descriptors) - 1, offset))
        for filler in range(6):
            if filler % 2:
                run.add_job(1000 + 8 * filler, override={"qm": 3}, expect_ok=False)
            else:
                run.add_job(400 + 8 * filler, bg2=1, rate=0.5, et=seg.ET_SYNDROME)
        first, bits, _ = run.add_job(**flush)
    run.notes.append(
        "jobs 8k and 8k+1 share a HARQ base, job 8k+8 takes their slot 0 on another base, and the "
        "completion response of job 8k is released against the last descriptor beat of job 8k+1"
    )


def t_dr15_flush_abort_behind_combine(run):
    run.latency = {"sys": (10, 40), "harq": (300, 500)}
    bits = run.rng.integers(0, 2, 20496).astype(np.uint8)
    combine, _, _ = run.add_job(20496, rate=0.8, rv=2, combine=1, tb_bits=bits, process=0)
    run.preload_prior(combine, bits)
    flush, _ = run.reprocess(combine, bits, rv=0, combine=0)
    # Odd seeds write the abort once the combine job has all its beats, even seeds with the
    # stream held after 4 beats, which brings it about 100 cycles after the flush job's fetch.
    if run.seed % 2:
        run.abort_at_beat(1, 0)
    else:
        run.hold = 4
        run.abort(flush.tag, "beats", run.hold)
    run.reprocess(combine, bits, rv=3, combine=1)
    run.add_job(2000, bg2=1, rate=0.5, process=1)
    results = run.evaluate()[1]
    assert all(b["flags"] & top.BF_PRIOR_ABSENT == 0 for b in results[0].reports)
    assert all(b["flags"] & top.BF_PRIOR_ABSENT for b in results[2].reports)
    run.notes.append(
        f"flush job 1 is aborted with the stream held at beat {run.hold} and writes its headers invalid "
        "after combine job 0, so job 2 reports PRIOR_ABSENT"
    )


def t_dr19_uci_demux(run):
    layout = uci_mux.Layout(subcarriers=48, qm=4, layers=2)
    ack = run.rng.integers(0, 2, 70 * layout.bits_per_re).astype(np.uint8)
    g = layout.capacity - len(ack)
    tb_bits = run.rng.integers(0, 2, 1600).astype(np.uint8)
    shape = dict(bg2=1, qm=layout.qm, layers=layout.layers, g=g, tb_bits=tb_bits)
    desc, _, _ = run.add_job(1600, override={"descr_off": 1}, **shape)
    _, sg, _ = seg.validate(desc)

    # transmitter, scrambling over the multiplexed codeword
    codeword = uci_mux.multiplex(run.coded_bits(desc, sg, tb_bits), ack, layout)
    sigma = tx.sigma_for(10.0, sg.b / g, 4.0)
    llrs = tx.noisy_llrs(tx.scramble_bits(codeword, desc.c_init), 10.0, sigma, run.rng)

    # demultiplexer that descrambles the whole codeword
    data, ack_llrs = uci_mux.demultiplex(llrs, layout, len(ack), desc.c_init)
    run.streams[-1] = run.beats(desc.tag, data)
    same, _, _ = run.add_job(1600, override={"c_init": desc.c_init}, **shape)
    run.streams[-1] = run.beats(same.tag, data)

    # demultiplexer before the flag, leaving the descrambling to the block
    legacy, _, _ = run.add_job(1600, override={"c_init": desc.c_init}, **shape)
    run.streams[-1] = run.beats(legacy.tag, uci_mux.split(llrs, layout, len(ack))[0])

    results = run.evaluate()[1]
    assert results[0].status == seg.ST_OK
    assert results[0].hard_bytes[: len(tb_bits) // 8] == np.packbits(tb_bits).tobytes()
    assert [res.status for res in results[1:]] == [seg.ST_DECODE_FAIL] * 2
    per_symbol = (uci_mux.re_map(layout, len(ack)) == uci_mux.RE_ACK).sum(axis=1)
    placed = ", ".join(f"{count} on symbol {symbol}" for symbol, count in enumerate(per_symbol) if count)
    run.notes.append(
        f"job 0 takes the data LLRs of a PUSCH whose {len(ack_llrs)} HARQ-ACK LLRs sit on REs ({placed}), "
        "descrambled whole upstream (DESCR_OFF 1). Job 1 takes the same LLRs with DESCR_OFF 0 and job 2 "
        "the data LLRs left scrambled with DESCR_OFF 0, and both fail"
    )


def t_vanished_eighth(run):
    run.cfg.ring_log2 = 5
    run.add_job(4000, rate=0.6)
    stream = run.streams[-1]
    stream[-1].tlast = 0
    run.hold = len(stream)
    for index in range(1, 9):
        run.add_job(1000, bg2=1, rate=0.5)
        run.streams[-1] = []
        run.faults.append(("slverr_sys", run.cfg.desc_base + 64 * index + 16))
    for _ in range(8):
        run.add_job(1000, bg2=1, rate=0.5)
    run.abort(run.descriptors[-1].tag, "beats", run.hold)
    run.notes.append(
        "job 0 waits for TLAST after its G LLRs until job 16 is fetched, so descriptor-error jobs 1 to 8 "
        "have left the table and job 9 sits eight ahead of the stream"
    )


def t_overrun_at_record(run):
    run.latency = {"sys": (20, 20), "harq": (20, 60)}
    run.gap_pct = 0
    desc, _, _ = run.add_job(1000, bg2=1, rate=0.5)
    stream = run.streams[-1]
    stream[-1].tlast = 0
    beat = len(stream)
    stream.extend(run.beats(desc.tag, run.rng.integers(-128, 128, 16)))
    run.add_job(2000, bg2=1, rate=0.5)
    offset = FLAG_FIRST + (run.seed - 1) % FLAG_SPAN
    run.flag_meets.append((0, beat, offset))
    run.notes.append(
        f"the extra beat of job 0 is held until its writes are due, and their responses follow it by "
        f"{offset} cycles, so OVERRUN reaches the job queue just before the record is formed"
    )


def t_overrun_refill_abort(run):
    desc, _, _ = run.add_job(4000, rate=0.6)
    stream = run.streams[-1]
    stream[-1].tlast = 0
    extra = run.beats(desc.tag, run.rng.integers(-128, 128, 48))
    stream.append(extra[0])
    run.hold = len(stream)
    stream.extend(extra[1:])
    for index in range(1, 8):
        run.add_job(1000, bg2=1, rate=0.5)
        run.streams[-1] = []
        run.faults.append(("slverr_sys", run.cfg.desc_base + 64 * index + 16))
    refill, _, _ = run.add_job(2000, bg2=1, rate=0.5)
    run.streams[-1] = []
    run.abort(refill.tag, "beats", run.hold)
    run.add_job(3000, bg2=1, rate=0.5, tag=desc.tag)
    run.add_job(1000, bg2=1, rate=0.5)
    run.release_job = 9
    run.release_delay = 1500
    run.notes.append(
        "job 0 overruns and completes in its discard, job 8 refills its slot and is aborted without a "
        "stream, and the rest of job 0's beats arrive once job 9, which reuses job 0's tag, has been "
        "validated, with job 9's stream right behind them"
    )


def t_same_base_rejected(run):
    run.latency = {"sys": (10, 40), "harq": (20, 60)}
    run.add_job(8192, rate=0.8, max_iter=32, et=seg.ET_OFF, process=0)
    run.add_job(1000, override={"qm": 3}, expect_ok=False, process=1)
    run.add_job(1000, bg2=1, rate=0.5, process=1)
    run.streams[-1] = []
    run.faults.append(("slverr_sys", run.cfg.desc_base + 64 * 2 + 16))
    bits = run.rng.integers(0, 2, 2000).astype(np.uint8)
    later, _, _ = run.add_job(2000, bg2=1, rate=0.5, rv=2, combine=1, tb_bits=bits, process=1)
    run.preload_prior(later, bits)
    run.add_job(1000, bg2=1, rate=0.5, process=2)
    run.harq_orders.append((3, 0))
    run.notes.append(
        "job 1 (rejected) and job 2 (descriptor error, HARQ base read intact) share the HARQ base of "
        "combine job 3, which must read its prior before job 0 completes"
    )


def t_rejected_run_late_beats(run):
    run.cfg.timeout = 20000
    run.add_job(2000, bg2=1, rate=0.5)
    for _ in range(8):
        run.add_job(1000, override={"qm": 3}, expect_ok=False)
        run.streams[-1] = []
    run.hold = run.stream_offset(9)
    run.release_job = 9
    desc, _, _ = run.add_job(2000, bg2=1, rate=0.3)
    stream = run.streams[-1]
    del stream[len(stream) * 8 // 10 :]
    stream[-1].tlast = 1
    run.add_job(2000, bg2=1, rate=0.5)
    late = run.beats(desc.tag, run.rng.integers(-128, 128, 64))
    run.streams[-1][4:4] = late[:2]
    run.streams[-1][0:0] = late[2:]
    run.notes.append(
        "rejected jobs 1 to 8 send no beats and leave the table, job 9 is nine jobs past job 1 when its "
        "stream arrives, and late beats of job 9 fall inside job 10's stream"
    )


def t_overrun_stream_stop(run):
    run.cfg.timeout = 3000
    desc, _, _ = run.add_job(4000, rate=0.6)
    stream = run.streams[-1]
    stream[-1].tlast = 0
    stream.extend(run.beats(desc.tag, run.rng.integers(-128, 128, 16), tlast=False))
    run.add_job(2000, bg2=1, rate=0.5)
    run.streams[-1] = []
    aborted, _, _ = run.add_job(1000, bg2=1, rate=0.5)
    run.streams[-1] = []
    run.add_job(3000, bg2=1, rate=0.5)
    run.streams[-1] = []
    run.hold = run.stream_offset(4)
    run.abort(aborted.tag, "beats", run.hold)
    run.open_at_abort.add(2)
    run.notes.append(
        "job 0 takes its G LLRs and one extra beat without TLAST and the stream stops for good, so job 1 "
        "and job 3 close by the timeout and job 2, aborted while job 1 waits, by its abort"
    )


def t_rejected_departed_late(run):
    desc, _, _ = run.add_job(4000, rate=0.6)
    stream = run.streams[-1]
    stream[-1].tlast = 0
    stream.extend(run.beats(desc.tag, run.rng.integers(-128, 128, 16), tlast=False))
    run.hold = len(stream)
    rejected = []
    for _ in range(8):
        job, _, _ = run.add_job(1000, override={"qm": 3}, expect_ok=False)
        run.streams[-1] = []
        rejected.append(job)
    run.release_job = 9
    run.release_delay = 1500
    run.add_job(2000, bg2=1, rate=0.5)
    run.streams[-1][3:3] = run.beats(rejected[5].tag, run.rng.integers(-128, 128, 16))
    run.add_job(1000, bg2=1, rate=0.5)
    run.notes.append(
        "job 0 overruns and its stream waits after one extra beat until rejected jobs 1 to 8 have "
        "left the table, then a beat of job 6 falls inside job 9's stream and must be dropped silently"
    )


def t_dup_tag_departed(run):
    run.add_job(2000, bg2=1, rate=0.5)
    first, _, _ = run.add_job(1000, override={"qm": 3}, expect_ok=False)
    run.streams[-1] = run.beats(first.tag, run.rng.integers(-128, 128, 32))
    for _ in range(6):
        run.add_job(1000, override={"qm": 3}, expect_ok=False)
        run.streams[-1] = []
    run.hold = run.stream_offset(8)
    run.release_job = 8
    run.release_delay = 1500
    run.add_job(3000, bg2=1, rate=0.5, tag=first.tag)
    run.add_job(1000, bg2=1, rate=0.5)
    run.validate_after(1, 8)
    run.notes.append(
        "job 8 reuses the tag of rejected job 1 and is validated after job 1 has left the table, "
        "so its tag is unique in the table and it is accepted"
    )


TESTS = {
    "smoke": t_smoke,
    "qm_layers_rv": t_qm_layers_rv,
    "multi_block": t_multi_block,
    "back_to_back": t_back_to_back,
    "small_zc": t_small_zc,
    "repetition": t_repetition,
    "lbrm_rv3": t_lbrm_rv3,
    "crc16_single": t_crc16_single,
    "reject": t_reject,
    "combine": t_combine,
    "dr1_combine_load": t_dr1_combine_load,
    "dr2_flush_then_retx": t_dr2_flush_then_retx,
    "dr6_dtx_flush": t_dr6_dtx_flush,
    "qm_change_retx": t_qm_change_retx,
    "trunc": t_trunc,
    "overrun": t_overrun,
    "foreign_tag": t_foreign_tag,
    "late_beats": t_late_beats,
    "lost_streams": t_lost_streams,
    "dtx": t_dtx,
    "slverr_harq": t_slverr_harq,
    "slverr_out": t_slverr_out,
    "timeout": t_timeout,
    "desc_err": t_desc_err,
    "desc_err_late_tags": t_desc_err_late_tags,
    "tag_reuse_unvalidated": t_tag_reuse_unvalidated,
    "random": t_random,
    "filler_crc_pass": t_filler_crc_pass,
    "filler_iterations": t_filler_iterations,
    "tail_stall": t_tail_stall,
    "tail_overrun": t_tail_overrun,
    "tail_abort": t_tail_abort,
    "abort_before_stream": t_abort_before_stream,
    "abort_mid_block": t_abort_mid_block,
    "abort_mid_prefill": t_abort_mid_prefill,
    "abort_mid_decode": t_abort_mid_decode,
    "abort_unknown_tag": t_abort_unknown_tag,
    "r2_4_same_base_flush": t_r2_4_same_base_flush,
    "engine_balance": t_engine_balance,
    "harq_wr_err_line": t_harq_wr_err_line,
    "harq_wr_err_header": t_harq_wr_err_header,
    "harq_wr_err_dtx_header": t_harq_wr_err_dtx_header,
    "harq_meta_reserved": t_harq_meta_reserved,
    "combine_dtx": t_combine_dtx,
    "combine_dtx_unusable": t_combine_dtx_unusable,
    "combine_abort_marker": t_combine_abort_marker,
    "combine_abort_marker_integrity": t_combine_abort_marker_integrity,
    "combine_abort_marker_absent": t_combine_abort_marker_absent,
    "rob_full": t_rob_full,
    "abort_mid_writeback": t_abort_mid_writeback,
    "abort_rejected": t_abort_rejected,
    "readout_overlap": t_readout_overlap,
    "overrun_slot_reuse": t_overrun_slot_reuse,
    "vanished_eighth": t_vanished_eighth,
    "overrun_at_record": t_overrun_at_record,
    "overrun_refill_abort": t_overrun_refill_abort,
    "same_base_rejected": t_same_base_rejected,
    "rejected_run_late_beats": t_rejected_run_late_beats,
    "overrun_stream_stop": t_overrun_stream_stop,
    "rejected_departed_late": t_rejected_departed_late,
    "dup_tag_departed": t_dup_tag_departed,
    "dr14_retx_same_cycle": t_dr14_retx_same_cycle,
    "dr15_flush_abort_behind_combine": t_dr15_flush_abort_behind_combine,
    "dr19_uci_demux": t_dr19_uci_demux,
}


def build(name, seed):
    run = TopRun(seed)
    TESTS[name](run)
    return run


def main():
    parser = argparse.ArgumentParser(description="Top-level vectors")
    parser.add_argument("--test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out")
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()
    if args.list:
        print("\n".join(TESTS))
        return
    if args.test not in TESTS or not args.out:
        parser.error("--test NAME and --out DIR are required, see --list")
    results = build(args.test, args.seed).write(args.out)
    for res in results:
        print(f"job {res.index} status {res.status:02x} flags {res.flags:03x} blocks {len(res.reports)}")


if __name__ == "__main__":
    sys.exit(main())
