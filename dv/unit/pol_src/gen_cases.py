#!/usr/bin/env python3
"""Jobs of the polar source testbench.

Every block of the model's rate-recovery vectors (python3 -m wz_model.uci_vectors
--units src, doc/vectors.rst) becomes a one-segment job. Jobs of two segments, an
LLR read error in either segment or in the beat both segments share, and aborts
are added from the model's library. Expected channel LLRs, magnitude sums, DTX
decisions and bit kinds all come from the model.

Files written to --out beside the model's vectors:

jobs.txt: per job a line
    slot two_seg filler a e log_n k crc11 pc pc_wm rm t llr_addr payload_addr thresh err_addr abort nblk
  (addresses in hex, err_addr 0 for none, abort 0 none, 1 set before the job,
  2 set once its first block fills, 3 set once memory accepts the first read
  of its second segment while the first still fills, 4 set once memory accepts
  its first read), then nblk lines of expected blocks
    seg last dtx llr_err aborted mag_sum decoded
mem.txt: per job a line "addr beats", then the beats as 32 hex digits, byte 0
  at the right-hand end. Bytes past the job's LLRs are random.
exp_llr.txt: per decoded block N/16 lines, the decoder's channel words.
exp_kinds.txt: per decoded block N/32 lines, the mask words.
"""

import argparse
import os
import subprocess
import sys
import types

import numpy as np

MODEL = os.path.join(os.path.dirname(os.path.abspath(__file__)), "../../model")
sys.path.insert(0, MODEL)
from wz_model import polar, uci_vectors, vecio  # noqa: E402

BEAT = 16
ABORT_NONE, ABORT_BEFORE, ABORT_FILLING, ABORT_READING, ABORT_FIRST_READ = 0, 1, 2, 3, 4

# Segments whose reads have started when the abort bit is set, by abort mode
ABORT_STARTED = {ABORT_BEFORE: 0, ABORT_FILLING: 1, ABORT_READING: 2, ABORT_FIRST_READ: 1}


class Job:
    def __init__(self, code, segments, thresh, label):
        self.code = code  # needs n, e_r, rm, k, n_pc, n_pc_wm, log_n, t, crc11, pc
        self.segments = segments  # (memory bytes, Recovery or precomputed llr, mag_sum, dtx)
        self.thresh = thresh
        self.label = label
        self.two_seg = len(segments) == 2
        self.filler = 0
        self.a = 0
        self.err_offset = None  # byte offset of the beat that answers SLVERR
        self.abort = ABORT_NONE


def read_model_src(directory):
    """The writer's src cases as one-segment jobs."""
    jobs = []
    with open(os.path.join(directory, "src_cases.txt")) as cases, open(
        os.path.join(directory, "src_llr.txt")
    ) as llr_file, open(os.path.join(directory, "src_exp.txt")) as exp_file:
        label = ""
        for line in cases:
            if line.startswith("#"):
                label = line[1:].strip()
                continue
            fields = [int(v) for v in line.split()]
            _, log_n, k, crc11, pc, pc_wm, rm, e, t, thresh, mag_sum, dtx = fields
            code = types.SimpleNamespace(n=1 << log_n, log_n=log_n, k=k, crc11=crc11, pc=pc, n_pc=3 * pc,
                                         n_pc_wm=pc_wm, rm=rm, e_r=e, t=t)
            data = np.array([int(next(llr_file), 16) for _ in range(e)], dtype=np.int64)
            llr = []
            for _ in range(code.n):
                value = int(next(exp_file).split()[2], 16)
                llr.append(value - 256 if value > 127 else value)
            jobs.append(Job(code, [(data, np.array(llr), mag_sum, bool(dtx))], thresh, label))
    return jobs


def model_segment(code, data, thresh):
    recovery = polar.Recovery(np.asarray(data) & 0xFF, code)
    return (np.asarray(data) & 0xFF, recovery.llr, recovery.mag_sum, bool(recovery.dtx(thresh)))


def library_job(rng, a, e_uci, kinds, thresh, label):
    code = uci_vectors.code(a, e_uci)
    segments = []
    for r in range(code.c):
        data, _ = uci_vectors.block_bytes(code, r, kinds[r], rng)
        segments.append(model_segment(code, data, thresh))
    job = Job(code, segments, thresh, label)
    job.a = a
    job.filler = code.filler
    return job


def extra_jobs(rng):
    jobs = []
    for a, e, kinds in ((360, 1088, ("uniform", "saturate")), (361, 1100, ("uniform", "uniform")),
                        (400, 4096, ("saturate", "uniform")), (1013, 2200, ("uniform", "uniform")),
                        (1706, 16384, ("saturate", "saturate")), (1013, 1500, ("uniform", "zero"))):
        jobs.append(library_job(rng, a, e, kinds, int(rng.integers(0, 40)), f"{a} {e} two segments"))
    # read errors: seg 0 middle, seg 1 only, the shared beat, the last beat of one segment
    job = library_job(rng, 400, 4096, ("uniform", "uniform"), 0, "400 4096 SLVERR in segment 0")
    job.err_offset = 700
    jobs.append(job)
    job = library_job(rng, 361, 1100, ("uniform", "uniform"), 0, "361 1100 SLVERR in segment 1")
    job.err_offset = 550 + 300
    jobs.append(job)
    job = library_job(rng, 1013, 2202, ("uniform", "uniform"), 0, "1013 2202 SLVERR in the shared beat")
    job.err_offset = (job.code.e_r // BEAT) * BEAT
    jobs.append(job)
    job = library_job(rng, 64, 2048, ("uniform",), 0, "64 2048 SLVERR in the last beat")
    job.err_offset = job.code.e_r - 1
    jobs.append(job)
    # aborts
    job = library_job(rng, 400, 4096, ("uniform", "uniform"), 0, "400 4096 abort before the job")
    job.abort = ABORT_BEFORE
    jobs.append(job)
    job = library_job(rng, 20, 1024, ("saturate",), 0, "20 1024 abort before the job")
    job.abort = ABORT_BEFORE
    jobs.append(job)
    job = library_job(rng, 1013, 2200, ("uniform", "uniform"), 0, "1013 2200 abort while segment 0 fills")
    job.abort = ABORT_FILLING
    jobs.append(job)
    job = library_job(rng, 1706, 16384, ("uniform", "uniform"), 0, "1706 16384 abort while segment 0 fills")
    job.abort = ABORT_FILLING
    jobs.append(job)
    job = library_job(rng, 400, 4096, ("uniform", "uniform"), 0, "400 4096 abort once segment 1 is read")
    job.abort = ABORT_READING
    jobs.append(job)
    job = library_job(rng, 1013, 2200, ("uniform", "uniform"), 0, "1013 2200 abort once segment 0 is read")
    job.abort = ABORT_FIRST_READ
    jobs.append(job)
    job = library_job(rng, 64, 2048, ("uniform",), 0, "64 2048 abort once segment 0 is read")
    job.abort = ABORT_FIRST_READ
    jobs.append(job)
    # a magnitude sum equal to the threshold times E_r is not DTX
    code = uci_vectors.code(64, 2048)
    data = rng.choice([-1, 1], code.e_r) * 40
    job = Job(code, [model_segment(code, data, 40)], 40, "64 2048 magnitude sum at the threshold")
    job.a = 64
    jobs.append(job)
    job = Job(code, [model_segment(code, data, 41)], 41, "64 2048 magnitude sum just below the threshold")
    job.a = 64
    jobs.append(job)
    return jobs


def expected_blocks(job):
    """The abort is taken as the reader starts a segment. A segment whose reads
    had started is recovered in full, and the first one not started becomes
    the aborted marker that ends the job."""
    blocks = []
    count = len(job.segments)
    started = ABORT_STARTED.get(job.abort, count)
    e = job.code.e_r
    for r, (_, _, mag_sum, dtx) in enumerate(job.segments):
        if r >= started:
            blocks.append((r, 1, 0, 0, 1, 0, 0))
            return blocks
        if job.err_offset is not None:
            first = (r * e // BEAT) * BEAT
            last = ((r + 1) * e - 1) // BEAT * BEAT
            if first <= job.err_offset // BEAT * BEAT <= last:
                blocks.append((r, 1, 0, 1, 0, 0, 0))
                return blocks
        blocks.append((r, int(r == count - 1), int(dtx), 0, 0, mag_sum, int(not dtx)))
    return blocks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--cases", type=int, default=20, help="random src cases of the model's writer")
    args = parser.parse_args()

    subprocess.run([sys.executable, "-m", "wz_model.uci_vectors", "--out", args.out, "--seed", str(args.seed),
                    "--cases", str(args.cases), "--units", "src"], cwd=MODEL, check=True)
    rng = np.random.default_rng([args.seed, 202])
    jobs = read_model_src(args.out)
    model_count = len(jobs)
    jobs += extra_jobs(rng)
    # extra jobs among the model's, so that errors and aborts have neighbours
    order = list(range(model_count))
    for index in range(model_count, len(jobs)):
        order.insert(int(rng.integers(0, len(order) + 1)), index)
    jobs = [jobs[i] for i in order]

    decoded = 0
    with vecio.open_out(args.out, "jobs.txt") as job_file, vecio.open_out(args.out, "mem.txt") as mem_file, \
            vecio.open_out(args.out, "exp_llr.txt") as llr_file, \
            vecio.open_out(args.out, "exp_kinds.txt") as kinds_file, vecio.open_out(args.out, "labels.txt") as names:
        job_file.write(f"{len(jobs)}\n")
        for index, job in enumerate(jobs):
            c = job.code
            llr_addr = 0x100000 * (index + 1) + BEAT * int(rng.integers(0, 4096 // BEAT))
            payload_addr = 0x80000000 + 0x1000 * index
            err_addr = 0 if job.err_offset is None else llr_addr + job.err_offset // BEAT * BEAT
            blocks = expected_blocks(job)
            job_file.write(
                f"{index % 4} {int(job.two_seg)} {job.filler} {job.a} {c.e_r} {c.log_n} {c.k} {c.crc11} {c.pc} "
                f"{c.n_pc_wm} {c.rm} {c.t} {llr_addr:x} {payload_addr:x} {job.thresh} {err_addr:x} {job.abort} "
                f"{len(blocks)}\n"
            )
            for block in blocks:
                job_file.write(" ".join(map(str, block)) + "\n")
                if block[6]:
                    segment = job.segments[block[0]]
                    llr_file.writelines(uci_vectors.llr_word_lines(segment[1]))
                    kinds_file.writelines(uci_vectors.kinds_lines(polar.construct(c)))
                    decoded += 1
            data = np.concatenate([segment[0] for segment in job.segments]).astype(np.uint8)
            beats = -(-len(data) // BEAT)
            padded = rng.integers(0, 256, beats * BEAT).astype(np.uint8)
            padded[: len(data)] = data
            mem_file.write(f"{llr_addr:x} {beats}\n")
            for b in range(beats):
                mem_file.write(padded[BEAT * b: BEAT * (b + 1)][::-1].tobytes().hex() + "\n")
            names.write(f"{index}: {job.label}\n")
    print(f"pol_src: {len(jobs)} jobs, {model_count} from the model's src vectors, {decoded} blocks decoded")


if __name__ == "__main__":
    main()
