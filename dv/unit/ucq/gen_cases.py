#!/usr/bin/env python3
"""UCI job queue cases: descriptors, planned path outcomes, expected jobs, records and registers."""
import argparse
import os
import random
import struct
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from wz_model import uci, uci_vectors  # noqa: E402

UCI_SLOTS = 4
MASK48 = (1 << 48) - 1

ABORT_NONE = 0
ABORT_FOUND = 1
ABORT_CLOSING = 2  # requested while the completion write is held, so ignored

IRQ_DESC_ERR = 1 << 1
IRQ_FATAL = 1 << 2
IRQ_LLR_ERR = 1 << 3
IRQ_OUT_ERR = 1 << 4
IRQ_REJECT = 1 << 5

NO_C = (uci.ST_DESC_ERR, uci.ST_UCI_SMALL_A, uci.ST_UCI_BAD_A)


class Job:
    def __init__(self, **fields):
        self.tag = 0
        self.a = 0
        self.e_uci = 0
        self.llr_addr = 0
        self.payload_addr = 0
        self.cookie = 0
        self.desc_err = False
        self.gate = None  # job whose validation and abort release this job's done record
        self.abort = ABORT_NONE
        self.cmpl_fail = False
        self.written = 0  # segments written by the path
        self.dtx = [0, 0]
        self.crc_fail = [0, 0]
        self.metric = [0, 0]
        self.mag_sum = [0, 0]
        self.llr_err = False
        self.aborted = False
        self.out_err = False
        self.bits_written = 0
        self.__dict__.update(fields)

    def pack(self):
        # Unused words, the bits above each field and address bits 63:48 carry
        # noise, which the block must ignore.
        def noise():
            return random.getrandbits(32)

        word0 = (self.tag & 0xFFFF) | noise() << 16 & 0xFFFF0000
        word1 = (self.a & 0x7FF) | noise() << 11 & 0xFFFFF800
        return struct.pack(
            "<4I2Q4I2Q",
            word0,
            word1,
            self.e_uci & 0xFFFFFFFF,
            noise(),
            (self.llr_addr & MASK48) | random.getrandbits(16) << 48,
            (self.payload_addr & MASK48) | random.getrandbits(16) << 48,
            noise(),
            noise(),
            noise(),
            noise(),
            random.getrandbits(64),
            self.cookie,
        )


# PATH OUTCOMES
def seg_payload(code):
    """Payload bits of each segment without the filler bit."""
    if code.c == 1:
        return [code.a]
    return [code.a // 2, code.a - code.a // 2]


def plan_outcome(job, code):
    """Done record the path would return for an accepted job.

    The flags are drawn often and independently, so that every pair of them
    meets in the status precedence.
    """
    job.written = code.c
    if random.random() < 0.2:
        job.written = random.randrange(0, code.c)
        job.llr_err = True
    if job.abort == ABORT_FOUND and not job.llr_err:
        job.written = random.randrange(0, code.c + 1)
        job.aborted = job.written < code.c
    for r in range(job.written):
        job.mag_sum[r] = random.getrandbits(random.choice((4, 12, 24)))
        if random.random() < 0.25:
            job.dtx[r] = 1
        else:
            job.crc_fail[r] = int(random.random() < 0.3)
            job.metric[r] = random.choice((0, 4095, random.getrandbits(12)))
    job.bits_written = sum(seg_payload(code)[: job.written])
    job.out_err = job.bits_written > 0 and random.random() < 0.25


def final_status(job, val_status):
    """Precedence of the UCI completion table."""
    if val_status != uci.ST_OK:
        return val_status
    if job.abort == ABORT_FOUND:
        return uci.ST_ABORTED
    if job.llr_err:
        return uci.ST_UCI_LLR_ERR
    if job.out_err:
        return uci.ST_OUTPUT_ERR
    if any(job.dtx):
        return uci.ST_UCI_DTX
    if any(job.crc_fail):
        return uci.ST_UCI_CRC_FAIL
    return uci.ST_OK


def record(job, index, status, c_field, accepted):
    abort_seen = int(job.abort == ABORT_FOUND)
    tag, cookie = (0, 0) if job.desc_err else (job.tag, job.cookie)
    word0 = tag | status << 16 | c_field << 24
    word1 = abort_seen << 6
    word2 = (index & 0xFFFF) << 16
    word3 = word4 = word5 = 0
    if accepted:
        word1 |= job.dtx[0] | job.dtx[1] << 1 | job.crc_fail[0] << 2 | job.crc_fail[1] << 3
        word1 |= int(job.llr_err) << 4 | int(job.out_err) << 5
        word2 |= job.bits_written
        word3 = job.metric[0] | job.metric[1] << 16
        word4, word5 = job.mag_sum
    return struct.pack("<6IQ", word0, word1, word2, word3, word4, word5, cookie)


# DESCRIPTOR SOURCES
class Maker:
    def __init__(self):
        self.next_tag = 0x100
        self.directed = list(uci_vectors.CODES)
        random.shuffle(self.directed)
        self.edges = list(uci_vectors.EDGES)
        random.shuffle(self.edges)

    def tag(self):
        self.next_tag += random.randrange(1, 40)
        return self.next_tag & 0xFFFF

    def job(self, a, e_uci, llr_addr=None, payload_addr=None):
        return Job(
            tag=self.tag(),
            a=a,
            e_uci=e_uci,
            llr_addr=random.getrandbits(44) << 4 if llr_addr is None else llr_addr,
            payload_addr=random.getrandbits(44) << 4 if payload_addr is None else payload_addr,
            cookie=random.getrandbits(64),
        )

    def accepted(self):
        if self.directed and random.random() < 0.3:
            return self.job(*self.directed.pop())
        while True:
            kind = random.random()
            if kind < 0.3:
                a = random.randrange(uci.A_MIN, 20)
            elif kind < 0.6:
                a = random.randrange(20, 360)
            else:
                a = random.randrange(360, uci.A_MAX + 1)
            if random.random() < 0.5:
                e = random.randrange(1, 2 * uci.E_MAX + 2)
            else:
                e = random.randrange(a, 3 * a + 200)
            if uci.validate(a, e)[0] == uci.ST_OK:
                return self.job(a, e)

    def rejected(self):
        if self.edges and random.random() < 0.4:
            a, e, llr, payload = self.edges.pop()
            return self.job(a, e, llr, payload)
        job = self.accepted()
        kind = random.randrange(7)
        if kind == 0:
            job.a = random.randrange(0, uci.A_MIN)
        elif kind == 1:
            job.a = random.randrange(uci.A_MAX + 1, 2048)
        elif kind == 2:
            job.e_uci = 0
        elif kind == 3:
            c = uci.segments(job.a, 1 << 20)
            job.e_uci = random.choice((c * (uci.E_MAX + 1), random.randrange(c * (uci.E_MAX + 1), 1 << 32)))
        elif kind == 4:
            # E_r just below K + n_PC
            for _ in range(100):
                a = random.randrange(uci.A_MIN, uci.A_MAX + 1)
                e = random.randrange(1, 2 * a + 40)
                if uci.validate(a, e)[0] == uci.ST_UCI_K_GT_E:
                    job.a, job.e_uci = a, e
                    break
        elif kind == 5:
            job.llr_addr |= random.randrange(1, 16)
        else:
            job.payload_addr |= random.randrange(1, 16)
        return job

    def garbage(self):
        job = random.choice((self.accepted, self.rejected))()
        job.desc_err = True
        return job


# GROUPS
def make_group(maker, count, patterns):
    jobs = []
    while len(jobs) < count:
        p = random.choice(patterns)
        if p == "accept":
            jobs.append(maker.accepted())
        elif p == "reject":
            jobs.append(maker.rejected())
        elif p == "desc_err":
            jobs.append(maker.garbage())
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
            job = random.choice((maker.accepted, maker.rejected))()
            job.abort = ABORT_CLOSING
            jobs.append(job)
        elif p == "cmpl_fail":
            job = random.choice((maker.accepted, maker.rejected))()
            job.cmpl_fail = True
            jobs.append(job)
    return jobs


def expect_group(jobs, first_index):
    """Fills in statuses and records. Returns the lines and the register effects."""
    lines = []
    effects = {"done": 0, "rejected": 0, "blocks": 0, "crc_fail": 0, "dtx": 0, "irq": 0}
    for n, job in enumerate(jobs):
        index = first_index + n
        status, code = uci.validate(job.a, job.e_uci, job.llr_addr, job.payload_addr, job.desc_err)
        accepted = status == uci.ST_OK
        # The completion of a rejected job may start at once, so only an accepted one is held.
        if job.abort == ABORT_CLOSING and not accepted:
            job.abort = ABORT_NONE
        if accepted:
            plan_outcome(job, code)
        c_field = 0 if status in NO_C else uci.segments(job.a, job.e_uci)
        final = final_status(job, status)
        rec = record(job, index, final, c_field, accepted)
        gate = job.gate if job.gate is not None else n
        fields = (0,) * 11
        if accepted:
            fields = (code.c - 1, code.filler, code.a) + uci_vectors.code_fields(code)
        done = (
            job.written,
            job.dtx[0] | job.dtx[1] << 1,
            job.crc_fail[0] | job.crc_fail[1] << 1,
            int(job.llr_err),
            int(job.aborted),
            int(job.out_err),
            job.bits_written,
            job.metric[0],
            job.metric[1],
            job.mag_sum[0],
            job.mag_sum[1],
        )
        lines.append(
            "job %d %s %d %d %02x %d %d %d %s %s %s"
            % (
                index,
                job.pack().hex(),
                int(job.desc_err),
                int(accepted),
                status,
                first_index + gate,
                job.abort,
                int(job.cmpl_fail),
                rec.hex(),
                " ".join("%d" % v for v in fields),
                " ".join("%d" % v for v in done),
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
            effects["blocks"] += sum(1 for r in range(job.written) if not job.dtx[r])
            effects["crc_fail"] += sum(job.crc_fail)
            effects["dtx"] += sum(job.dtx)
            if job.llr_err:
                effects["irq"] |= IRQ_LLR_ERR
            if job.out_err:
                effects["irq"] |= IRQ_OUT_ERR
        if job.cmpl_fail:
            effects["irq"] |= IRQ_FATAL
    return lines, effects


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    random.seed(args.seed)
    maker = Maker()

    plan = [
        # ring log2, reset after this many completions (-1 none), jobs, patterns
        (3, -1, 40, ["accept"] * 4 + ["reject"] * 3 + ["desc_err"]),
        (2, -1, 30, ["accept", "abort", "abort", "abort_reject", "abort_closing", "reject"]),
        (13, -1, 20, ["accept"] * 3 + ["cmpl_fail", "reject", "desc_err"]),
        (4, -1, 80, ["accept"] * 3 + ["reject"] * 2 + ["abort"]),
        (3, 6, 20, ["accept", "reject", "desc_err", "abort"]),
        (0, -1, 14, ["accept", "reject", "abort", "cmpl_fail", "desc_err"]),
    ]

    lines = []
    index = 0
    totals = {"done": 0, "rejected": 0, "blocks": 0, "crc_fail": 0, "dtx": 0}
    for log2, reset_after, count, patterns in plan:
        jobs = make_group(maker, count, patterns)
        lines.append("group %d %d %d" % (log2, reset_after, len(jobs)))
        body, effects = expect_group(jobs, index)
        lines += body
        if reset_after >= 0:
            index = 0
            totals = {key: 0 for key in totals}
            lines.append("end -1 -1 -1 -1 -1 0")
            continue
        index += len(jobs)
        for key in totals:
            totals[key] += effects[key]
        lines.append(
            "end %d %d %d %d %d %x"
            % (totals["done"], totals["rejected"], totals["blocks"], totals["crc_fail"], totals["dtx"], effects["irq"])
        )

    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")
    print("%d jobs in %d groups, %d directed codes and %d validation edges left unused"
          % (sum(1 for line in lines if line.startswith("job")), len(plan), len(maker.directed), len(maker.edges)))


if __name__ == "__main__":
    main()
