import argparse
import math
import multiprocessing
import os
import sys
import time

import numpy as np
from scipy.stats import binom

from . import fxp, polar, scl, uci

# (A, E_UCI) of the loss cases, with the first Eb/N0 of the pilot grid (dB,
# over A)
LOSS_CONFIGS = {
    "a12_e256": (12, 256, 0.5),
    "a64_e2048": (64, 2048, -0.5),
    "a400_e4096": (400, 4096, -0.5),
}
# Noise-only cases: two with CRC6 (parity-check bits with and without n_PC^wm)
# and two with CRC11 (the HARQ-ACK case and one with two segments)
DTX_CONFIGS = {
    "crc6_a12_e256": (12, 256),
    "crc6_a16_e100": (16, 100),
    "crc11_a20_e1024": (20, 1024),
    "crc11_a400_e4096": (400, 4096),
}
DECODERS = ("fixed", "float")
MAX_LOSS_DB = 0.3
TARGET_BLER = fxp.TARGET_BLER
PILOT_POINTS = 6
PILOT_STEP_DB = 0.5
PILOT_BLOCKS = 200
PILOT_SEED_OFFSET = 500000
SWEEP_STEP_DB = 0.2
EXTEND_ROUNDS = 3
LOSS_CHUNK = 50
DTX_CHUNK = 250
MIN_DTX_BLOCKS = 2000
DTX_TAIL = 0.0015  # each side, the three-sigma band of a normal count
NOISE_SIGMA = 1.0  # LLR units, the spread of received LLRs near BLER 0.1
MAX_JOBS = 4
KNOWN_LLR = 1000.0  # floating-point input of a shortened position


def _code(a, e_uci):
    status, code = uci.validate(a, e_uci)
    if status != uci.ST_OK:
        raise ValueError(f"A {a} E_UCI {e_uci}: status {status:#x}")
    return code


def _rng(seed, name, value):
    return np.random.default_rng([seed, sum(map(ord, name)), int(round(value * 1000)) + 100000])


def on_grid(value, step):
    return float(np.round(np.round(value / step) * step, 3))


# BLOCKS


def loss_blocks(name, ebn0_db, blocks, seed, scale=uci.LLR_SCALE, decoders=DECODERS):
    """Block errors of the bit-exact and the floating-point decoder on the same
    AWGN blocks. Eb/N0 is over the A payload bits of the job, and the memory
    bytes carry `scale` LSBs per unit of LLR. The blocks depend only on the
    seed, the case and Eb/N0, so a decoder run later sees the same blocks."""
    a, e_uci = LOSS_CONFIGS[name][:2]
    code = _code(a, e_uci)
    kinds = polar.construct(code)
    where = polar.positions(code)
    shortened = (np.bincount(where, minlength=code.n) == 0) & (code.rm == polar.RM_SHORTEN)
    snr_db = ebn0_db + 10 * math.log10(a / (code.c * code.e_r))
    rng = _rng(seed, name, ebn0_db)
    errors = {decoder: 0 for decoder in decoders}
    for _ in range(blocks):
        payload = rng.integers(0, 2, a).astype(np.uint8)
        coded = uci.encode_job(payload, code)
        memory, llr = uci.channel_bytes(coded, snr_db, rng, scale)
        wrong = {decoder: False for decoder in decoders}
        for r, sent in enumerate(uci.segment_bits(payload, code)):
            part = slice(r * code.e_r, (r + 1) * code.e_r)
            if "fixed" in decoders:
                fixed = scl.decode(polar.Recovery(memory[part] & 0xFF, code).llr, kinds, code.crc_name)
                wrong["fixed"] |= not fixed.crc_ok or not np.array_equal(fixed.bits, sent)
            if "float" in decoders:
                soft = np.bincount(where, weights=llr[part], minlength=code.n)
                soft[shortened] = KNOWN_LLR
                floating = scl.decode_float(soft, kinds, code.crc_name)
                wrong["float"] |= not floating.crc_ok or not np.array_equal(floating.bits, sent)
        for decoder, value in wrong.items():
            errors[decoder] += value
    return errors


def dtx_blocks(name, blocks, seed, scale=uci.LLR_SCALE):
    """Noise-only blocks through rate recovery and the bit-exact decoder with
    the magnitude test off (threshold 0). Returns the blocks reported as CRC
    passes and the blocks decoded."""
    code = _code(*DTX_CONFIGS[name])
    kinds = polar.construct(code)
    sigma = NOISE_SIGMA * scale
    rng = _rng(seed, name, sigma)
    passed = decoded = 0
    for _ in range(blocks):
        recovery = polar.Recovery(uci.noise_bytes(code.e_r, rng, sigma) & 0xFF, code)
        if recovery.dtx(0):
            continue
        decoded += 1
        passed += scl.decode(recovery.llr, kinds, code.crc_name).crc_ok
    return passed, decoded


def expected_false_rate(code):
    """CRC6 checks one path, CRC11 takes the first passing of eight."""
    return 2.0**-6 if code.l == 6 else 1 - (1 - 2.0**-11) ** scl.LIST_SIZE


# CHUNKS


def _run_task(task):
    kind, name, value, seed, count, decoders, scale = task
    if kind == "dtx":
        return task, {"dtx": dtx_blocks(name, count, seed, scale)}
    return task, {decoder: (errors, count) for decoder, errors in loss_blocks(
        name, value, count, seed, scale, decoders
    ).items()}


class Runner:
    """Runs chunks of blocks on a pool and appends every finished chunk to a
    log, so that a run cut short keeps its counts and can be resumed."""

    def __init__(self, jobs, scale, log_path=None, resume=False):
        self.jobs = jobs
        self.scale = scale
        self.log_path = log_path
        self.known = {}
        if log_path and resume and os.path.exists(log_path):
            self.known = read_log(log_path, scale)
        elif log_path:
            open(log_path, "w", encoding="ascii").close()
        self.reused = 0

    def run(self, tasks):
        """tasks: (kind, name, value, seed, count, decoders). Returns the
        finished chunks as {(kind, name, value, seed, count, decoder): result}."""
        done = {}
        todo = []
        for kind, name, value, seed, count, decoders in tasks:
            missing = []
            for decoder in decoders:
                key = (kind, name, value, seed, count, decoder)
                if key in self.known:
                    done[key] = self.known[key]
                    self.reused += 1
                else:
                    missing.append(decoder)
            if missing:
                todo.append((kind, name, value, seed, count, tuple(missing), self.scale))
        if self.jobs == 1:
            results = map(_run_task, todo)
        else:
            pool = multiprocessing.Pool(self.jobs)
            results = pool.imap_unordered(_run_task, todo)
        try:
            for (kind, name, value, seed, count, _, _), found in results:
                for decoder, result in found.items():
                    key = (kind, name, value, seed, count, decoder)
                    done[key] = result
                    self.known[key] = result
                    if self.log_path:
                        with open(self.log_path, "a", encoding="ascii") as log:
                            log.write(
                                f"{kind} {name} {value:.3f} {seed} {count} {decoder} {result[0]} {result[1]} "
                                f"{self.scale:g}\n"
                            )
        finally:
            if self.jobs != 1:
                pool.close()
                pool.join()
        return done


def read_log(path, scale):
    known = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 9:
                raise ValueError(f"{path}: unparsed line {line!r}")
            kind, name, value, seed, count, decoder, first, second, line_scale = fields
            if float(line_scale) != scale:
                continue
            known[(kind, name, float(value), int(seed), int(count), decoder)] = (int(first), int(second))
    return known


# LOSS


def loss_tasks(points, blocks, seed, chunk=LOSS_CHUNK):
    """points: {(name, Eb/N0): decoders}."""
    tasks = []
    for (name, ebn0_db), decoders in sorted(points.items()):
        for first in range(0, blocks, chunk):
            tasks.append(("loss", name, ebn0_db, seed + first, min(chunk, blocks - first), tuple(sorted(decoders))))
    return tasks


def add_chunks(totals, chunks):
    """Sums chunk counts into {(name, Eb/N0, decoder): (errors, blocks)}."""
    for (kind, name, value, _, _, decoder), (errors, count) in chunks.items():
        if kind != "loss":
            continue
        old = totals.get((name, value, decoder), (0, 0))
        totals[(name, value, decoder)] = (old[0] + errors, old[1] + count)
    return totals


def curve_of(totals, name, decoder):
    return sorted((s, e / n) for (c, s, d), (e, n) in totals.items() if c == name and d == decoder)


def measure(runner, wanted, blocks, seed, step):
    """Runs the wanted points and adds one point beyond the edge of every
    finished curve that misses BLER 0.1, for at most EXTEND_ROUNDS rounds.
    wanted: {(name, Eb/N0): decoders}."""
    totals = {}
    curves = {(name, decoder) for (name, _), decoders in wanted.items() for decoder in decoders}
    for round_index in range(EXTEND_ROUNDS + 1):
        for name, decoder in sorted(curves):
            curve = curve_of(totals, name, decoder)
            if not curve or fxp.crossing(curve)[1] or round_index == 0:
                continue
            edge = curve[-1][0] + step if curve[-1][1] > TARGET_BLER else curve[0][0] - step
            wanted.setdefault((name, on_grid(edge, step)), set()).add(decoder)
        points = {}
        for key, decoders in wanted.items():
            missing = {decoder for decoder in decoders if (key[0], key[1], decoder) not in totals}
            if missing:
                points[key] = missing
        if not points:
            break
        add_chunks(totals, runner.run(loss_tasks(points, blocks, seed)))
    return totals


def pilot_points(names):
    points = {}
    for name in names:
        start = LOSS_CONFIGS[name][2]
        for i in range(PILOT_POINTS):
            points[(name, on_grid(start + i * PILOT_STEP_DB, PILOT_STEP_DB))] = set(DECODERS)
    return points


def sweep_points(pilot):
    """The two points of the sweep grid around each decoder's pilot crossing."""
    points = {}
    missing = []
    for name in sorted({name for name, _, _ in pilot}):
        for decoder in DECODERS:
            value, found = fxp.crossing(curve_of(pilot, name, decoder))
            if not found:
                missing.append(f"{name} {decoder}")
                continue
            lower = on_grid(math.floor(value / SWEEP_STEP_DB) * SWEEP_STEP_DB, SWEEP_STEP_DB)
            for ebn0_db in (lower, on_grid(lower + SWEEP_STEP_DB, SWEEP_STEP_DB)):
                points.setdefault((name, ebn0_db), set()).add(decoder)
    return points, missing


def loss_sweep(runner, names, blocks, seed, pilot_blocks=PILOT_BLOCKS):
    """Pilot on a coarse grid, then full-size points around each crossing.
    Returns the sweep totals and the curves whose pilot missed BLER 0.1."""
    pilot = measure(runner, pilot_points(names), pilot_blocks, seed + PILOT_SEED_OFFSET, PILOT_STEP_DB)
    points, missing = sweep_points(pilot)
    return measure(runner, points, blocks, seed, SWEEP_STEP_DB), missing


def loss_report(totals, names, blocks, missing=()):
    """Eb/N0 at BLER 0.1 per decoder, the loss and the verdict per case. A
    verdict is None when the figure cannot be computed."""
    lines = []
    verdicts = {}
    for name in names:
        snr = {decoder: fxp.crossing(curve_of(totals, name, decoder))[0] for decoder in DECODERS}
        short = [
            f"{s:.2f} {d} {n}" for (c, s, d), (_, n) in sorted(totals.items()) if c == name and n < blocks
        ]
        if short:
            verdicts[name] = None
            lines.append(f"{name}: FAIL, points short of {blocks} blocks: " + ", ".join(short))
            continue
        if None in snr.values():
            verdicts[name] = None
            lines.append(f"{name}: FAIL, the points do not bracket BLER 0.1 for both decoders")
            continue
        loss = snr["fixed"] - snr["float"]
        verdicts[name] = loss
        result = "pass" if loss <= MAX_LOSS_DB else "FAIL"
        lines.append(
            f"{name}: Eb/N0 at BLER 0.1 fixed {snr['fixed']:.2f} dB, float {snr['float']:.2f} dB, "
            f"loss {loss:.2f} dB (target at most {MAX_LOSS_DB}) {result}"
        )
    for curve in missing:
        lines.append(f"pilot does not bracket BLER 0.1 for {curve}")
    lines.append("points (Eb/N0 dB over A, decoder, errors/blocks):")
    for (name, ebn0_db, decoder), (errors, count) in sorted(totals.items()):
        lines.append(f"  {name} {ebn0_db:6.2f} {decoder:5} {errors}/{count} BLER {errors / count:.4f}")
    return verdicts, lines


# DTX


def dtx_sweep(runner, names, blocks, seed, chunk=DTX_CHUNK):
    tasks = [
        ("dtx", name, 0.0, seed + first, min(chunk, blocks - first), ("dtx",))
        for name in names
        for first in range(0, blocks, chunk)
    ]
    totals = {}
    for (_, name, _, _, count, _), (passed, decoded) in runner.run(tasks).items():
        old = totals.get(name, (0, 0, 0))
        totals[name] = (old[0] + passed, old[1] + decoded, old[2] + count)
    return totals


def dtx_band(code, decoded):
    """False passes within the central band of a binomial count at the CRC's
    rate: a count above it passes noise too often, one below it points at a
    CRC check that rejects too much."""
    rate = expected_false_rate(code)
    return int(binom.ppf(DTX_TAIL, decoded, rate)), int(binom.isf(DTX_TAIL, decoded, rate))


def dtx_report(totals, names, min_blocks=MIN_DTX_BLOCKS):
    lines = []
    verdicts = {}
    for name in names:
        code = _code(*DTX_CONFIGS[name])
        expected = expected_false_rate(code)
        if name not in totals:
            verdicts[name] = None
            lines.append(f"{name}: FAIL, not measured")
            continue
        passed, decoded, blocks = totals[name]
        if decoded < min_blocks:
            verdicts[name] = None
            lines.append(
                f"{name}: FAIL, {passed} false passes in {decoded} decoded noise-only blocks, "
                f"fewer blocks than {min_blocks}"
            )
            continue
        low, high = dtx_band(code, decoded)
        ok = low <= passed <= high
        verdicts[name] = ok
        lines.append(
            f"{name}: {passed} false passes in {decoded} decoded noise-only blocks ({blocks} sent), "
            f"rate {passed / decoded:.4f}, CRC rate {expected:.4f}, band {low} to {high} "
            f"{'pass' if ok else 'FAIL'}"
        )
    return verdicts, lines


def main():
    parser = argparse.ArgumentParser(description="UCI fixed-point loss and DTX false-success figures")
    parser.add_argument("--out", required=True)
    parser.add_argument("--blocks", type=int, default=2000, help="blocks per sweep point")
    parser.add_argument("--pilot-blocks", type=int, default=PILOT_BLOCKS)
    parser.add_argument("--dtx-blocks", type=int, default=MIN_DTX_BLOCKS)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--jobs", type=int, default=MAX_JOBS)
    parser.add_argument("--scale", type=float, default=uci.LLR_SCALE, help="LSBs per unit of LLR")
    parser.add_argument("--configs", default=",".join(LOSS_CONFIGS))
    parser.add_argument("--dtx-configs", default=",".join(DTX_CONFIGS))
    parser.add_argument("--resume", action="store_true", help="keep the finished chunks of OUT/uci_chunks.txt")
    args = parser.parse_args()
    if not 1 <= args.jobs <= MAX_JOBS:
        parser.error(f"--jobs must be 1 to {MAX_JOBS}")
    loss_names = [name for name in args.configs.split(",") if name]
    dtx_names = [name for name in args.dtx_configs.split(",") if name]
    for name in loss_names:
        if name not in LOSS_CONFIGS:
            parser.error(f"unknown loss case {name}")
    for name in dtx_names:
        if name not in DTX_CONFIGS:
            parser.error(f"unknown DTX case {name}")
    os.makedirs(args.out, exist_ok=True)
    started = time.time()
    runner = Runner(args.jobs, args.scale, os.path.join(args.out, "uci_chunks.txt"), args.resume)
    lines = [f"{args.scale:g} LSBs per unit of LLR, seed {args.seed}"]
    if loss_names:
        lines.append(f"loss: {args.blocks} blocks per sweep point, pilot {args.pilot_blocks} blocks per point")
    if dtx_names:
        lines.append(
            f"DTX: {args.dtx_blocks} noise-only blocks per case, standard deviation {NOISE_SIGMA * args.scale:g} LSBs"
        )
    failed = False
    if loss_names:
        totals, missing = loss_sweep(runner, loss_names, args.blocks, args.seed, args.pilot_blocks)
        verdicts, text = loss_report(totals, loss_names, args.blocks, missing)
        lines += text
        failed |= any(v is None or v > MAX_LOSS_DB for v in verdicts.values())
    if dtx_names:
        totals = dtx_sweep(runner, dtx_names, args.dtx_blocks, args.seed)
        verdicts, text = dtx_report(totals, dtx_names)
        lines += text
        failed |= not all(verdicts.values())
    if not loss_names and not dtx_names:
        lines.append("FAIL, no case selected")
        failed = True
    lines.append(
        f"{'FAIL' if failed else 'pass'}; wall time {time.time() - started:.0f} s on {args.jobs} processes, "
        f"{runner.reused} chunks taken from an earlier run"
    )
    with open(os.path.join(args.out, "uci_result.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
