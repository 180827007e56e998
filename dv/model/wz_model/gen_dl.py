import argparse
import os
import sys

import numpy as np

from . import dl, gen_top, scramble, seg

DL_DESC_BASE = 0x1200_0000
DL_CMPL_BASE = 0x1300_0000
PAYLOAD_BASE = 0x5000_0000
CODED_BASE = 0x6000_0000
DL_STRIDE = 0x20_0000  # room for G up to 16 Mbit
LOOPBACK_AMPLITUDE = 16
QUIET_CYCLES = 2000  # coded-bit write silence before a mid-job abort is written
APPENDED = ("config.txt", "mem_init.txt", "expect.txt", "faults.txt", "expect_mask.txt")


class DlRun:
    """Downlink jobs beside an uplink TopRun, written into one vector directory."""

    def __init__(self, seed, ring_log2=3, uplink=None):
        self.top = uplink or gen_top.TopRun(seed)
        self.rng = np.random.default_rng([seed, 0xD1])
        self.ring_log2 = ring_log2
        self.descriptors = []
        self.payloads = []
        self.events = {}
        self.aborts = []  # (job, payload beats before the hold)
        self.queued_aborts = []  # (job, job ahead of it, payload beats of that job before the hold)
        self.cmpl_faults = []
        self.loopbacks = []  # (downlink job, uplink job)
        self.reset_writes = 0
        self.axi_ready_pct = None
        self.write_ready_pct = 100  # WREADY of the system memory, drawn on top of axi_ready_pct
        self.error_requests = []  # (job, failed beat, beat of its block unrequested at the error)
        self.notes = []

    # JOBS

    def add_job(
        self,
        tbs,
        crc_type=None,
        bg2=0,
        qm=2,
        layers=1,
        rv=0,
        g=None,
        rate=0.6,
        lbrm=0,
        nref=0,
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

        # Buffers start at a random beat of their 4 KB page, so bursts have to split.
        desc = dl.DlDescriptor(
            tag=0x900 + index,
            crc_type=crc_type,
            bg2=bg2,
            lbrm=lbrm,
            rv=rv,
            qm=qm,
            layers=layers,
            zc=geometry[6] or 0,
            tbs=tbs,
            g=g,
            nref=nref,
            payload_addr=PAYLOAD_BASE + DL_STRIDE * index + 16 * int(self.rng.integers(256)),
            out_addr=CODED_BASE + DL_STRIDE * index + 16 * int(self.rng.integers(256)),
            cookie=int(self.rng.integers(1 << 63)) | 1 << 62,
        )
        for key, value in (override or {}).items():
            setattr(desc, key, value)
        status = dl.validate(desc)[0]
        assert (status == seg.ST_OK) == expect_ok, f"downlink job {index} status {status:02x}"
        self.descriptors.append(desc)
        self.payloads.append(self.rng.integers(0, 256, max(tbs, 0) // 8, dtype=np.uint8).tobytes())
        return desc

    def event(self, job):
        return self.events.setdefault(job, dl.DlEvents())

    def fail_payload_beat(self, job, beat):
        ev = self.event(job)
        ev.payload_errors = tuple(ev.payload_errors) + (beat,)

    def fail_beat_before_request(self, job, failed, last):
        """Fail payload beat failed and require its error response to come before beat
        last of the same block is requested."""
        self.fail_payload_beat(job, failed)
        self.error_requests.append((job, failed, last))

    def fail_coded_write(self, job, offset):
        self.event(job).out_error_addr = self.descriptors[job].out_addr + offset

    def fail_completion(self, job):
        self.event(job).cmpl_write_error = True
        self.cmpl_faults.append(job)

    def fail_descriptor(self, job):
        self.event(job).desc_err = True

    def abort_after_beats(self, job, beats):
        """Abort once the job has received this many payload beats, with the payload
        read held there. The blocks fully read by then are written and no other."""
        desc = self.descriptors[job]
        _, sg, _ = dl.validate(desc)
        complete = 0
        for r in range(sg.c):
            span = dl.block_beats(sg, desc.tbs, r)
            if span is None or span[1] >= beats:
                break
            complete += 1
        ev = self.event(job)
        ev.abort_before = complete
        ev.abort_window = True
        self.aborts.append((job, beats))

    def abort_queued(self, job, ahead, beats):
        """Abort job while the payload reads of the job ahead of it are held after this many
        beats, so the payload reader cannot have taken it."""
        assert ahead < job
        ev = self.event(job)
        ev.abort_before = 0
        ev.abort_queued = True
        self.queued_aborts.append((job, ahead, beats))

    def add_loopback(self, job):
        """Uplink job that decodes the coded bits of downlink job job."""
        desc = self.descriptors[job]
        res = dl.run_job(job, desc, self.payloads[job])
        coded = np.concatenate(res.block_bits)
        bits = dl.payload_bits(self.payloads[job], desc.tbs)
        updesc, _, _ = self.top.add_job(
            desc.tbs,
            crc_type=desc.crc_type,
            bg2=desc.bg2,
            qm=desc.qm,
            layers=desc.layers,
            rv=desc.rv,
            g=desc.g,
            lbrm=desc.lbrm,
            nref=desc.nref,
            max_iter=8,
            et=seg.ET_SYNDROME,
            tb_bits=bits,
        )
        llrs = loopback_llrs(coded, updesc.c_init)
        self.top.streams[-1] = self.top.beats(updesc.tag, llrs)
        self.loopbacks.append((job, len(self.top.descriptors) - 1))
        return updesc

    # MODEL AND FILES

    def evaluate(self):
        return dl.run(self.descriptors, self.payloads, self.events)

    def max_cycles(self):
        cycles = 20000
        for desc in self.descriptors:
            write_cycles = desc.g // 8 * 100 // self.write_ready_pct
            cycles += 1000 + 2 * (desc.tbs // 128) + write_cycles + 400 * max(1, desc.g // 8000)
        return cycles + QUIET_CYCLES * 2 * len(self.aborts) + 4000 * len(self.queued_aborts)

    def write(self, out):
        # Downlink lines are appended to the uplink files, so files left by an earlier
        # run in the same directory are removed first.
        for name in APPENDED + ("dl_jobs.txt", "dl_coded.txt", "dl_aborts.txt", "aborts.txt", "jobs.txt"):
            if os.path.exists(os.path.join(out, name)):
                os.remove(os.path.join(out, name))
        self.top.write(out)
        results = self.evaluate()
        size = 1 << self.ring_log2
        assert len(self.descriptors) <= size
        assert all(results[job].status == seg.ST_OK for job, _ in self.loopbacks)

        lines = {name: [] for name in APPENDED + ("dl_jobs.txt", "dl_coded.txt")}
        config = lines["config.txt"]
        config.append(f"dl_desc_base {DL_DESC_BASE:x}")
        config.append(f"dl_cmpl_base {DL_CMPL_BASE:x}")
        config.append(f"dl_ring_log2 {self.ring_log2}")
        config.append(f"dl_jobs {len(self.descriptors)}")
        config.append(f"dl_max_cycles {self.max_cycles()}")
        if self.cmpl_faults:
            config.append(f"dl_restarts {len(self.cmpl_faults)}")
        if self.reset_writes:
            config.append(f"dl_reset_writes {self.reset_writes}")
        if self.axi_ready_pct is not None:
            config.append(f"axi_ready_pct {self.axi_ready_pct}")
        if self.write_ready_pct != 100:
            config.append(f"sys_w_ready_pct {self.write_ready_pct}")
        for job, failed, last in self.error_requests:
            config.append(f"dl_error_before_request {job} {failed} {last}")
        for job, upjob in self.loopbacks:
            config.append(f"dl_loopback {job} {upjob} {LOOPBACK_AMPLITUDE}")

        for index, (desc, payload) in enumerate(zip(self.descriptors, self.payloads)):
            lines["mem_init.txt"].append(f"{DL_DESC_BASE + dl.DESC_BYTES * index:x} {desc.pack().hex()}")
            for offset in range(0, len(payload), 64):
                lines["mem_init.txt"].append(f"{desc.payload_addr + offset:x} {payload[offset:offset + 64].hex()}")

        expect = lines["expect.txt"]
        for note in self.notes:
            expect.append(f"# {note}")
        windows = {job for job, ev in self.events.items() if ev.abort_window}
        for res, desc in zip(results, self.descriptors):
            expect.append(
                f"# downlink job {res.index} tag {desc.tag:04x} status {res.status:02x} "
                f"blocks {res.blocks_written} halted {int(res.halted)}"
            )
        for res, desc in zip(results, self.descriptors):
            entry = DL_CMPL_BASE + dl.CMPL_BYTES * (res.index % size)
            expect.append(f"{entry:x} {res.record.hex()}")
            accepted = res.status not in range(seg.ST_DESC_ERR, seg.ST_DUP_TAG + 1)
            if res.index in windows:
                if len({status for _, status in res.outcomes}) > 1:
                    lines["expect_mask.txt"].append(f"{entry + 2:x} 00")
                lines["expect_mask.txt"].append(f"{entry + 4:x} 00")
            elif accepted:
                for offset in range(0, len(res.coded), 64):
                    expect.append(f"{desc.out_addr + offset:x} {res.coded[offset:offset + 64].hex()}")

            # Every job is listed, so the testbench knows the ranges it may read and write.
            # A window job's record is checked against the model's list of legal outcomes.
            written = [blocks for blocks, _ in res.outcomes] or [res.blocks_written]
            beats = dl.payload_beats(desc.tbs) if accepted else 0
            read_limit = beats if res.payload_read else 0
            lines["dl_jobs.txt"].append(
                f"job {res.index} {desc.tag:04x} {res.status:02x} {desc.payload_addr:x} {beats} "
                f"{desc.out_addr:x} {desc.g} {min(written)} {max(written)} {int(res.index in windows)} "
                f"{read_limit}"
            )
            if res.index in windows:
                for blocks, status in res.outcomes:
                    lines["dl_jobs.txt"].append(f"outcome {res.index} {blocks} {status:02x}")
            for r, end in enumerate(res.block_ends):
                lines["dl_jobs.txt"].append(f"end {res.index} {r} {end}")
            if res.index in windows:
                full = dl.pack_bits(np.concatenate(res.block_bits))
                for offset in range(0, len(full), 64):
                    lines["dl_coded.txt"].append(f"{desc.out_addr + offset:x} {full[offset:offset + 64].hex()}")

        for job, ev in sorted(self.events.items()):
            desc = self.descriptors[job]
            for beat in ev.payload_errors:
                lines["faults.txt"].append(f"slverr_beat {desc.payload_addr + dl.BEAT_BYTES * beat:x}")
            if ev.out_error_addr is not None:
                lines["faults.txt"].append(f"slverr_sys {ev.out_error_addr:x}")
            if ev.cmpl_write_error:
                lines["faults.txt"].append(f"slverr_sys {DL_CMPL_BASE + dl.CMPL_BYTES * (job % size):x}")
            if ev.desc_err:
                lines["faults.txt"].append(f"slverr_sys {DL_DESC_BASE + dl.DESC_BYTES * (job % size) + 16:x}")
        # The testbench writes the aborts one after another, in job order.
        aborts = []
        for job, beats in self.aborts:
            aborts.append((job, f"dl_abort {self.descriptors[job].tag:04x} {beats} {QUIET_CYCLES}"))
        for job, ahead, beats in self.queued_aborts:
            tags = f"{self.descriptors[job].tag:04x} {self.descriptors[ahead].tag:04x}"
            aborts.append((job, f"dl_abort_queued {tags} {beats}"))
        aborts = [line for _, line in sorted(aborts)]

        for name, new in list(lines.items()) + [("dl_aborts.txt", aborts)]:
            if not new and name not in ("dl_jobs.txt", "dl_coded.txt"):
                continue
            with open(os.path.join(out, name), "a", encoding="ascii") as handle:
                handle.write("".join(line + "\n" for line in new))
        return results


def loopback_llrs(coded, c_init, amplitude=LOOPBACK_AMPLITUDE):
    """Clean LLRs of the coded bits, scrambled so the uplink descrambler undoes it."""
    scrambled = np.asarray(coded, dtype=np.uint8) ^ scramble.gold(c_init, len(coded))
    return amplitude * (1 - 2 * scrambled.astype(np.int64))


def straddling_beat(sg, tbs, r):
    """The payload beat that carries the end of block r - 1 and the start of block r."""
    previous = dl.block_beats(sg, tbs, r - 1)
    current = dl.block_beats(sg, tbs, r)
    assert previous[1] == current[0], "blocks meet on a beat boundary"
    return current[0]


# TESTS


def t_dl_basic(run):
    run.ring_log2 = 4
    run.add_job(8192, qm=1, rv=0, rate=0.8)
    run.add_job(2000, bg2=1, qm=2, rv=1, rate=0.5)
    run.add_job(20496, qm=4, layers=2, rv=2, rate=0.7)
    run.add_job(3240, bg2=1, qm=6, rv=3, rate=0.6)
    run.add_job(12008, qm=8, layers=4, rv=1, rate=0.85)
    run.add_job(8192, lbrm=1, nref=12000, g=10400, qm=2, rv=3)
    run.add_job(3000, bg2=1, lbrm=1, nref=4000, g=6000, qm=4, rv=2)
    run.add_job(5000, bg2=1, qm=8, layers=3, rv=0, rate=0.4)
    run.add_job(1000, bg2=1, override={"qm": 3}, expect_ok=False)


def t_dl_repeat(run):
    run.add_job(1000, bg2=1, g=6000, qm=2)
    run.add_job(1000, g=8000, qm=4, rv=2)
    run.add_job(200, bg2=1, g=3000, qm=2, rv=3)
    run.add_job(3000, bg2=1, lbrm=1, nref=4000, g=20000, qm=2, rv=1)


def t_dl_zc2(run):
    for g, qm, rv in ((40, 2, 0), (36, 1, 1), (64, 4, 2), (96, 8, 3)):
        run.add_job(8, crc_type=seg.CRC_NONE, bg2=1, g=g, qm=qm, rv=rv)


def t_dl_crc16(run):
    run.add_job(3824, crc_type=seg.CRC_16, qm=2, rate=0.6)
    run.add_job(1000, crc_type=seg.CRC_16, bg2=1, qm=4, rv=1, rate=0.5)
    run.add_job(24, crc_type=seg.CRC_16, bg2=1, qm=2, g=200)


def t_dl_c152(run):
    run.add_job(1277992, qm=8, layers=4, g=152 * 32 * 70 + 32 * 9)


def t_dl_e_odd(run):
    run.add_job(1000, bg2=1, qm=1, g=3001)
    run.add_job(5000, qm=1, g=9999)
    run.add_job(40016, qm=1, g=80001, rv=2)


def t_dl_mixed(run):
    run.top.latency = {"sys": (5, 120), "harq": (20, 100)}
    run.top.gap_pct = 20
    run.axi_ready_pct = 60
    run.top.add_job(8192, rate=0.75, ebn0=4.5)
    run.top.add_job(20496, rate=0.8, qm=4, et=seg.ET_CRC)
    run.top.add_job(1000, bg2=1, rate=0.4, qm=2)
    run.top.add_job(5000, bg2=1, rate=0.5, qm=6, et=seg.ET_SYNDROME)
    run.add_job(20496, qm=4, rate=0.7)
    run.add_job(2000, bg2=1, qm=2, rv=1)
    run.add_job(40016, qm=8, layers=2, rv=2, rate=0.85)
    run.add_job(8192, lbrm=1, nref=12000, g=10400, qm=2, rv=3)
    run.add_job(1000, bg2=1, qm=6, rate=0.3)


def t_dl_payload_straddle(run):
    desc = run.add_job(40016, qm=8, rate=0.8)
    _, sg, _ = dl.validate(desc)
    run.fail_payload_beat(0, straddling_beat(sg, desc.tbs, 2))
    run.add_job(2000, bg2=1, qm=2)
    run.notes.append("the payload beat shared by blocks 1 and 2 of job 0 fails, so only block 0 is written")


def t_dl_payload_err_burst_edge(run):
    desc = run.add_job(8456, qm=4, g=16384, override={"out_addr": CODED_BASE})
    _, sg, _ = dl.validate(desc)
    assert sg.c == 2 and set(sg.e) == {8192}
    last = dl.block_beats(sg, desc.tbs, 1)[1]
    assert dl.block_beats(sg, desc.tbs, 0)[1] < last
    run.fail_payload_beat(0, last)
    run.add_job(2000, bg2=1, qm=2)
    run.notes.append(
        "the last payload beat of job 0 fails, so only block 0 is written: 8,192 bits, four whole bursts "
        "from a 256-byte aligned OUT_ADDR, the last of which ends where the job stops"
    )


def t_dl_payload_err_held(run):
    run.top.latency = {"sys": (4, 12), "harq": (20, 100)}
    run.write_ready_pct = 10
    desc = run.add_job(67368, qm=8, g=8 * 8928)
    _, sg, _ = dl.validate(desc)
    assert sg.c == 8
    late = dl.block_beats(sg, desc.tbs, 5)
    assert dl.block_beats(sg, desc.tbs, 4)[1] <= late[0]
    run.fail_beat_before_request(0, late[0] + 1, late[1])
    run.add_job(20496, qm=4, rate=0.7)
    run.add_job(2000, bg2=1, qm=2, rv=1)
    run.notes.append(
        "the second payload beat of block 5 of job 0 fails while slow coded-bit writes hold the "
        "payload reader back, so the end of block 5 is never requested and blocks 0 to 4 are written"
    )


def t_dl_out_err(run):
    desc = run.add_job(20496, qm=4, rate=0.6)
    run.fail_coded_write(0, (desc.g // 8) // 2 // 16 * 16)
    run.add_job(2000, bg2=1, qm=2)
    run.fail_descriptor(1)
    run.add_job(1000, bg2=1, qm=4)
    run.notes.append("a coded-bit write of job 0 and the descriptor read of job 1 fail")


def t_dl_cmpl_err(run):
    run.add_job(2000, bg2=1, qm=2)
    run.add_job(8192, qm=4, rate=0.7)
    run.add_job(1000, bg2=1, qm=2)
    run.fail_completion(1)
    run.notes.append("the first write of downlink completion 1 fails, the rings halt until DL_RESTART")


def t_dl_abort(run):
    run.add_job(20496, qm=2, rate=0.7)
    run.add_job(2000, bg2=1, qm=2)
    desc = run.add_job(40016, qm=4, rate=0.8)
    run.add_job(1000, bg2=1, qm=2)
    _, sg, _ = dl.validate(desc)
    run.abort_after_beats(0, 0)
    middle = dl.block_beats(sg, desc.tbs, 2)
    run.abort_after_beats(2, (middle[0] + middle[1]) // 2)
    run.notes.append("job 0 is aborted before any payload beat returns and job 2 half way through block 2")


def t_dl_abort_queued(run):
    run.add_job(40016, qm=4, rate=0.8)
    run.add_job(20496, qm=2, rate=0.7)
    run.add_job(2000, bg2=1, qm=2)
    run.add_job(8192, qm=4, rate=0.7)
    run.abort_queued(1, 0, 16)
    run.notes.append("job 1 is aborted while payload reads of job 0 are open, so it must read nothing")


def abort_with_failed_beat(run, job, hold, failed):
    run.abort_after_beats(job, hold)
    run.fail_payload_beat(job, failed)
    run.add_job(2000, bg2=1, qm=2)


def abort_at_block_end(run, qm, rate, block):
    desc = run.add_job(40016, qm=qm, rate=rate)
    _, sg, _ = dl.validate(desc)
    held = dl.block_beats(sg, desc.tbs, block)
    failed = dl.block_beats(sg, desc.tbs, 2)
    abort_with_failed_beat(run, 0, held[1] - 4, failed[0] + 1)


def t_dl_abort_payload_err(run):
    abort_at_block_end(run, qm=4, rate=0.8, block=1)
    run.notes.append("job 0 is aborted near the end of block 1 with a failed beat in block 2")


def t_dl_abort_payload_err_drop(run):
    abort_at_block_end(run, qm=2, rate=0.7, block=0)
    run.notes.append("job 0 is aborted near the end of block 0 and must drop its failed beat in block 2")


def t_dl_abort_payload_err_same_block(run):
    desc = run.add_job(40016, qm=6, rate=0.75)
    _, sg, _ = dl.validate(desc)
    held = dl.block_beats(sg, desc.tbs, 1)
    middle = (held[0] + held[1]) // 2
    abort_with_failed_beat(run, 0, middle, middle + 8)
    run.notes.append("job 0 is aborted in the middle of block 1 with a failed beat later in block 1")


def t_dl_reset(run):
    run.top.add_job(8192, rate=0.75, ebn0=4.5)
    run.top.add_job(5000, bg2=1, rate=0.5, qm=6)
    run.add_job(40016, qm=4, rate=0.8)
    run.add_job(20496, qm=2, rate=0.7)
    run.reset_writes = 40
    run.notes.append("reset after 40 coded-bit beats, then the whole run again")


def t_dl_loopback(run):
    run.add_job(20496, qm=4, rate=0.7, rv=0)
    run.add_loopback(0)
    run.add_job(2000, bg2=1, qm=6, rv=3, rate=0.4)
    run.add_loopback(1)
    run.notes.append("the coded bits of each downlink job are decoded on the uplink")


TESTS = {
    "dl_basic": t_dl_basic,
    "dl_repeat": t_dl_repeat,
    "dl_zc2": t_dl_zc2,
    "dl_crc16": t_dl_crc16,
    "dl_c152": t_dl_c152,
    "dl_e_odd": t_dl_e_odd,
    "dl_mixed": t_dl_mixed,
    "dl_payload_straddle": t_dl_payload_straddle,
    "dl_payload_err_burst_edge": t_dl_payload_err_burst_edge,
    "dl_payload_err_held": t_dl_payload_err_held,
    "dl_out_err": t_dl_out_err,
    "dl_cmpl_err": t_dl_cmpl_err,
    "dl_abort": t_dl_abort,
    "dl_abort_queued": t_dl_abort_queued,
    "dl_abort_payload_err": t_dl_abort_payload_err,
    "dl_abort_payload_err_drop": t_dl_abort_payload_err_drop,
    "dl_abort_payload_err_same_block": t_dl_abort_payload_err_same_block,
    "dl_reset": t_dl_reset,
    "dl_loopback": t_dl_loopback,
}


def build(name, seed):
    run = DlRun(seed)
    TESTS[name](run)
    return run


def main():
    parser = argparse.ArgumentParser(description="Downlink top-level vectors")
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
        print(f"downlink job {res.index} status {res.status:02x} blocks {res.blocks_written}")


if __name__ == "__main__":
    sys.exit(main())
