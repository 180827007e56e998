import argparse
import os
import sys

import numpy as np

from . import gen_dl, gen_top, polar, scl, uci, uci_job, uci_more, uci_mux

UCI_DESC_BASE = 0x1400_0000
UCI_CMPL_BASE = 0x1500_0000
LLR_BASE = 0x7000_0000
LLR_STRIDE = 0x1_0000  # room for E_UCI up to 16,386 and a random start beat
PAYLOAD_BASE = 0x7800_0000
PAYLOAD_STRIDE = 0x2000
BEAT_BYTES = uci_job.BEAT_BYTES

# Normal cases run at this Eb/N0 over the K bits of a segment, with the per-LLR Es/N0
# kept above the floor, because heavy repetition would otherwise leave LLRs of 0 or 1 LSB.
EBN0_DB = 4.0
ESN0_FLOOR_DB = -8.0
SEARCH_DRAWS = 200  # redraws of a directed case before the generator gives up


def beats_of(length):
    return -(-length // BEAT_BYTES)


class UciRun:
    """UCI jobs beside an optional uplink TopRun and downlink DlRun, in one vector directory."""

    def __init__(self, seed, ring_log2=4):
        self.top = gen_top.TopRun(seed)
        self.downlink = None
        self.rng = np.random.default_rng([seed, 0xC1])
        self.ring_log2 = ring_log2
        self.dtx_threshold = 0
        self.descriptors = []
        self.memories = []  # LLR bytes from LLR_ADDR on, per job
        self.labels = []
        self.notes = []
        self.events = {}
        self.aborts = []  # (job, held job, LLR beats of the held job returned before the hold)
        self.late_aborts = []  # (job, "decoding" or "writing")
        self.time_bound = None  # cycles from the first UCI descriptor read to the last completion response
        self.axi_ready_pct = None
        self.extra_config = []  # lines of tests that time requests by the job's progress

    def with_downlink(self):
        if self.downlink is None:
            self.downlink = gen_dl.DlRun(self.top.seed, uplink=self.top)
        return self.downlink

    # JOBS

    def descriptor(self, a, e_uci, llr_offset=None, payload_offset=None):
        index = len(self.descriptors)
        # Buffers start at a random beat of their page, so bursts have to split at 4 KB.
        if llr_offset is None:
            llr_offset = BEAT_BYTES * int(self.rng.integers(256))
        if payload_offset is None:
            payload_offset = BEAT_BYTES * int(self.rng.integers(256))
        return uci_job.UciDescriptor(
            tag=0xC00 + index,
            a=a,
            e_uci=e_uci,
            llr_addr=LLR_BASE + LLR_STRIDE * index + llr_offset,
            payload_addr=PAYLOAD_BASE + PAYLOAD_STRIDE * index + payload_offset,
            cookie=int(self.rng.integers(1 << 63)) | 1 << 61,
        )

    def add_job(self, a, e_uci, kind="snr", value=None, label=None, **offsets):
        """Job whose LLR bytes are drawn from the seed. kind: snr (Eb/N0 dB, default
        EBN0_DB), esn0 (Es/N0 dB), clean, zero, noise (sigma in LSBs), saturate, level
        (every LLR of magnitude value, random signs, value - 1 on the first), or raw
        (value holds the C E_r bytes)."""
        desc = self.descriptor(a, e_uci, **offsets)
        status, code = uci.validate(a, e_uci, desc.llr_addr, desc.payload_addr)
        if status != uci.ST_OK:
            raise ValueError(f"A {a} E_UCI {e_uci}: status {status:#x}")
        a_bits = self.rng.integers(0, 2, a).astype(np.uint8)
        coded = uci.encode_job(a_bits, code)
        length = code.c * code.e_r
        if kind == "snr":
            ebn0 = EBN0_DB if value is None else value
            esn0 = max(ebn0 + 10 * np.log10(code.k / code.e_r), ESN0_FLOOR_DB)
            data, _ = uci.channel_bytes(coded, esn0, self.rng)
        elif kind == "esn0":
            data, _ = uci.channel_bytes(coded, value, self.rng)
        elif kind == "clean":
            data = np.where(coded == 0, 1, -1) * (64 if value is None else value)
        elif kind == "zero":
            data = np.zeros(length, dtype=np.int64)
        elif kind == "noise":
            data = uci.noise_bytes(length, self.rng, value)
        elif kind == "saturate":
            # large values of both signs, -128 among them, mostly agreeing with the code
            data = self.rng.choice([-1, 1], length) * self.rng.integers(90, 129, length)
            agree = np.where(coded == 0, 1, -1) * np.abs(data)
            data = np.clip(np.where(self.rng.random(length) < 0.7, agree, data), -128, 127)
        elif kind == "level":
            data = self.rng.choice([-1, 1], length) * value
            data[0] = np.sign(data[0]) * (value - 1)
        elif kind == "raw":
            data = np.asarray(value, dtype=np.int64)
        else:
            raise ValueError(kind)
        assert len(data) == length
        # The LLR past C E_r (odd E_UCI with two segments) belongs to no segment.
        tail = self.rng.integers(-128, 128, e_uci - length)
        memory = (np.concatenate([data, tail]).astype(np.int64) & 0xFF).astype(np.uint8).tobytes()
        self.descriptors.append(desc)
        self.memories.append(memory)
        shown = "" if value is None or kind == "raw" else f" {value}"
        self.labels.append(label or f"A {a} E_UCI {e_uci} {kind}{shown}")
        return desc, code

    def add_rejected(self, a, e_uci, llr_offset=0, payload_offset=0, label=None):
        desc = self.descriptor(a, e_uci, llr_offset, payload_offset)
        status, _ = uci.validate(a, e_uci, desc.llr_addr, desc.payload_addr)
        assert status != uci.ST_OK
        self.descriptors.append(desc)
        self.memories.append(b"")
        self.labels.append(label or f"A {a} E_UCI {e_uci} rejected")
        return desc

    # FAULTS

    def event(self, job):
        return self.events.setdefault(job, uci_job.UciEvents())

    def fail_llr_beat(self, job, beat):
        """SLVERR on one LLR beat, counted from LLR_ADDR, the first time it is read."""
        ev = self.event(job)
        ev.llr_error_beats = tuple(ev.llr_error_beats) + (beat,)

    def fail_payload_beat(self, job, beat):
        """SLVERR on the payload write burst that holds this beat."""
        ev = self.event(job)
        ev.out_error_beats = tuple(ev.out_error_beats) + (beat,)

    def fail_descriptor(self, job):
        self.event(job).desc_err = True

    def fail_completion(self, job):
        """SLVERR on the first write of the job's completion, which halts the UCI rings."""
        self.event(job).cmpl_write_error = True

    def abort_while_held(self, job, held, beats):
        """UCI_ABORT of job while the LLR reads of job held are held after the given beats of its
        segment 0, which must stop inside that segment. The abort is taken at the next segment
        start: held job writes segment 0 only, and a later job none."""
        desc = self.descriptors[held]
        _, code = uci.validate(desc.a, desc.e_uci)
        assert 0 < beats < uci_job.segment_beats(code, 0)[1] and job >= held
        assert all(other[1] == held for other in self.aborts)
        self.event(job).abort_before = 1 if job == held else 0
        self.aborts.append((job, held, beats))

    def abort_late(self, job, when):
        """UCI_ABORT of job once every segment has started: after its last LLR beat has
        returned (decoding), or at its first payload address with the system writes held
        (writing). Every segment is still written, and the job reports ABORTED."""
        assert when in ("decoding", "writing")
        desc = self.descriptors[job]
        _, code = uci.validate(desc.a, desc.e_uci)
        self.event(job).abort_before = code.c
        self.late_aborts.append((job, when))

    # MODEL AND FILES

    def evaluate(self):
        return uci_job.run(self.descriptors, self.memories, self.dtx_threshold, self.events)

    def max_cycles(self):
        # Generous allowance per segment: recovery at one LLR per cycle, decode, latencies.
        cycles = 20000
        for desc in self.descriptors:
            status, code = uci.validate(desc.a, desc.e_uci, desc.llr_addr, desc.payload_addr)
            cycles += 2000
            if status == uci.ST_OK:
                cycles += code.c * (2 * code.e_r + 16 * code.n + 4000)
        return cycles

    def write(self, out):
        if self.downlink is not None:
            self.downlink.write(out)
        else:
            # Files left by an earlier run of another generator in the same directory go first.
            for name in gen_dl.APPENDED + ("dl_jobs.txt", "dl_coded.txt", "dl_aborts.txt", "aborts.txt", "jobs.txt"):
                if os.path.exists(os.path.join(out, name)):
                    os.remove(os.path.join(out, name))
            self.top.write(out)
        for name in ("uci_jobs.txt", "uci_expect.txt"):
            if os.path.exists(os.path.join(out, name)):
                os.remove(os.path.join(out, name))
        results = self.evaluate()
        size = 1 << self.ring_log2
        assert len(self.descriptors) <= size

        config = [
            f"uci_desc_base {UCI_DESC_BASE:x}",
            f"uci_cmpl_base {UCI_CMPL_BASE:x}",
            f"uci_ring_log2 {self.ring_log2}",
            f"uci_dtx_thresh {self.dtx_threshold}",
            f"uci_jobs {len(self.descriptors)}",
            f"uci_max_cycles {self.max_cycles()}",
        ]
        counted = {key: sum(res.counted[key] for res in results) for key in ("rejected", "blocks", "crc_fail", "dtx")}
        config.append(
            f"uci_counts {counted['rejected']} {counted['blocks']} {counted['crc_fail']} {counted['dtx']}"
        )
        irq = 0
        for res in results:
            irq |= res.irq
        config.append(f"uci_irq {irq:x}")
        for job, held, beats in self.aborts:
            config.append(f"uci_abort {self.descriptors[job].tag:04x} {held} {beats}")
        for job, when in self.late_aborts:
            config.append(f"uci_abort_late {self.descriptors[job].tag:04x} {when}")
        if self.time_bound is not None:
            config.append(f"uci_bound {self.time_bound}")
        if self.axi_ready_pct is not None:
            config.append(f"axi_ready_pct {self.axi_ready_pct}")
        restarts = sum(1 for res in results if res.halted)
        if restarts:
            config.append(f"uci_restarts {restarts}")
        config.extend(self.extra_config)

        faults = []
        for job, ev in sorted(self.events.items()):
            desc = self.descriptors[job]
            for beat in ev.llr_error_beats:
                faults.append(f"slverr_beat {desc.llr_addr + BEAT_BYTES * beat:x}")
            for beat in ev.out_error_beats:
                faults.append(f"slverr_sys {desc.payload_addr + BEAT_BYTES * beat:x}")
            if ev.desc_err:
                faults.append(f"slverr_sys {UCI_DESC_BASE + uci_job.DESC_BYTES * (job % size) + 16:x}")
            if ev.cmpl_write_error:
                faults.append(f"slverr_sys {UCI_CMPL_BASE + uci_job.CMPL_BYTES * (job % size):x}")

        mem_init = []
        for index, (desc, memory) in enumerate(zip(self.descriptors, self.memories)):
            mem_init.append(f"{UCI_DESC_BASE + uci_job.DESC_BYTES * index:x} {desc.pack().hex()}")
            for offset in range(0, len(memory), 64):
                mem_init.append(f"{desc.llr_addr + offset:x} {memory[offset:offset + 64].hex()}")

        jobs = [
            "# job index tag status c segments_read e_r e_uci llr_addr payload_addr payload_bytes bytes_written "
            "stopped_segment out_err halted"
        ]
        expect = []
        for note in self.notes:
            expect.append(f"# {note}")
        for res, desc, label in zip(results, self.descriptors, self.labels):
            code = res.code
            segments = len(res.segments)
            e_r = code.e_r if code else 0
            buffer_bytes = -(-desc.a // 8) if code else 0
            written = -(-res.bits_written // 8)
            decoded = [s for s in res.segments if s.result is not None]
            detail = ", ".join(
                f"seg {r} {'dtx' if s.dtx else ('ok' if s.result.crc_ok else 'crc fail')}"
                + ("" if s.dtx else f" metric {s.result.metric} path {s.result.path}")
                for r, s in enumerate(res.segments)
            )
            expect.append(
                f"# uci job {res.index} tag {desc.tag:04x} status {res.status:02x} {label}"
                + (f": N {code.n} K {code.k} mode {polar.RM_NAMES[code.rm]}, {detail}" if code else "")
            )
            # A segment with a failed LLR beat may be read in part, and the segments after it not at all.
            stopped = int(bool(res.flags & uci_job.FLAG_LLR_ERR))
            out_err = int(bool(res.flags & uci_job.FLAG_OUT_ERR))
            jobs.append(
                f"job {res.index} {desc.tag:04x} {res.status:02x} {res.c_field} {segments} {e_r} {desc.e_uci} "
                f"{desc.llr_addr:x} {desc.payload_addr:x} {buffer_bytes} {written} {stopped} {out_err} "
                f"{int(res.halted)}"
            )
            assert len(decoded) == res.counted["blocks"]
        for res, desc in zip(results, self.descriptors):
            entry = UCI_CMPL_BASE + uci_job.CMPL_BYTES * (res.index % size)
            expect.append(f"{entry:x} {res.record.hex()}")
            for offset in range(0, len(res.payload), 64):
                expect.append(f"{desc.payload_addr + offset:x} {res.payload[offset:offset + 64].hex()}")

        appended = {"config.txt": config, "mem_init.txt": mem_init, "faults.txt": faults}
        created = {"uci_jobs.txt": jobs, "uci_expect.txt": expect}
        for name, lines in appended.items():
            with open(os.path.join(out, name), "a", encoding="ascii") as handle:
                handle.write("".join(line + "\n" for line in lines))
        for name, lines in created.items():
            with open(os.path.join(out, name), "w", encoding="ascii") as handle:
                handle.write("".join(line + "\n" for line in lines))
        return results


# DIRECTED CONTENT


def best_path_differs(result):
    """The chosen path is not the rank-0 path (CRC11 found a passing path further down)."""
    rank0 = int(np.argsort(result.metrics, kind="stable")[0])
    return result.path != rank0


def tie_memory(code, rng):
    """LLR bytes of a code with E_r = N and no puncturing, so that the decoder input is the
    memory permuted: values of magnitude 1 with a sixth of the signs wrong, redrawn until
    the eighth and ninth candidates of a selection have equal metrics."""
    assert code.c == 1 and code.rm == polar.RM_REPEAT and code.e_r == code.n
    kinds = polar.construct(code)
    where = polar.positions(code)
    for _ in range(SEARCH_DRAWS):
        a_bits = rng.integers(0, 2, code.a).astype(np.uint8)
        d = polar.encode(uci.segment_bits(a_bits, code)[0], code, kinds)
        flip = rng.random(code.n) < 1 / 6
        llr = np.where((d ^ flip) == 0, 1, -1).astype(np.int64)
        result = scl.decode(llr, kinds, code.crc_name)
        if result.boundary_ties > 0:
            return llr[where], result
    raise RuntimeError(f"no boundary tie for A {code.a} E_UCI {code.e_uci}")


def low_snr_memory(run, a, e_uci, ebn0, want_other_path):
    """Bytes of a job at low SNR. With want_other_path the draw is repeated until some
    segment's output is a CRC-passing path that is not the rank-0 path."""
    _, code = uci.validate(a, e_uci)
    kinds = polar.construct(code)
    for _ in range(SEARCH_DRAWS if want_other_path else 1):
        a_bits = run.rng.integers(0, 2, a).astype(np.uint8)
        coded = uci.encode_job(a_bits, code)
        esn0 = ebn0 + 10 * np.log10(code.k / code.e_r)
        data, _ = uci.channel_bytes(coded, esn0, run.rng)
        if not want_other_path:
            return data, None
        for r in range(code.c):
            recovery = polar.Recovery(data[r * code.e_r : (r + 1) * code.e_r] & 0xFF, code)
            result = scl.decode(recovery.llr, kinds, code.crc_name)
            if result.crc_ok and best_path_differs(result):
                return data, r
    raise RuntimeError(f"no non-rank-0 output for A {a} E_UCI {e_uci} at {ebn0} dB")


# TESTS


def t_uci_pc(run):
    # n_PC^wm = 1 when E_r - K + 3 > 192, K = A + 6
    run.add_job(12, 40)
    run.add_job(12, 256)
    run.add_job(16, 100)
    run.add_job(16, 400)
    run.add_job(19, 214)  # E_r - K + 3 = 192, no n_PC^wm
    run.add_job(19, 215)  # 193
    run.add_job(19, 30)  # K + n_PC = 28, tight
    run.notes.append("parity-check bits with and without n_PC^wm, both sides of E_r - K + 3 = 192")


def t_uci_segments(run):
    run.add_job(20, 1024)
    run.add_job(359, 1100)  # one segment, A below 360
    run.add_job(360, 1087)  # one segment, E_UCI below 1088
    run.add_job(360, 1088)  # two segments
    run.add_job(361, 1100)  # odd A, filler bit
    run.add_job(1013, 1500)  # two segments by A, odd A
    run.add_job(1013, 2201)  # odd E_UCI, last LLR unread
    run.add_job(1705, 3800)  # odd A
    run.add_job(1706, 3600)
    run.add_job(1706, 1750, value=8.0)  # shortening, K 864 in E_r 875, near rate 1
    run.notes.append("segmentation at A 360 and 1013 and E_UCI 1088, filler bit of odd A, A 1706")


def t_uci_repeat(run):
    run.add_job(19, 8192)  # 32 repetitions
    run.add_job(20, 4000)
    run.add_job(64, 2048)
    run.add_job(12, 1000)
    run.notes.append("E much larger than N")


def t_uci_puncture(run):
    run.add_job(20, 80)  # puncturing, E_r below 3N/4
    run.add_job(16, 100)  # puncturing, E_r at least 3N/4
    run.add_job(100, 400)  # N 512, E_r at least 3N/4
    run.add_job(200, 700)  # N 1024, E_r below 3N/4
    run.add_job(64, 100)  # shortening
    run.add_job(64, 180)  # shortening
    run.add_job(400, 1000)
    run.notes.append("puncturing with E_r on both sides of 3N/4, and shortening")


def t_uci_n32(run):
    run.add_job(12, 21)  # K + n_PC = E_r, shortening
    run.add_job(12, 24)
    run.add_job(12, 32)  # E_r = N
    run.add_job(12, 34)  # repetition
    run.add_job(16, 28)
    run.notes.append("N = 32")


def t_uci_e_max(run):
    run.add_job(1706, 16384)  # two segments of E_r 8192
    run.add_job(19, 8192, kind="esn0", value=-10.0)
    run.add_job(400, 16385)  # odd E_UCI, E_r 8192
    run.notes.append("E_r = 8192")


def t_uci_buffer_reuse(run):
    run.add_job(20, 80)  # N 128 puncturing
    run.add_job(1706, 16384)  # N 1024 repetition, two segments
    run.add_job(12, 21)  # N 32 shortening
    run.add_rejected(11, 1000)
    run.add_job(64, 180)  # shortening
    run.add_job(400, 1088)  # two segments
    run.add_rejected(20, 8193)
    run.add_job(16, 400)  # repetition with n_PC^wm
    run.add_job(200, 700)  # N 1024 puncturing
    run.add_rejected(20, 30)
    run.add_job(20, 1024)
    run.add_rejected(20, 1024, llr_offset=8)
    run.add_job(100, 400)
    run.notes.append("jobs of different N and mode back to back, with rejected descriptors between")


def t_uci_rep_saturating(run):
    for a, e in ((19, 8192), (20, 1024), (64, 2048), (1706, 16384), (12, 34)):
        _, code = run.add_job(a, e, kind="saturate")
        acc = np.concatenate(
            [
                polar.Recovery(
                    np.frombuffer(run.memories[-1], dtype=np.uint8)[r * code.e_r : (r + 1) * code.e_r], code
                ).acc
                for r in range(code.c)
            ]
        )
        assert code.rm != polar.RM_REPEAT or (acc.max() > 127 and acc.min() < -127)
    run.notes.append("repetition sums past 127 in both signs, -128 among the inputs")


def t_uci_list_tie(run):
    for a, e in ((16, 32), (20, 64), (64, 256), (400, 1024)):
        _, code = uci.validate(a, e)
        data, result = tie_memory(code, run.rng)
        run.add_job(a, e, kind="raw", value=data, label=f"A {a} E_UCI {e} tie ({result.boundary_ties} tied boundaries)")
    run.notes.append("decoder input of magnitude 1 with equal metrics at the survivor boundary")


def t_uci_low_snr(run):
    jobs = (
        (20, 200, 0.0, True),
        (64, 300, 0.5, True),
        (400, 1200, 1.0, True),
        (12, 60, -1.0, False),
        (20, 200, -1.0, False),
        (100, 400, 0.0, False),
        (1013, 2200, 0.5, False),
        (16, 40, -2.0, False),
    )
    for a, e, ebn0, other in jobs:
        data, segment = low_snr_memory(run, a, e, ebn0, other)
        label = f"A {a} E_UCI {e} Eb/N0 {ebn0} dB" + ("" if segment is None else f", segment {segment} not rank 0")
        run.add_job(a, e, kind="raw", value=data, label=label)
    run.notes.append("low SNR: CRC failures, and CRC11 outputs that are not the rank-0 path")


def t_uci_all_zero(run):
    run.add_job(20, 1024, kind="zero")
    run.add_job(12, 256, kind="zero")
    run.add_job(20, 1024, kind="noise", value=20.0)
    run.add_job(64, 2048, kind="noise", value=3.0)
    run.add_job(16, 100, kind="noise", value=1.0)
    run.add_job(400, 1100, kind="zero")
    run.add_job(20, 200)
    run.notes.append("noise-only and all-zero blocks with the DTX threshold at 0")


def t_uci_dtx_thresh(run):
    run.dtx_threshold = 8
    run.add_job(20, 1024, kind="level", value=8)  # MAG_SUM one below 8 E_r: DTX
    run.add_job(20, 1024, kind="clean", value=8)  # MAG_SUM = 8 E_r: decoded
    run.add_job(64, 2048, kind="noise", value=6.0)
    run.add_job(20, 1024, kind="zero")
    run.add_job(20, 200, kind="snr", value=6.0)
    run.add_job(16, 400, kind="noise", value=40.0)
    # segment 0 signal, segment 1 near zero
    _, code = uci.validate(400, 2400)
    a_bits = run.rng.integers(0, 2, 400).astype(np.uint8)
    coded = uci.encode_job(a_bits, code)
    data = np.where(coded == 0, 40, -40)
    data[code.e_r :] = uci.noise_bytes(code.e_r, run.rng, 2.0)
    run.add_job(400, 2400, kind="raw", value=data, label="A 400 E_UCI 2400, segment 1 noise of sigma 2")
    run.notes.append("DTX threshold 8: MAG_SUM on both sides of 8 E_r, noise, zero and a DTX second segment")


def t_uci_errors(run):
    _, code = run.add_job(400, 2400)
    run.fail_llr_beat(0, (code.e_r + code.e_r // 2) // BEAT_BYTES)
    run.add_job(20, 1024)
    run.fail_completion(1)
    _, code = run.add_job(361, 1100)
    assert code.e_r % BEAT_BYTES
    run.fail_llr_beat(2, code.e_r // BEAT_BYTES)
    run.add_job(64, 2048)
    run.fail_payload_beat(3, 0)
    run.add_job(20, 200)
    run.fail_descriptor(4)
    run.add_job(1706, 3600)
    run.fail_payload_beat(5, beats_of(-(-1706 // 8)) - 1)
    run.add_job(12, 40)
    run.fail_llr_beat(6, 0)
    run.add_job(100, 400)
    run.notes.append(
        "LLR read errors in segment 1, on the beat shared by both segments and on the first beat, "
        "payload write errors on the first and last beat, a descriptor read error, "
        "and the first write of completion 1 fails, so the UCI rings halt until UCI_RESTART"
    )


def t_uci_abort(run):
    run.add_job(1706, 16384)
    run.add_job(20, 1024)
    run.add_job(400, 2400)
    run.add_job(64, 300)
    run.add_job(12, 40)
    run.add_job(64, 2048)
    run.add_job(1706, 3600)
    run.abort_while_held(0, 0, 300)
    run.abort_while_held(2, 0, 300)
    run.abort_late(5, "decoding")
    run.abort_late(6, "writing")
    run.notes.append(
        "job 0 aborted while its segment 0 is read (segment 0 written), "
        "job 2 aborted while it waits (nothing read or written), "
        "job 5 while it decodes and job 6 while it writes its payload (every segment written)"
    )


def idle_target(run, a, e_uci, bound):
    """A single job on an idle path, with memory answering after 100 cycles and always
    ready, against its completion-time target."""
    run.top.latency = {"sys": (100, 100), "harq": (100, 100)}
    run.axi_ready_pct = 100
    run.time_bound = bound
    run.add_job(a, e_uci)
    run.notes.append(f"A {a} E_UCI {e_uci} alone, completion within {bound} cycles of the descriptor read")


def t_uci_target_harq_ack(run):
    idle_target(run, 20, 1024, 4000)


def t_uci_target_largest(run):
    idle_target(run, 1706, 16384, 24000)


def t_uci_mixed(run):
    run.top.add_job(1000, bg2=1, rate=0.4, qm=2)
    run.top.add_job(8192, rate=0.75, ebn0=4.5)
    downlink = run.with_downlink()
    downlink.add_job(2000, bg2=1, qm=2)
    downlink.add_job(3000, bg2=1, qm=4, rv=2)
    run.add_job(20, 1024)
    run.add_job(400, 4096)
    run.add_job(64, 2048)
    run.add_job(1706, 16384)
    run.add_job(12, 21)
    run.notes.append("UCI jobs beside uplink and downlink jobs on the shared system port")


def t_uci_sys_aw_slow(run):
    # AWREADY is rare while W, AR, R and B are always ready, and the system memory takes W
    # beats before their address, so write data of every requester queues ahead of its AW.
    run.top.latency = {"sys": (2, 10), "harq": (20, 100)}
    run.top.sys_aw_ready_pct = 15
    run.top.sys_w_before_aw = True
    run.axi_ready_pct = 100
    run.top.add_job(1000, bg2=1, rate=0.4, qm=2)
    run.top.add_job(8192, rate=0.75, ebn0=4.5)
    run.top.add_job(3000, bg2=1, rate=0.5, qm=4)
    downlink = run.with_downlink()
    downlink.add_job(2000, bg2=1, qm=2)
    downlink.add_job(3000, bg2=1, qm=4, rv=2)
    downlink.add_job(8192, qm=6)
    run.add_job(20, 1024)
    run.add_job(400, 4096)
    run.add_job(1706, 16384)
    run.add_job(64, 2048)
    run.notes.append(
        "uplink, downlink and UCI jobs write on the system port with AWREADY in 15 % of cycles and the "
        "memory taking W beats before their address"
    )


def t_uci_validation(run):
    run.ring_log2 = 5
    run.add_job(12, 40)  # A at its lower bound
    run.add_rejected(11, 1000)
    run.add_rejected(0, 1000)
    run.add_job(1706, 3600)  # A at its upper bound
    run.add_rejected(1707, 3600)
    run.add_rejected(2047, 16384)  # largest A field
    run.add_job(20, 8192)  # E_r 8192, one segment
    run.add_rejected(20, 0)
    run.add_rejected(20, 8193)
    run.add_job(1706, 16385)  # E_r 8192, two segments, odd E_UCI
    run.add_rejected(1706, 16386)  # E_r 8193 in two segments
    run.add_rejected(400, 0xFFFF_FFFF)  # E_UCI at its largest
    # Rate 1 needs clean LLRs to pass its CRC.
    run.add_job(12, 21, kind="clean")  # K + n_PC = E_r with parity-check bits
    run.add_rejected(12, 20)
    run.add_job(20, 31, kind="clean")  # K = E_r with CRC11
    run.add_rejected(20, 30)
    run.add_job(1706, 1729, kind="clean")  # K = E_r in two segments, odd E_UCI
    run.add_rejected(1706, 1727)
    run.add_rejected(20, 1024, llr_offset=8)
    run.add_rejected(20, 1024, payload_offset=4)
    run.add_rejected(64, 2048, llr_offset=1, payload_offset=15)
    run.add_job(64, 2048, llr_offset=16 * 255, payload_offset=16 * 255)  # aligned, near the end of a page
    # precedence: the earlier rule wins when two are broken
    run.add_rejected(11, 0, llr_offset=8)
    run.add_rejected(1707, 0)
    run.add_rejected(20, 8193, payload_offset=8)
    run.add_rejected(20, 30, llr_offset=8)
    run.add_job(400, 2400)
    expected = [uci.ST_OK, uci.ST_UCI_SMALL_A, uci.ST_UCI_SMALL_A, uci.ST_OK, uci.ST_UCI_BAD_A, uci.ST_UCI_BAD_A]
    expected += [uci.ST_OK, uci.ST_UCI_BAD_E, uci.ST_UCI_BAD_E, uci.ST_OK, uci.ST_UCI_BAD_E, uci.ST_UCI_BAD_E]
    expected += [uci.ST_OK, uci.ST_UCI_K_GT_E, uci.ST_OK, uci.ST_UCI_K_GT_E, uci.ST_OK, uci.ST_UCI_K_GT_E]
    expected += [uci.ST_BAD_ALIGN] * 3 + [uci.ST_OK]
    expected += [uci.ST_UCI_SMALL_A, uci.ST_UCI_BAD_A, uci.ST_UCI_BAD_E, uci.ST_UCI_K_GT_E, uci.ST_OK]
    assert [res.status for res in run.evaluate()] == expected
    run.notes.append(
        "one job per validation rule and its precedence, accepted jobs just inside each bound between them"
    )


def t_uci_abort_stages(run):
    run.add_job(300, 4000)  # one segment, N 1024
    run.add_job(20, 1024)
    run.add_job(1706, 16384)  # two segments of E_r 8192
    run.add_job(64, 2048)
    run.add_job(400, 2400)
    run.add_job(20, 200)
    run.add_job(100, 400)
    uci_more.abort_at_stage(run, 0, "decode")
    uci_more.abort_at_stage(run, 1, "done")
    uci_more.abort_at_stage(run, 2, "decode")
    uci_more.abort_at_stage(run, 3, "payload")
    uci_more.abort_at_stage(run, 4, "payload")
    uci_more.abort_at_stage(run, 5, "unknown")
    results = run.evaluate()
    aborted = [uci.ST_ABORTED, uci.ST_OK, uci.ST_ABORTED, uci.ST_ABORTED, uci.ST_ABORTED, uci.ST_OK, uci.ST_OK]
    assert [res.status for res in results] == aborted
    assert all(res.bits_written == res.code.a for res in results)
    run.notes.append(
        "aborts while job 0 (one segment) and job 2 (segment 1) decode and while the payloads of jobs 3 and 4 "
        "are written: each job writes every segment and reports ABORTED with ABORT_SEEN. Aborts of the tag "
        "of job 1 after its completion and of a tag no job holds are ignored"
    )


def t_uci_reset(run):
    run.add_job(1706, 16384)
    run.add_job(20, 1024)
    run.add_job(400, 2400)
    run.add_job(64, 2048)
    run.add_job(12, 40)
    run.add_job(300, 4000)
    run.add_job(20, 200)
    uci_more.reset_after(run, 2 + run.top.seed % 3)
    run.notes.append(
        "the block is reset after some UCI completions with the other jobs in flight, then the rings are "
        "reprogrammed and every job runs again"
    )


def t_uci_pusch_demux(run):
    layout = uci_mux.Layout(subcarriers=48, qm=4, layers=2)
    pushes = [uci_more.pusch_with_uci(run, a, bits, layout) for a, bits in ((20, 560), (400, 1152))]
    layout = uci_mux.Layout(subcarriers=48, qm=2, layers=1)
    pushes.append(uci_more.pusch_with_uci(run, 12, 200, layout, tbs=600))
    uplink = run.top.evaluate()[1]
    for res, (a_bits, tb_bits), job in zip(uplink, pushes, run.evaluate()):
        assert res.status == gen_top.seg.ST_OK
        assert res.hard_bytes[: len(tb_bits) // 8] == np.packbits(tb_bits).tobytes()
        assert job.status == uci.ST_OK and np.array_equal(job.payload_bits, a_bits)
    run.notes.append(
        "three PUSCHs with HARQ-ACK (A 20, 400 in two segments, and 12) multiplexed as TS 38.212 section 6.2.7 "
        "places it, scrambled whole: the demultiplexer descrambles, the UL-SCH LLRs go on the stream with "
        "DESCR_OFF 1 and the HARQ-ACK LLRs to memory for a UCI job"
    )


TESTS = {
    "uci_pc": t_uci_pc,
    "uci_segments": t_uci_segments,
    "uci_repeat": t_uci_repeat,
    "uci_puncture": t_uci_puncture,
    "uci_n32": t_uci_n32,
    "uci_e_max": t_uci_e_max,
    "uci_buffer_reuse": t_uci_buffer_reuse,
    "uci_rep_saturating": t_uci_rep_saturating,
    "uci_list_tie": t_uci_list_tie,
    "uci_low_snr": t_uci_low_snr,
    "uci_all_zero": t_uci_all_zero,
    "uci_dtx_thresh": t_uci_dtx_thresh,
    "uci_mixed": t_uci_mixed,
    "uci_sys_aw_slow": t_uci_sys_aw_slow,
    "uci_errors": t_uci_errors,
    "uci_abort": t_uci_abort,
    "uci_target_harq_ack": t_uci_target_harq_ack,
    "uci_target_largest": t_uci_target_largest,
    "uci_validation": t_uci_validation,
    "uci_abort_stages": t_uci_abort_stages,
    "uci_reset": t_uci_reset,
    "uci_pusch_demux": t_uci_pusch_demux,
}


def build(name, seed):
    run = UciRun(seed)
    TESTS[name](run)
    return run


def main():
    parser = argparse.ArgumentParser(description="UCI top-level vectors")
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
    for res in build(args.test, args.seed).write(args.out):
        print(f"uci job {res.index} status {res.status:02x} flags {res.flags:02x} bits {res.bits_written}")


if __name__ == "__main__":
    sys.exit(main())
