"""Jobs, engine results and expected memory bytes for the wz_out bench."""

import argparse
import random
import sys

import numpy as np
from py3gpp import nrCRCDecode, nrCRCEncode

LANES = 384

# Completion rings of the four cells: ring mask and CMPL_BASE. Cell 0 is the
# in-order ring. Cell 2's base moves while the rings are halted.
RING_MASK = [31, 7, 63, 15]
CMPL_BASE = [0x8000_0000, 0x8100_0020, 0x8200_0000, 0x8300_01E0]
MOVED_BASE = 0x8280_0060

ST = {
    "OK": 0x00, "DESC_ERR": 0x01, "BAD_CRC_TYPE": 0x11, "BAD_TBS": 0x12, "BAD_QM": 0x16,
    "ABORTED": 0x20, "OUTPUT_ERR": 0x21, "DECODE_FAIL": 0x22, "DEADLINE": 0x42,
}
CRC_24A, CRC_16, CRC_NONE = 0, 1, 2

# Block flag bits
BF_DTX, BF_ABORTED, BF_PRIOR, BF_INTEG, BF_WR_ERR, BF_NO_DATA, BF_TRUNC, BF_NOT_DEC = range(8)

# Job flag LATE, and the bench's TIME programs
JF_LATE = 10
TIME_SET, TIME_TICK = 0, 1
LATE_NO, LATE_YES, LATE_OBSERVE = 0, 1, 2
TIME_MASK = 0xFFFF_FFFF


def bits_to_bytes(bits):
    """Bit t goes to byte t // 8, bit 7 - t % 8."""
    out = bytearray(len(bits) // 8)
    for t, bit in enumerate(bits):
        if bit:
            out[t // 8] |= 1 << (7 - t % 8)
    return out


class Job:
    def __init__(self, idx, rng):
        self.idx = idx
        self.status = "OK"
        self.accepted = True
        self.abort = False
        self.crc_type = CRC_24A
        self.c = 1
        self.zc = 384
        self.kp = 0
        self.l_cb = 0
        self.b_bits = 0
        self.tag = rng.randrange(1, 1 << 16)
        self.cookie = rng.getrandbits(64)
        self.out_addr = 0
        self.rpt_addr = 0
        self.ing = [0, 0, 0]
        self.blocks = []
        self.faults = []
        self.cmpl_fault = False
        self.fast = False
        self.check_tb = True
        # Deadline scheduling
        self.cell = 0
        self.ring_idx = idx
        self.dl_valid = False
        self.deadline = 0
        self.dl_abort = False
        self.time_kind = TIME_SET
        self.time_value = 0
        self.time_halt = None
        self.first_addr = 0
        self.final_addr = 0

    def late_rule(self, status, deadline_mode):
        """LATE for a constant TIME, by the signed 32-bit difference."""
        if not deadline_mode or not self.dl_valid or status == ST["DEADLINE"]:
            return LATE_NO
        if self.time_kind == TIME_TICK:
            return LATE_OBSERVE
        diff = (self.time_value - self.deadline) & TIME_MASK
        return LATE_YES if diff < 0x8000_0000 else LATE_NO


def make_blocks(job, rng, payload_bits, corrupt=False, kinds=None):
    """Blocks whose payloads carry payload_bits, with engine outcomes."""
    per_block = job.kp - job.l_cb
    cols = -(-job.kp // job.zc)
    for r in range(job.c):
        kind = kinds[r] if kinds else "good"
        blk = {
            "decoded": 1, "iterations": rng.randint(1, 12), "syn_ok": 1, "crc_ok": 1,
            "no_data": 0, "info_flags": 0, "harq": 0,
            "sat": rng.getrandbits(24), "mag": rng.getrandbits(32), "e": rng.getrandbits(24),
            "engine": rng.randrange(2),
        }
        # Ingress flag bits other than DTX, ABORTED and TRUNCATED must be ignored.
        blk["info_flags"] = rng.choice([0, 0, 1 << BF_PRIOR, 1 << BF_NOT_DEC])
        if kind == "dtx":
            blk.update(decoded=0, iterations=0, syn_ok=0, crc_ok=0)
            blk["info_flags"] |= 1 << BF_DTX
        elif kind == "no_data":
            blk.update(crc_ok=0, syn_ok=0, no_data=1)
        elif kind == "aborted":
            # Stopped by an abort in the engine, after the iterations it had done
            blk.update(decoded=0, iterations=rng.randint(0, 8), syn_ok=0, crc_ok=0)
            blk["info_flags"] |= 1 << BF_ABORTED
        elif kind == "random":
            blk["crc_ok"] = int(rng.random() < 0.8)
            blk["syn_ok"] = int(rng.random() < 0.8)
            blk["harq"] = rng.getrandbits(3) if rng.random() < 0.3 else 0
            if rng.random() < 0.2:
                blk["info_flags"] |= 1 << BF_TRUNC
        if job.crc_type == CRC_NONE:
            blk["crc_ok"] = 0
        payload = payload_bits[r * per_block:(r + 1) * per_block]
        if corrupt and r == 0:
            payload = list(payload)
            payload[rng.randrange(len(payload))] ^= 1
        # The CB CRC and the lanes past K' hold noise that must never reach memory.
        hard = list(payload) + [rng.getrandbits(1) for _ in range(cols * job.zc - per_block)]
        blk["payload"] = payload if blk["decoded"] else [0] * per_block
        blk["cols"] = []
        for c in range(cols):
            word = 0
            for lane in range(job.zc):
                word |= hard[c * job.zc + lane] << lane
            word |= rng.getrandbits(LANES) & ~((1 << job.zc) - 1)
            blk["cols"].append(word)
        job.blocks.append(blk)


def tb_bits(rng, tbs, crc):
    data = np.array([rng.getrandbits(1) for _ in range(tbs)], dtype=int)
    if crc == CRC_NONE:
        return data.tolist()
    return nrCRCEncode(data, "24A" if crc == CRC_24A else "16").flatten().tolist()


def accepted_job(idx, rng, c, zc, payload, crc=None, kinds=None, corrupt=False):
    job = Job(idx, rng)
    job.c = c
    job.zc = zc
    job.l_cb = 24 if c > 1 else 0
    job.kp = payload + job.l_cb
    job.b_bits = c * payload
    if crc is None:
        crc = CRC_16 if job.b_bits - 16 <= 3824 and c == 1 else CRC_24A
    job.crc_type = crc
    tbs = job.b_bits - (24 if crc == CRC_24A else 16 if crc == CRC_16 else 0)
    bits = tb_bits(rng, tbs, crc)
    assert len(bits) == job.b_bits
    job.ing = [int(rng.random() < 0.2) for _ in range(3)]
    make_blocks(job, rng, bits, corrupt, kinds)
    return job


def block_pass(job, blk):
    if job.crc_type == CRC_NONE:
        return bool(blk["syn_ok"]) and not blk["no_data"]
    return bool(blk["crc_ok"])


def expected(job, deadline_mode):
    """Memory bytes the job must leave as {address: byte}, its block failures,
    its LATE expectation and the flags byte that holds LATE."""
    mem = {}
    fails = 0
    iters = 0
    flags = 0
    tb_pass = False
    if job.accepted:
        bits = []
        for r, blk in enumerate(job.blocks):
            bits += blk["payload"]
            bf = blk["info_flags"] & ((1 << BF_DTX) | (1 << BF_ABORTED) | (1 << BF_TRUNC))
            bf |= (blk["harq"] & 1) << BF_PRIOR
            bf |= ((blk["harq"] >> 1) & 1) << BF_INTEG
            bf |= ((blk["harq"] >> 2) & 1) << BF_WR_ERR
            bf |= blk["no_data"] << BF_NO_DATA
            bf |= (1 - blk["decoded"]) << BF_NOT_DEC
            words = [
                blk["iterations"] | blk["syn_ok"] << 6 | blk["crc_ok"] << 7 | bf << 8 | r << 16,
                blk["sat"], blk["mag"], blk["e"],
            ]
            for w, value in enumerate(words):
                for i in range(4):
                    mem[job.rpt_addr + 16 * r + 4 * w + i] = (value >> (8 * i)) & 0xFF
            fails += not block_pass(job, blk)
            iters = max(iters, blk["iterations"])
            flags |= ((bf >> BF_DTX) & 1) << 3
            flags |= ((bf >> BF_PRIOR) & 1) << 4
            flags |= ((bf >> BF_INTEG) & 1) << 5
            flags |= ((bf >> BF_WR_ERR) & 1) << 6
            flags |= ((bf >> BF_NO_DATA) & 1) << 7
        if job.check_tb:
            for i, value in enumerate(bits_to_bytes(bits)):
                mem[job.out_addr + i] = value
        tb_pass = fails == 0
        if job.c > 1:
            _, err = nrCRCDecode(np.array(bits, dtype=int), "24A")
            tb_pass = tb_pass and int(np.asarray(err).flatten()[0]) == 0
        flags |= job.ing[0] | job.ing[1] << 1 | job.ing[2] << 2 | int(tb_pass) << 8
    flags |= int(job.abort) << 9

    undecoded = any(not blk["decoded"] for blk in job.blocks)
    if not job.accepted:
        status = ST[job.status]
    elif job.abort and not job.dl_abort:
        status = ST["ABORTED"]
    elif job.dl_abort and undecoded:
        status = ST["DEADLINE"]
    elif job.faults:
        status = ST["OUTPUT_ERR"]
    elif not tb_pass:
        status = ST["DECODE_FAIL"]
    else:
        status = ST["OK"]
    c_field = 0 if job.status in ("DESC_ERR", "BAD_CRC_TYPE", "BAD_TBS") else job.c & 0xFF
    tag = 0 if job.status == "DESC_ERR" else job.tag
    cookie = 0 if job.status == "DESC_ERR" else job.cookie
    late = job.late_rule(status, deadline_mode)
    if late == LATE_YES:
        flags |= 1 << JF_LATE
    words = [
        tag | status << 16 | c_field << 24,
        flags | (iters if job.accepted else 0) << 16,
        (fails if job.accepted else 0) | job.ring_idx << 16,
        0,
        cookie & 0xFFFFFFFF, cookie >> 32, 0, 0,
    ]
    for w, value in enumerate(words):
        for i in range(4):
            mem[job.final_addr + 4 * w + i] = (value >> (8 * i)) & 0xFF
    fail_pulses = fails if job.accepted else 0
    miss = status == ST["DEADLINE"] or late == LATE_YES
    return mem, fail_pulses, late, miss, job.final_addr + 5


def build_jobs(rng, with_big):
    jobs = []

    def add(job):
        job.idx = len(jobs)
        jobs.append(job)

    add(accepted_job(0, rng, 1, 16, 216))
    add(accepted_job(0, rng, 3, 384, 4000))
    job = Job(0, rng)
    job.status, job.accepted, job.abort, job.c = "BAD_QM", False, True, 5
    add(job)
    add(accepted_job(0, rng, 2, 208, 2000, kinds=["good", "dtx"]))
    add(accepted_job(0, rng, 2, 96, 1000, corrupt=True))
    job = accepted_job(0, rng, 2, 384, 3000)
    job.check_tb = False
    add(job)
    job = accepted_job(0, rng, 1, 64, 496)
    job.abort = True
    add(job)
    add(accepted_job(0, rng, 1, 8, 80, crc=CRC_NONE))
    job = Job(0, rng)
    job.status, job.accepted, job.c = "DESC_ERR", False, 3
    add(job)
    add(accepted_job(0, rng, 1, 128, 2008, kinds=["no_data"]))
    job = accepted_job(0, rng, 1, 32, 320)
    job.cmpl_fault = True
    add(job)
    job = Job(0, rng)
    job.status, job.accepted, job.c = "BAD_TBS", False, 2
    add(job)
    # Rejections right behind the failing completion let the walker run eight
    # jobs ahead of the completions, onto slots that still hold the last lap.
    for status in ("DESC_ERR", "BAD_QM", "BAD_CRC_TYPE", "BAD_TBS", "BAD_QM", "DESC_ERR"):
        job = Job(0, rng)
        job.status, job.accepted, job.c = status, False, rng.randint(1, 4)
        add(job)
    for _ in range(8):
        c = rng.randint(1, 4)
        zc = rng.choice([16, 64, 120, 208, 384])
        payload = 8 * rng.randint(4, (22 * zc - (24 if c > 1 else 0)) // 8)
        add(accepted_job(0, rng, c, zc, payload, kinds=["random"] * c))
    if with_big:
        job = accepted_job(0, rng, 6, 384, 8424)
        job.fast = True
        add(job)

    place(jobs, rng)
    # One hard-bit write of job 5 fails
    jobs[5].faults = [jobs[5].out_addr + 0x40]
    return jobs


def place(jobs, rng):
    """Hard-bit and report addresses, each TB with a guard gap and an odd 16-byte offset."""
    addr = 0x1_0000_0FE0
    rpt = 0x2_0000_0000
    for job in jobs:
        job.out_addr = addr
        job.rpt_addr = rpt
        addr += ((job.b_bits // 8 + 15) // 16) * 16 + 16 * rng.randint(2, 40)
        rpt += 16 * job.c + 4096


def ring_addr(job, base):
    return base + 32 * (job.ring_idx & RING_MASK[job.cell])


def build_deadline_jobs(rng):
    """Four cells in deadline mode: ring placement, DEADLINE and ABORTED
    precedence, LATE at its signed boundary and across the wrap, and a halted
    cell-2 completion rewritten at a moved base."""
    jobs = []
    ring_next = [0, 0xFFFA, 50, 9]
    base = list(CMPL_BASE)

    def add(job, cell, deadline=None, time=None, tick=False, dl_abort=False):
        job.idx = len(jobs)
        job.cell = cell
        job.ring_idx = ring_next[cell]
        ring_next[cell] = (ring_next[cell] + 1) & 0xFFFF
        if deadline is not None:
            job.dl_valid = True
            job.deadline = deadline & TIME_MASK
        if time is not None:
            job.time_kind = TIME_TICK if tick else TIME_SET
            job.time_value = time & TIME_MASK
        if dl_abort:
            job.abort = True
            job.dl_abort = True
        job.first_addr = ring_addr(job, base[cell])
        job.final_addr = job.first_addr
        jobs.append(job)
        return job

    def small(kinds=None, corrupt=False):
        return accepted_job(0, rng, len(kinds) if kinds else 1, 16, 216, kinds=kinds,
                            corrupt=corrupt)

    def rejected(status):
        job = Job(0, rng)
        job.status, job.accepted, job.c = status, False, rng.randint(1, 4)
        return job

    def deadline_near():
        return rng.randrange(0x1000_0000, 0x7000_0000)

    # Plain traffic over every cell. Ring positions wrap, and no two jobs share one.
    for cell in [1, 2, 3, 1, 3, 2, 0, 1, 3, 2, 2, 0, 2, 3]:
        c = rng.randint(1, 3)
        zc = rng.choice([16, 64, 208])
        payload = 8 * rng.randint(4, (22 * zc - (24 if c > 1 else 0)) // 8)
        add(accepted_job(0, rng, c, zc, payload, kinds=["random"] * c), cell)

    # Status precedence
    d = deadline_near()
    add(accepted_job(0, rng, 3, 64, 1200, kinds=["good", "aborted", "aborted"]), 1,
        deadline=d, time=d + 5, dl_abort=True)
    d = deadline_near()
    add(accepted_job(0, rng, 2, 16, 304, kinds=["aborted", "aborted"]), 3,
        deadline=d, time=d - 7, dl_abort=True)
    job = accepted_job(0, rng, 2, 64, 1000, kinds=["good", "aborted"])
    job.abort = True
    d = deadline_near()
    add(job, 2, deadline=d, time=d + 2)
    job = small(kinds=["aborted"])
    job.abort = True
    add(job, 0)
    d = deadline_near()
    add(accepted_job(0, rng, 2, 64, 1000), 3, deadline=d, time=d, dl_abort=True)
    d = deadline_near()
    add(accepted_job(0, rng, 2, 96, 1000, corrupt=True), 2, deadline=d, time=d - 1,
        dl_abort=True)
    d = deadline_near()
    add(rejected("BAD_QM"), 1, deadline=d, time=d + 3, dl_abort=True)
    add(rejected("DESC_ERR"), 3, time=0x1234)

    # LATE at the signed boundary and across the wrap of TIME
    d = deadline_near()
    for cell, deadline, time in [
            (1, d, d - 1), (2, d, d), (3, d, d + 1),
            (0, 0xFFFF_FFFF, 0), (2, 0, 0xFFFF_FFFF), (2, 0xFFFF_FFFF, 0xFFFF_FFFF),
            (3, 0x7FFF_FFFF, 0x8000_0000), (0, 0x8000_0000, 0x7FFF_FFFF),
            (2, 5, 5 + 0x7FFF_FFFF), (3, 5, 5 + 0x8000_0000)]:
        add(small(), cell, deadline=deadline, time=time)
    job = small()
    add(job, 2, time=0x4000_0000)
    job.deadline = 0x100
    add(rejected("BAD_TBS"), 0, deadline=d, time=d + 1)

    # TIME ticking through the completion, from a few ticks before the deadline
    for cell, deadline in [(1, deadline_near()), (2, 0xFFFF_FFFE), (3, 0xFFFF_FFFF),
                           (0, 0), (2, deadline_near()), (0, 0xFFFF_FFFD)]:
        add(small(), cell, deadline=deadline, time=deadline - rng.randint(0, 3), tick=True)

    # A failed cell-2 completion, rewritten after software moved the ring. The
    # flag decided at the first attempt stands, whatever TIME does while halted.
    d = deadline_near()
    job = add(small(), 2, deadline=d, time=d - 1)
    job.cmpl_fault = True
    job.time_halt = d + 1000
    base[2] = MOVED_BASE
    job.final_addr = ring_addr(job, base[2])
    for cell in [2, 3, 2, 1, 2]:
        add(small(kinds=["random"]), cell)
    d = deadline_near()
    add(small(), 2, deadline=d, time=d - 2, tick=True)

    place(jobs, rng)
    finals = [job.final_addr for job in jobs] + [job.first_addr for job in jobs if job.cmpl_fault]
    assert len(set(finals)) == len(finals), "two completions share a ring position"
    return jobs


def in_order_jobs(rng, with_big):
    jobs = build_jobs(rng, with_big)
    for job in jobs:
        job.ring_idx = job.idx
        job.first_addr = ring_addr(job, CMPL_BASE[0])
        job.final_addr = job.first_addr
        # The descriptor deadline is ignored in in-order mode.
        job.dl_valid = job.idx % 2 == 1
        job.time_value = 0x100
    return jobs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--big", action="store_true")
    parser.add_argument("--deadline", action="store_true", help="four cells in deadline mode")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    jobs = build_deadline_jobs(rng) if args.deadline else in_order_jobs(rng, args.big)

    with open(args.out, "w") as f:
        f.write(f"M {int(args.deadline)}\n")
        for cell, (mask, base) in enumerate(zip(RING_MASK, CMPL_BASE)):
            f.write(f"R {cell} {mask} {base:x}\n")
        fail_total = 0
        for job in jobs:
            mem, fails, late, miss, late_byte = expected(job, args.deadline)
            fail_total += fails
            halt = job.time_halt if job.time_halt is not None else job.time_value
            f.write(
                f"J {job.idx} {ST[job.status]:x} {int(job.accepted)} {int(job.abort)} {job.c} "
                f"{job.kp} {job.l_cb} {job.zc} {job.b_bits} {job.crc_type} {job.tag:x} "
                f"{job.out_addr:x} {job.rpt_addr:x} {job.cookie:x} {job.ing[0]} {job.ing[1]} "
                f"{job.ing[2]} {int(job.cmpl_fault)} {int(job.fast)} {job.cell} {job.ring_idx:x} "
                f"{int(job.dl_valid)} {job.deadline:x} {int(job.dl_abort)} {job.time_kind} "
                f"{job.time_value:x} {halt:x} {late} {int(miss)} {job.first_addr:x} "
                f"{job.final_addr:x}\n")
            for addr in job.faults:
                f.write(f"F {addr:x}\n")
            if job.cmpl_fault:
                f.write(f"F {job.first_addr:x}\n")
            if late == LATE_OBSERVE:
                # The flags byte that holds LATE is checked once TIME at the address is known.
                f.write(f"L {late_byte:x} {mem.pop(late_byte):02x}\n")
            for r, blk in enumerate(job.blocks):
                f.write(
                    f"B {r} {blk['decoded']} {blk['iterations']} {blk['syn_ok']} {blk['crc_ok']} "
                    f"{blk['no_data']} {blk['info_flags']:x} {blk['harq']} {blk['sat']:x} "
                    f"{blk['mag']:x} {blk['e']:x} {blk['engine']} {len(blk['cols'])}\n")
                for c, word in enumerate(blk["cols"]):
                    f.write(f"H {c} {word:096x}\n")
            for addr in sorted(mem):
                f.write(f"E {addr:x} {mem[addr]:02x}\n")
            if job.accepted and job.check_tb:
                # The bytes after the TB, up to the next beat and one beat more, stay unwritten.
                end = job.out_addr + job.b_bits // 8
                f.write(f"N {end:x} {16 - (end % 16) + 16}\n")
            if not job.accepted:
                f.write(f"N {job.out_addr:x} 32\n")
                f.write(f"N {job.rpt_addr:x} 64\n")
        outerr = sum(1 for job in jobs if job.faults)
        cmpl_faults = sum(1 for job in jobs if job.cmpl_fault)
        f.write(f"T {fail_total} {outerr} {cmpl_faults}\n")
    print(f"{len(jobs)} jobs written")
    return 0


if __name__ == "__main__":
    sys.exit(main())
