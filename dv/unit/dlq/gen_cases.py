#!/usr/bin/env python3
"""Downlink job queue cases with their expected completion records and registers."""
import argparse
import os
import random
import struct
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from wz_model import seg  # noqa: E402

ST_PAYLOAD_ERR = 0x23
DL_SLOTS = 4
MASK48 = (1 << 48) - 1

END_NONE = 0
END_PAYLOAD = 1
END_ABORT = 2

ABORT_NONE = 0
ABORT_FOUND = 1
ABORT_CLOSING = 2  # requested while the completion write is held, so ignored

IRQ_DESC_ERR = 1 << 1
IRQ_FATAL = 1 << 2
IRQ_PAYLOAD_ERR = 1 << 3
IRQ_OUT_ERR = 1 << 4
IRQ_REJECT = 1 << 5


class Job:
    def __init__(self, **fields):
        self.tag = 0
        self.crc_type = seg.CRC_24A
        self.bg2 = 0
        self.lbrm = 0
        self.rv = 0
        self.qm = 2
        self.layers = 1
        self.zc = 384
        self.tbs = 0
        self.g = 0
        self.nref = 0
        self.payload_addr = 0
        self.out_addr = 0
        self.cookie = 0
        self.desc_err = False
        self.gate = None  # job whose validation and abort release this job's done report
        self.abort = ABORT_NONE
        self.cmpl_fail = False
        self.cause = END_NONE
        self.blocks = 0
        self.out_err = False
        self.__dict__.update(fields)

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
        # Reserved words carry noise, which the block must ignore.
        noise = random.getrandbits(32)
        return struct.pack(
            "<8I4Q",
            word0,
            self.zc & 0x1FF,
            self.tbs & 0xFFFFFFFF,
            self.g & 0xFFFFFFFF,
            self.nref & 0xFFFFFFFF,
            noise,
            noise ^ 0x5A5A5A5A,
            0,
            self.payload_addr | random.getrandbits(16) << 48,
            self.out_addr | random.getrandbits(16) << 48,
            random.getrandbits(64),
            self.cookie,
        )


# VALIDATION
# The uplink rules of the model up to BAD_NCB, then the downlink address and tag rules.
def validate(job, lanes, tags_in_table):
    shared = seg.Descriptor(
        tag=job.tag,
        crc_type=job.crc_type,
        bg2=job.bg2,
        lbrm=job.lbrm,
        rv=job.rv,
        qm=job.qm,
        layers=job.layers,
        zc=job.zc,
        max_iter=1,
        et_mode=seg.ET_OFF,
        offset=0,
        tbs=job.tbs,
        g=job.g,
        nref=job.nref,
    )
    status, sg, c_field = seg.validate(shared, lanes)
    if status != seg.ST_OK:
        return status, None, c_field
    if job.payload_addr % 16 or job.out_addr % 16:
        return seg.ST_BAD_ALIGN, None, c_field
    if job.tag in tags_in_table:
        return seg.ST_DUP_TAG, None, c_field
    return seg.ST_OK, sg, c_field


# COMPLETION RECORD, from the downlink completion table
def record(job, index, status, c_field, accepted):
    abort_seen = job.abort == ABORT_FOUND
    if job.desc_err:
        tag, c_field, cookie = 0, 0, 0
    else:
        tag, cookie = job.tag, job.cookie
    blocks = job.blocks if accepted else 0
    word0 = tag | status << 16 | (c_field & 0xFF) << 24
    word1 = (blocks & 0xFF) | int(abort_seen) << 16
    word2 = (index & 0xFFFF) << 16
    return struct.pack("<4IQ2I", word0, word1, word2, 0, cookie, 0, 0)


def final_status(job, val_status):
    if job.desc_err:
        return seg.ST_DESC_ERR
    if val_status != seg.ST_OK:
        return val_status
    if job.cause == END_PAYLOAD:
        return ST_PAYLOAD_ERR
    if job.abort == ABORT_FOUND or job.cause == END_ABORT:
        return seg.ST_ABORTED
    if job.out_err:
        return seg.ST_OUTPUT_ERR
    return seg.ST_OK


# DESCRIPTOR SOURCES
class Maker:
    def __init__(self, lanes):
        self.lanes = lanes
        self.next_tag = 0x100
        self.good = self._good_params()

    def _good_params(self):
        """Transport blocks that pass every rule, with small and large C on both graphs."""
        found = []
        for bg2, crc_type, low, high in (
            (0, seg.CRC_24A, 3832, 8400),
            (0, seg.CRC_24A, 8500, 140000),
            (0, seg.CRC_24A, 600000, 1277992),
            (1, seg.CRC_16, 24, 3824),
            (1, seg.CRC_24A, 3832, 30000),
            (0, seg.CRC_NONE, 8, 8448),
        ):
            hits = 0
            for _ in range(20000):
                if hits == 6:
                    break
                tbs = random.randrange(low, high + 1) // 8 * 8
                b, c, _, _, kp, _, zc = seg.code_block_geometry(tbs, crc_type, bg2)
                if zc is None or zc > self.lanes or c > seg.MAX_CB:
                    continue
                if c > 1 and (tbs + 24) % (8 * c):
                    continue
                if tbs == 0:
                    continue
                found.append((bg2, crc_type, tbs, zc, c))
                hits += 1
        return found

    def tag(self):
        self.next_tag += random.randrange(1, 40)
        return self.next_tag & 0xFFFF

    def accepted(self):
        bg2, crc_type, tbs, zc, c = random.choice(self.good)
        qm = random.choice((1, 2, 4, 6, 8))
        layers = random.randrange(1, 5)
        g = qm * layers * (c * random.randrange(1, 60) + random.randrange(0, 3 * c))
        job = Job(
            tag=self.tag(),
            crc_type=crc_type,
            bg2=bg2,
            rv=random.randrange(4),
            qm=qm,
            layers=layers,
            zc=zc,
            tbs=tbs,
            g=g,
            lbrm=random.random() < 0.2,
            payload_addr=random.getrandbits(44) << 4,
            out_addr=random.getrandbits(44) << 4,
            cookie=random.getrandbits(64),
        )
        if job.lbrm:
            n = (50 if bg2 else 66) * zc
            k = (10 if bg2 else 22) * zc
            job.nref = random.randrange(k, n + 200)
        return job

    def rejected(self):
        job = self.accepted()
        kind = random.randrange(14)
        if kind == 0:
            job.crc_type = 3
        elif kind == 1:
            job.crc_type, job.tbs = seg.CRC_24A, random.randrange(1, 478) * 8
        elif kind == 2:
            job.tbs += random.randrange(1, 8)
        elif kind == 3:
            job.zc = random.choice((2, 7, 64, 208, 384)) if job.zc != 384 else 352
        elif kind == 4:
            job.crc_type, job.bg2, job.tbs = seg.CRC_24A, 0, 100008
            job.zc = seg.code_block_geometry(job.tbs, job.crc_type, 0)[6]
        elif kind == 5:
            job.crc_type, job.bg2, job.tbs = seg.CRC_24A, 1, 1277992
            job.zc = 384
        elif kind == 6:
            job.qm = random.choice((0, 3, 5, 7, 9, 15))
        elif kind == 7:
            job.layers = random.choice((0, 5, 7))
        elif kind == 8:
            job.g = random.choice((0, 1 << 24, job.g + 1))
        elif kind == 9:
            job.lbrm, job.nref = 1, random.randrange(0, 5 * job.zc)
        elif kind == 10:
            job.payload_addr |= random.randrange(1, 16)
        elif kind == 11:
            job.out_addr |= random.randrange(1, 16)
        elif kind == 12:
            job.g = job.qm * job.layers * random.randrange(0, 2)
        else:
            # Base graph 2 with byte-aligned blocks and C above 152
            job.crc_type, job.bg2 = seg.CRC_24A, 1
            while True:
                job.tbs = random.randrange(600000, seg.TBS_MAX + 1) // 8 * 8
                _, c, _, _, _, _, zc = seg.code_block_geometry(job.tbs, job.crc_type, 1)
                if zc is not None and (job.tbs + 24) % (8 * c) == 0:
                    break
            job.zc = zc
        return job

    def garbage(self):
        job = self.accepted()
        job.desc_err = True
        return job


def done_outcome(job, c):
    """Done report wz_rm would send, picked per job."""
    pick = random.random()
    job.blocks = c
    if job.abort == ABORT_FOUND:
        if pick < 0.4:
            job.cause, job.blocks = END_ABORT, random.randrange(0, c)
        elif pick < 0.7:
            job.cause, job.blocks = END_PAYLOAD, random.randrange(0, c)
        elif pick < 0.9:
            job.out_err = True
    elif pick < 0.12:
        job.cause, job.blocks = END_PAYLOAD, random.randrange(0, c)
    elif pick < 0.22:
        job.out_err = True


# GROUPS
def make_group(maker, count, patterns, lanes):
    jobs = []
    zero_used = False  # one tag 0 per group, so it never meets another
    while len(jobs) < count:
        p = random.choice(patterns)
        if p == "accept":
            jobs.append(maker.accepted())
        elif p == "reject":
            jobs.append(maker.rejected())
        elif p == "desc_err":
            jobs.append(maker.garbage())
        elif p == "dup":
            # The older job's done report waits until the duplicate is validated.
            first = maker.accepted()
            second = maker.accepted()
            second.tag = first.tag
            first.gate = len(jobs) + 1
            jobs += [first, second]
        elif p == "dup_after_desc_err" and not zero_used:
            zero_used = True
            # A descriptor error holds tag 0 in the table, which a later tag 0 must not
            # match. The accepted job ahead keeps the error in the table meanwhile.
            first = maker.accepted()
            bad = maker.garbage()
            zero = maker.accepted()
            zero.tag = 0
            first.gate = len(jobs) + 2
            jobs += [first, bad, zero]
        elif p == "abort":
            job = maker.accepted()
            job.abort = ABORT_FOUND
            jobs.append(job)
        elif p == "abort_reject":
            # The accepted job ahead keeps the rejected one from completing before the abort.
            first = maker.accepted()
            second = maker.rejected()
            second.abort = ABORT_FOUND
            first.gate = len(jobs) + 1
            jobs += [first, second]
        elif p == "abort_closing":
            job = maker.accepted()
            job.abort = ABORT_CLOSING
            jobs.append(job)
        elif p == "cmpl_fail":
            job = random.choice((maker.accepted, maker.rejected))()
            job.cmpl_fail = True
            jobs.append(job)
    return jobs


def expect_group(jobs, lanes, first_index):
    """Fills in statuses and records. Returns the lines and the register effects."""
    lines = []
    effects = {"done": 0, "rejected": 0, "blocks": 0, "irq": 0}
    for n, job in enumerate(jobs):
        index = first_index + n
        earlier = [jobs[m].tag for m in range(max(0, n - DL_SLOTS + 1), n) if not jobs[m].desc_err]
        if job.desc_err:
            status, sg, c_field = seg.ST_DESC_ERR, None, 0
        else:
            status, sg, c_field = validate(job, lanes, earlier)
        accepted = status == seg.ST_OK
        if job.abort == ABORT_CLOSING and not accepted:
            job.abort = ABORT_NONE
        if accepted:
            done_outcome(job, sg.c)
        else:
            job.cause, job.blocks, job.out_err = END_NONE, 0, False
        final = final_status(job, status)
        rec = record(job, index, final, c_field, accepted)
        gate = job.gate if job.gate is not None else n
        ctx = (0,) * 10
        if accepted:
            g_prime = job.g // (job.qm * job.layers)
            ctx = (sg.c, sg.kp, sg.k, sg.zc, sg.ils, sg.ncb, sg.k0, min(sg.e), max(sg.e), sg.c - g_prime % sg.c)
        lines.append(
            "job %d %s %d %d %d %d %d %d %d %d %s %s"
            % (
                index,
                job.pack().hex(),
                int(job.desc_err),
                int(accepted),
                first_index + gate,
                job.abort,
                int(job.cmpl_fail),
                job.cause,
                job.blocks,
                int(job.out_err),
                rec.hex(),
                " ".join("%d" % v for v in ctx),
            )
        )
        effects["done"] += 1
        if job.desc_err:
            effects["rejected"] += 1
            effects["irq"] |= IRQ_DESC_ERR
        elif not accepted:
            effects["rejected"] += 1
            effects["irq"] |= IRQ_REJECT
        else:
            effects["blocks"] += job.blocks
            if job.cause == END_PAYLOAD:
                effects["irq"] |= IRQ_PAYLOAD_ERR
            if job.out_err:
                effects["irq"] |= IRQ_OUT_ERR
        if job.cmpl_fail:
            effects["irq"] |= IRQ_FATAL
    return lines, effects


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, default=384)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    random.seed(args.seed * 1000 + args.lanes)
    maker = Maker(args.lanes)

    plan = [
        # ring log2, reset after this many completions (-1 none), jobs, patterns
        (3, -1, 40, ["accept"] * 4 + ["reject"] * 2 + ["desc_err", "dup", "dup_after_desc_err"]),
        (2, -1, 30, ["accept", "abort", "abort", "abort_reject", "abort_closing", "reject"]),
        (13, -1, 20, ["accept"] * 3 + ["cmpl_fail", "reject"]),
        (3, 6, 20, ["accept", "reject", "desc_err"]),
        (0, -1, 12, ["accept", "reject", "abort", "cmpl_fail"]),
    ]

    lines = []
    index = 0
    totals = {"done": 0, "rejected": 0, "blocks": 0}
    for log2, reset_after, count, patterns in plan:
        jobs = make_group(maker, count, patterns, args.lanes)
        lines.append("group %d %d %d" % (log2, reset_after, len(jobs)))
        body, effects = expect_group(jobs, args.lanes, index)
        lines += body
        if reset_after >= 0:
            index = 0
            totals = {"done": 0, "rejected": 0, "blocks": 0}
            lines.append("end -1 -1 -1 0")
            continue
        index += len(jobs)
        for key in totals:
            totals[key] += effects[key]
        lines.append(
            "end %d %d %d %x" % (totals["done"], totals["rejected"], totals["blocks"], effects["irq"])
        )

    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
