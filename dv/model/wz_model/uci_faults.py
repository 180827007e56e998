import os
import re

import numpy as np

from . import gen_uci, uci, uci_job

KINDS = ("uci_llr_slverr", "uci_payload_slverr", "uci_cmpl_slverr", "uci_dtx", "uci_abort", "uci_desc_slverr")

# Completion-time bound of a UCI job, in cycles. The interface specification gives none,
# so the campaign charges each segment its LLRs at one per cycle, three cycles per
# decoder input and four per information or parity-check bit, and a drain of its own.
UCI_DRAIN_CYCLES = 1000

JOBS_FILE = "uci_fault_jobs.txt"

# Abort points, in LLR beats of the job requested before UCI_ABORT is written. The reader
# runs at most 32 beats ahead of rate recovery, so with 48 beats the job's first segment is
# already filling. With 1 the abort follows the job's first LLR read.
ABORT_BEATS = {"first_read": 1, "filling": 48}
FILLING_MIN_E_R = 1600


# JOB SPECIFICATIONS


def draw(seed, jobs):
    rng = np.random.default_rng([seed, 0xFC])
    specs = []
    for _ in range(jobs):
        kind = KINDS[int(rng.integers(len(KINDS)))]
        two = kind in ("uci_abort", "uci_llr_slverr") and rng.random() < 0.6 or kind == "uci_dtx" and rng.random() < 0.5
        variant = "-"
        if kind == "uci_abort":
            variant = "filling" if rng.random() < 0.5 else "first_read"
        while True:
            a, e_uci = draw_size(rng, two)
            if variant != "filling" or e_uci // uci.segments(a, e_uci) >= FILLING_MIN_E_R:
                break
        if kind == "uci_dtx":
            variant = "segment1" if uci.segments(a, e_uci) == 2 else "zero"
        specs.append({"kind": kind, "variant": variant, "a": a, "e_uci": e_uci})
    return specs


def draw_size(rng, two_segments):
    while True:
        if two_segments:
            a = int(rng.integers(360, 801))
            e_uci = int(rng.integers(max(1088, 2 * a + 100), 4097))
        elif rng.random() < 0.4:
            a = int(rng.integers(12, 20))
            e_uci = int(rng.integers(40, 1501))
        else:
            a = int(rng.integers(20, 301))
            e_uci = int(rng.integers(a + 60, 3001))
            if uci.segments(a, e_uci) == 2:
                continue
        if uci.validate(a, e_uci)[0] == uci.ST_OK:
            return a, e_uci


# BATCH CONSTRUCTION


def attach(top, seed, specs, faulted):
    """UCI jobs of a batch beside its uplink run. Each job draws its data from its own generator."""
    run = gen_uci.UciRun(seed)
    run.top = top
    for index, spec in enumerate(specs):
        run.rng = np.random.default_rng([seed, 0xC1, index])
        detail = np.random.default_rng([seed, 0xC1, index, 1])
        kind = spec["kind"] if faulted else None
        _, code = run.add_job(spec["a"], spec["e_uci"], label=f"{spec['kind']} {spec['variant']}")
        if kind == "uci_dtx":
            memory = bytearray(run.memories[index])
            first = code.e_r if spec["variant"] == "segment1" else 0
            memory[first : code.c * code.e_r] = bytes(code.c * code.e_r - first)
            run.memories[index] = bytes(memory)
        elif kind == "uci_llr_slverr":
            run.fail_llr_beat(index, int(detail.integers(-(-code.c * code.e_r // uci_job.BEAT_BYTES))))
        elif kind == "uci_payload_slverr":
            run.fail_payload_beat(index, int(detail.integers(-(-(-(-spec["a"] // 8)) // uci_job.BEAT_BYTES))))
        elif kind == "uci_cmpl_slverr":
            run.fail_completion(index)
        elif kind == "uci_abort":
            # Segment 0's reads have started when UCI_ABORT is written, so it is taken at segment 1.
            run.event(index).abort_before = 1
        elif kind == "uci_desc_slverr":
            run.fail_descriptor(index)
    return run


class BoundTop:
    """Writes the uplink run with its completion-time file ahead of the UCI files."""

    def __init__(self, top):
        self.top = top

    def write(self, out):
        for name in ("aborts.txt", "jobs.txt"):
            if os.path.exists(os.path.join(out, name)):
                os.remove(os.path.join(out, name))
        return self.top.write(out, bound=True)


def allowance(res):
    code = res.code
    if code is None:
        return 0
    return code.c * (code.e_r + 3 * code.n + 4 * (code.k + code.n_pc))


def write(run, specs, first_index, out):
    run.downlink = BoundTop(run.top)
    results = run.write(out)
    aborts = [(index, ABORT_BEATS[spec["variant"]]) for index, spec in enumerate(specs) if spec["kind"] == "uci_abort"]
    with open(os.path.join(out, "config.txt"), "a", encoding="ascii") as handle:
        handle.write("".join(f"uci_abort_beats {index} {beats}\n" for index, beats in aborts))
    lines = ["# batch_index uci_index kind variant status allowance_cycles"]
    for index, (spec, res) in enumerate(zip(specs, results)):
        lines.append(f"{first_index + index} {index} {spec['kind']} {spec['variant']} {res.status:02x} {allowance(res)}")
    with open(os.path.join(out, JOBS_FILE), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    return results


# CHECK


def blamed_jobs(log):
    """UCI job index of each attributable UCI error or mismatch line, and the other UCI lines.
    A UCI register or ring error that names no job (a counter, a cause, a restart count)
    is charged to every UCI job of the batch when no UCI job has a line of its own, and to
    none otherwise, since it then follows from the job that has."""
    blamed, other, general = {}, [], []
    for line in re.findall(r"^(?:MISMATCH uci|ERROR uci).*$", log, re.M):
        found = re.search(r"(?:uci job|job|completion entry|descriptor|completion) (\d+)", line)
        if found:
            blamed.setdefault(int(found.group(1)), []).append(line[:100])
        else:
            other.append(line[:100])
    for line in re.findall(r"^ERROR (?!uci).*UCI.*$", log, re.M):
        general.append(line[:100])
    if general and not blamed:
        blamed["all"] = general
    return blamed, other, general


def read_timing(path):
    timing = {}
    if os.path.exists(path):
        with open(path, encoding="ascii") as handle:
            for line in handle:
                fields = line.split()
                if fields and fields[0] == "uci":
                    timing[int(fields[1])] = tuple(int(value) for value in fields[2:5])
    return timing


def check(directory, batch_reason, blamed):
    """Per UCI job (index, kind, variant, passed, reason, latency, bound)."""
    path = os.path.join(directory, JOBS_FILE)
    if not os.path.exists(path):
        return []
    jobs = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            if not line.startswith("#"):
                index, uci_index, kind, variant, status, cycles = line.split()
                jobs.append((int(index), int(uci_index), kind, variant, int(cycles)))
    timing = read_timing(os.path.join(directory, "timing.txt"))
    outcomes = []
    previous = 0
    for index, uci_index, kind, variant, cycles in jobs:
        reason = batch_reason or "; ".join((blamed.get(uci_index, []) + blamed.get("all", []))[:2])
        bound = cycles + UCI_DRAIN_CYCLES
        latency = None
        desc_read, first_write, okay_write = timing.get(uci_index, (-1, -1, -1))
        if desc_read >= 0 and first_write >= 0:
            latency = first_write - max(desc_read, previous)
            if latency > bound and not reason:
                reason = f"completion {latency} cycles after its descriptor read, bound {bound}"
        elif not reason:
            reason = "no UCI descriptor read or completion write logged"
        previous = max(previous, okay_write)
        outcomes.append((index, kind, variant, not reason, reason, latency, bound))
    return outcomes
