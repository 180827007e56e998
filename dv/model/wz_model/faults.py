import argparse
import collections
import copy
import multiprocessing
import os
import re
import sys

import numpy as np

from . import gen_top, harq, seg, top, uci_faults

KINDS = (
    "early_tlast",
    "overrun",
    "foreign_tag",
    "lost_stream",
    "dtx",
    "stale_harq_id",
    "stale_header_crc",
    "stale_line_crc",
    "slverr_harq_read",
    "slverr_hard_bits",
    "bad_field",
    "desc_slverr",
)
HARQ_KINDS = {"stale_harq_id", "stale_header_crc", "stale_line_crc", "slverr_harq_read"}
SILENT_KINDS = {"desc_slverr"}

# Faults that leave a job open until a later tag arrives. The model assumes the
# later job is already in the job table, which only holds for the first eight
# descriptors of a batch once the lead job has streamed, or for the last job,
# which is closed by the timeout after the stream has ended.
STREAM_OPEN_SLOTS = (3, 4, 5, 6)

BAD_FIELDS = (
    "crc_type_3",
    "crc24a_small_tbs",
    "tbs_unaligned",
    "tbs_zero",
    "zc_wrong",
    "seg_align",
    "too_many_cb",
    "qm_3",
    "layers_5",
    "g_unaligned",
    "g_zero",
    "ncb_small",
    "iter_zero",
    "iter_33",
    "et_3",
    "et_crc_without_crc",
    "offset_16",
    "harq_base_unaligned",
    "out_addr_unaligned",
    "rpt_addr_unaligned",
    "dup_tag",
)

JOBS_PER_BATCH = 20
UCI_JOBS = 4  # the last jobs of a batch are UCI jobs
UPLINK_JOBS = JOBS_PER_BATCH - UCI_JOBS
RING_LOG2 = 5
DTX_THRESH = 8
TIMEOUT = 4000
FOREIGN_TAG = 0x7F00

# Completion-time bound per job, in cycles, without the decode allowance
DRAIN_CYCLES = top.FIXED_DRAIN


# JOB SPECIFICATIONS


def draw_batch(seed, jobs=UPLINK_JOBS):
    rng = np.random.default_rng([seed, 0xFA])
    kinds = []
    for index in range(jobs):
        allowed = set(KINDS)
        stream_open = index in STREAM_OPEN_SLOTS or index == jobs - 1
        if not stream_open:
            allowed -= {"lost_stream"}
        if kinds and kinds[-1]["stream_open"]:
            allowed -= SILENT_KINDS | {"lost_stream"}
        kind = sorted(allowed)[int(rng.integers(len(allowed)))]
        spec = {"kind": kind, "variant": "", "stream_open": kind == "lost_stream"}
        if kind == "foreign_tag":
            spec["variant"] = "tail" if stream_open and rng.random() < 0.5 else "inserted"
            spec["stream_open"] = spec["variant"] == "tail"
        if kind == "bad_field":
            rules = list(BAD_FIELDS)
            if index == 0 or kinds[-1]["kind"] in ("desc_slverr", "bad_field") or kinds[-1]["stream_open"]:
                rules.remove("dup_tag")
            spec["variant"] = rules[int(rng.integers(len(rules)))]
        if kind == "dtx":
            spec["variant"] = "zero" if rng.random() < 0.5 else "tiny"
        if kind == "slverr_harq_read":
            spec["variant"] = "header" if rng.random() < 0.5 else "line"
        spec["params"] = draw_params(rng, lead=index == 0)
        spec["combine"] = kind in HARQ_KINDS or (kind not in ("bad_field",) and rng.random() < 0.2)
        kinds.append(spec)
    return kinds


def draw_params(rng, lead):
    bg2 = int(rng.integers(2))
    if lead:
        tbs = int(rng.integers(100, 180)) * 8
        rate = float(rng.uniform(0.3, 0.4))
    else:
        tbs = int(rng.integers(8, 126 if bg2 else 190)) * 8
        rate = float(rng.uniform(0.3, 0.8))
    return dict(
        tbs=tbs,
        crc_type=seg.CRC_16,
        bg2=bg2,
        qm=int(rng.choice([2, 4, 6])),
        layers=int(rng.integers(1, 3)),
        rate=rate,
        max_iter=int(rng.integers(2, 11)),
        et=int(rng.integers(3)),
        offset=int(rng.integers(4)),
        ebn0=float(rng.uniform(2.0, 6.0)),
        amplitude=24.0,
    )


# BATCH CONSTRUCTION


def build(seed, specs, faulted):
    run = gen_top.TopRun(seed, ring_log2=RING_LOG2)
    run.cfg.dtx_thresh = DTX_THRESH
    run.cfg.timeout = TIMEOUT
    for index, spec in enumerate(specs):
        # Every job draws from its own generator, so a fault never shifts the
        # data of the jobs after it.
        run.rng = np.random.default_rng([seed, index])
        detail = np.random.default_rng([seed, index, 1])
        add_job(run, index, spec, spec["kind"] if faulted else None, detail)
    return run


def add_job(run, index, spec, kind, detail):
    params = dict(spec["params"])
    if kind == "bad_field":
        add_bad_job(run, index, params, spec["variant"])
        return
    if spec["combine"]:
        bits = run.rng.integers(0, 2, params["tbs"]).astype(np.uint8)
        desc, _, _ = run.add_job(**params, rv=2, combine=1, tb_bits=bits, process=index)
        run.preload_prior(desc, bits)
    else:
        desc, _, _ = run.add_job(**params, process=index)
    if kind is None:
        return

    stream = run.streams[index]
    image = harq.image_base(desc.harq_base, 0)
    head = harq.unpack_header(run.preload.read(image, harq.HEADER_BYTES))
    _, sg, _ = seg.validate(desc, run.cfg.lanes)

    # STREAM FAULTS
    if kind == "early_tlast":
        del stream[int(detail.integers(1, len(stream))) :]
        stream[-1].tlast = 1
    elif kind == "overrun":
        stream[-1].tlast = 0
        extra = run.beats(desc.tag, detail.integers(-128, 128, 16 * int(detail.integers(1, 4))))
        if detail.random() < 0.3:
            extra[-1].tlast = 0
        stream.extend(extra)
    elif kind == "foreign_tag":
        foreign = run.beats(FOREIGN_TAG + index, detail.integers(-128, 128, 16 * int(detail.integers(1, 4))))
        position = int(detail.integers(1, len(stream)))
        if spec["variant"] == "tail":
            del stream[position:]
            stream.extend(foreign)
        else:
            stream[position:position] = foreign
    elif kind == "lost_stream":
        run.streams[index] = []
    elif kind == "dtx":
        if spec["variant"] == "zero":
            llrs = np.zeros(desc.g, dtype=np.int64)
        else:
            llrs = detail.integers(-2, 3, desc.g)
        run.streams[index] = run.beats(desc.tag, llrs)

    # HARQ FAULTS
    elif kind == "stale_harq_id":
        raw = harq.pack_header(desc.harq_id ^ 0x100, desc.bg2, 1, sg.zc, sg.ncb, sg.kp, 0, head["bitmap"])
        run.preload.write(image, raw, record=False)
    elif kind == "stale_header_crc":
        flip_bit(run.preload, image + int(detail.integers(4, 28)), detail)
    elif kind == "stale_line_crc":
        line = image + harq.line_offset(pick_column(head["bitmap"], detail))
        data_bytes = harq.data_beats(sg.zc) * harq.BEAT_BYTES
        offset = int(detail.integers(sg.zc)) if detail.random() < 0.7 else data_bytes + int(detail.integers(8))
        flip_bit(run.preload, line + offset, detail)
    elif kind == "slverr_harq_read":
        if spec["variant"] == "header":
            addr = image + int(detail.integers(harq.HEADER_BYTES))
        else:
            line = image + harq.line_offset(pick_column(head["bitmap"], detail))
            addr = line + int(detail.integers(harq.line_bytes(sg.zc)))
        run.faults.append(("slverr_harq", addr))

    # SYSTEM PORT FAULTS
    elif kind == "slverr_hard_bits":
        run.faults.append(("slverr_sys", desc.out_addr + int(detail.integers(sg.b // 8))))
    elif kind == "desc_slverr":
        run.streams[index] = []
        run.faults.append(("slverr_sys", run.cfg.desc_base + 64 * index + 16 * int(detail.integers(4))))


def add_bad_job(run, index, params, rule):
    if rule == "dup_tag":
        twin = copy.copy(run.descriptors[index - 1])
        twin.cookie ^= 0xFFFF
        run.descriptors.append(twin)
        run.streams.append([])
        return
    changes = {
        "crc_type_3": {"override": {"crc_type": 3}},
        "crc24a_small_tbs": {"override": {"crc_type": seg.CRC_24A}},
        "tbs_unaligned": {"override": {"tbs": params["tbs"] + 4}},
        "tbs_zero": {"override": {"tbs": 0}},
        "zc_wrong": {"override": {"zc": 384}},
        "seg_align": {"tbs": 10000, "crc_type": seg.CRC_24A, "bg2": 0},
        "too_many_cb": {"tbs": 600376, "crc_type": seg.CRC_24A, "bg2": 1, "g": 600000},
        "qm_3": {"override": {"qm": 3}},
        "layers_5": {"override": {"layers": 5}},
        "g_unaligned": {"qm": 2, "layers": 1, "g": 2 * int(params["tbs"] / params["rate"] / 2) + 1},
        "g_zero": {"override": {"g": 0}},
        "ncb_small": {"lbrm": 1, "nref": 100},
        "iter_zero": {"override": {"max_iter": 0}},
        "iter_33": {"override": {"max_iter": 33}},
        "et_3": {"override": {"et_mode": 3}},
        "et_crc_without_crc": {"crc_type": seg.CRC_NONE, "et": seg.ET_CRC},
        "offset_16": {"override": {"offset": 16 + int(run.rng.integers(16))}},
        "harq_base_unaligned": {"override": {"harq_base": gen_top.HARQ_BASE + 0x800}},
        "out_addr_unaligned": {"override": {"out_addr": gen_top.OUT_BASE + gen_top.OUT_STRIDE * index + 8}},
        "rpt_addr_unaligned": {"override": {"rpt_addr": gen_top.RPT_BASE + gen_top.RPT_STRIDE * index + 4}},
    }[rule]
    params.update(changes)
    run.add_job(**params, process=index, expect_ok=False)


def flip_bit(memory, addr, detail):
    memory.data[addr] = memory.data.get(addr, 0) ^ (1 << int(detail.integers(8)))


def pick_column(bitmap, detail):
    columns = [j for j in range(66) if (bitmap >> j) & 1]
    return columns[int(detail.integers(len(columns)))]


# NEIGHBOUR PROPERTY


def job_ranges(cfg, desc, result, index):
    ranges = [(cfg.cmpl_base + 32 * index, 32)]
    if result.status == seg.ST_OK or result.status in (seg.ST_DECODE_FAIL, seg.ST_OUTPUT_ERR):
        ranges.append((desc.out_addr, len(result.hard_bytes)))
        ranges.append((desc.rpt_addr, 16 * len(result.reports)))
        ranges.extend(result.harq_writes)
    return ranges


def neighbour_differences(clean, faulted, specs):
    """Jobs without a fault whose model output differs from the clean batch."""
    clean_mem, clean_results, _, _ = clean.evaluate()
    fault_mem, fault_results, _, _ = faulted.evaluate()
    differences = []
    for index, spec in enumerate(specs):
        if spec["kind"] is not None:
            continue
        desc = clean.descriptors[index]
        a, b = clean_results[index], fault_results[index]
        same = (a.status, a.flags, a.c_field, a.hard_bytes, a.harq_writes) == (
            b.status,
            b.flags,
            b.c_field,
            b.hard_bytes,
            b.harq_writes,
        )
        same &= [r["bytes"] for r in a.reports] == [r["bytes"] for r in b.reports]
        for addr, length in job_ranges(clean.cfg, desc, a, index):
            same &= clean_mem.read(addr, length) == fault_mem.read(addr, length)
        if not same:
            differences.append(index)
    return differences


# GENERATION


def generate_batch(arguments):
    seed, out = arguments
    specs = draw_batch(seed)
    faulted = build(seed, specs, True)
    clean = build(seed, specs, False)
    # Every job of the campaign batch carries a fault, so the neighbour check runs
    # the batch twice more with faults on the even or on the odd jobs only.
    differences = []
    for parity in (0, 1):
        half = [spec if index % 2 == parity else dict(spec, kind=None) for index, spec in enumerate(specs)]
        for neighbour in neighbour_differences(clean, build(seed, half, True), half):
            differences.append((parity, neighbour))

    faulted.labels = [(spec["kind"], spec["variant"] or "-") for spec in specs]
    uci_specs = uci_faults.draw(seed, UCI_JOBS)
    uci_faults.write(uci_faults.attach(faulted, seed, uci_specs, True), uci_specs, len(specs), out)
    with open(os.path.join(out, "neighbours.txt"), "w", encoding="ascii") as handle:
        handle.write("# faulted_parity job_with_different_output\n")
        handle.write("".join(f"{a} {b}\n" for a, b in differences))
    return seed, len(differences)


def generate(args):
    os.makedirs(args.out, exist_ok=True)
    work = [(args.seed + batch, os.path.join(args.out, f"b{batch:03d}")) for batch in range(args.batches)]
    with multiprocessing.Pool(args.jobs) as pool:
        for seed, count in pool.imap_unordered(generate_batch, work):
            if count:
                print(f"batch seed {seed}: {count} neighbour differences")
    with open(os.path.join(args.out, "batches.txt"), "w", encoding="ascii") as handle:
        handle.write("".join(f"{os.path.basename(path)} {seed}\n" for seed, path in work))


# CHECK


def read_timing(path):
    beats, completions = {}, {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            kind, index, cycle = line.split()[:3]
            if kind == "beat":
                beats[int(index)] = int(cycle)
            elif kind == "cmpl" and int(index) not in completions:
                completions[int(index)] = int(cycle)
    return beats, completions


def read_jobs(path):
    jobs = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            if line.startswith("#"):
                continue
            index, kind, variant, status, close, allowance = line.split()
            jobs.append(
                dict(
                    index=int(index), kind=kind, variant=variant, status=status, close=close, allowance=int(allowance)
                )
            )
    return jobs


def job_regions(directory):
    """Address ranges of each job, from the descriptors of the batch."""
    regions = []
    with open(os.path.join(directory, "config.txt"), encoding="ascii") as handle:
        config = dict(line.split()[:2] for line in handle if not line.startswith("#"))
    cmpl_base = int(config["cmpl_base"], 16)
    for index in range(int(config["jobs"])):
        regions.append(
            [
                (cmpl_base + 32 * index, 32),
                (gen_top.OUT_BASE + gen_top.OUT_STRIDE * index, gen_top.OUT_STRIDE),
                (gen_top.RPT_BASE + gen_top.RPT_STRIDE * index, gen_top.RPT_STRIDE),
                (gen_top.HARQ_BASE + gen_top.HARQ_PROCESS_STRIDE * index, gen_top.HARQ_PROCESS_STRIDE),
            ]
        )
    return regions


def check_batch(directory):
    """Per job (index, kind, variant, passed, reason, latency, bound)."""
    jobs = read_jobs(os.path.join(directory, "jobs.txt"))
    log_path = os.path.join(directory, "run.log")
    timing_path = os.path.join(directory, "timing.txt")
    batch_reason = None
    blamed = collections.defaultdict(list)
    log = open(log_path, encoding="ascii", errors="replace").read() if os.path.exists(log_path) else ""
    uci_blamed, uci_other, uci_general = uci_faults.blamed_jobs(log)
    if not log:
        batch_reason = "no simulation log"
    elif not re.search(r"^PASS ", log, re.M):
        regions = job_regions(directory)
        shown = 0
        for found in re.finditer(r"^MISMATCH 0x([0-9a-f]+) (.*)$", log, re.M):
            shown += 1
            addr = int(found.group(1), 16)
            owners = [i for i, ranges in enumerate(regions) if any(a <= addr < a + n for a, n in ranges)]
            for owner in owners:
                blamed[owner].append(f"byte 0x{addr:x} {found.group(2)[:60]}")
            if not owners:
                batch_reason = f"unattributed mismatch at 0x{addr:x}"
        errors = re.findall(r"^(?:ERROR|%Error).*$", log, re.M)
        errors = [line for line in errors if not line.startswith("ERROR uci") and line[:100] not in uci_general]
        # The testbench's own end of a failing run
        if re.search(r"^FAIL .*\n.*%Fatal: wz_tb\.sv:\d+: Assertion failed in wz_tb\.finish_run: test failed$", log, re.M):
            errors = [line for line in errors if not re.match(r"%Error: .*wz_tb\.sv:\d+: Verilog \$stop$", line)]
        errors += uci_other
        for error in errors:
            counted = re.match(r"ERROR checker: (\d+) of \d+ expected bytes", error)
            if counted and int(counted.group(1)) <= shown:
                continue
            batch_reason = batch_reason or error[:100]
        if not errors and not blamed and not uci_blamed:
            batch_reason = "simulation ended without PASS or FAIL"
    beats, completions = read_timing(timing_path) if os.path.exists(timing_path) else ({}, {})
    last_beat = max(beats.values()) if beats else 0

    outcomes = []
    previous_completion = 0
    previous_reference = 0
    for job in jobs:
        index = job["index"]
        reason = batch_reason or "; ".join(blamed.get(index, [])[:2])
        if job["close"] == "timeout":
            reference = last_beat + TIMEOUT
        elif int(job["close"]) in beats:
            reference = beats[int(job["close"])]
        else:
            reference = previous_reference
        previous_reference = reference
        bound = job["allowance"] + DRAIN_CYCLES
        latency = None
        if index in completions:
            latency = completions[index] - max(reference, previous_completion)
            previous_completion = completions[index]
            if latency > bound and not reason:
                reason = f"completion {latency} cycles after its input, bound {bound}"
        elif not reason:
            reason = "no completion write logged"
        outcomes.append((index, job["kind"], job["variant"], not reason, reason, latency, bound))
    outcomes.extend(uci_faults.check(directory, batch_reason, uci_blamed))
    return outcomes


def check(args):
    batches = []
    with open(os.path.join(args.out, "batches.txt"), encoding="ascii") as handle:
        batches = [line.split() for line in handle if line.strip()]
    per_kind = collections.defaultdict(lambda: [0, 0])
    misses = []
    neighbour_lines = []
    worst = {}
    passed = failed = 0
    for name, seed in batches:
        directory = os.path.join(args.out, name)
        try:
            outcomes = check_batch(directory)
        except (OSError, ValueError) as error:
            reason = f"cannot check: {error}"
            outcomes = [(index, "unknown", "-", False, reason, None, 0) for index in range(JOBS_PER_BATCH)]
        for index, kind, variant, ok, reason, latency, bound in outcomes:
            per_kind[kind][0 if ok else 1] += 1
            if latency is not None:
                worst[kind] = max(worst.get(kind, -TIMEOUT), latency - bound + DRAIN_CYCLES)
            if ok:
                passed += 1
            else:
                failed += 1
                misses.append(f"{name} seed {seed} job {index} {kind} {variant}: {reason}")
        path = os.path.join(directory, "neighbours.txt")
        if not os.path.exists(path):
            neighbour_lines.append(f"{name}: neighbour check missing")
            continue
        with open(path, encoding="ascii") as handle:
            for line in handle:
                if not line.startswith("#"):
                    job = line.split()[1]
                    neighbour_lines.append(f"{name} seed {seed}: job {job} differs from the clean batch")

    total = passed + failed
    percent = 100.0 * passed / total if total else 0.0
    lines = [f"jobs {total}, passed {passed}, failed {failed}, {percent:.2f} %", ""]
    lines.append(f"{'kind':18} {'passed':>7} {'failed':>7} {'latency':>9}")
    for kind in sorted(per_kind):
        good, bad = per_kind[kind]
        lines.append(f"{kind:18} {good:7} {bad:7} {worst.get(kind, '-'):>9}")
    lines.append("")
    lines.append("latency: largest completion time minus the decode allowance, in cycles (limit %d)" % DRAIN_CYCLES)
    lines.append(f"neighbour differences in the model: {len(neighbour_lines)}")
    lines.extend(neighbour_lines)
    lines.append("")
    lines.append(f"misses: {len(misses)}")
    lines.extend(misses)
    with open(os.path.join(args.out, "summary.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines[: 3 + len(per_kind) + 3]))
    for miss in misses[:20]:
        print(miss)
    print(f"{passed} passed, {failed} failed")
    target = total >= args.expect and passed >= 0.99 * total and not neighbour_lines
    return 0 if target else 1


def check_bound(args):
    """Completion times of one test run against the bound, for the top suite."""
    outcomes = check_batch(args.out)
    for index, _, _, ok, reason, latency, bound in outcomes:
        print(f"job {index}: {latency} of {bound} cycles{'' if ok else ', ' + reason}")
    missed = sum(1 for outcome in outcomes if not outcome[3])
    print(f"completion bound: {len(outcomes) - missed} passed, {missed} failed")
    return 1 if missed or not outcomes else 0


def main():
    parser = argparse.ArgumentParser(description="Fault-handling campaign")
    parser.add_argument("action", choices=("generate", "check", "bound"))
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1000)
    parser.add_argument("--batches", type=int, default=100)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--expect", type=int, default=0, help="jobs the check must find")
    args = parser.parse_args()
    if args.action == "generate":
        generate(args)
        return 0
    if args.action == "bound":
        return check_bound(args)
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
