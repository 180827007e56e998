import argparse
import math
import multiprocessing
import os
import sys
import time

import numpy as np

from . import fxp, polar, scl, uci

# (A, E_UCI) of the loss cases, with the first Eb/N0 (dB, over A) and the step
# of the sweep grid
LOSS_CONFIGS = {
    "a12_e256": (12, 256, 0.5, 0.5),
    "a64_e2048": (64, 2048, 0.0, 0.25),
    "a400_e4096": (400, 4096, -0.5, 0.5),
}
# Noise-only cases: two with CRC6 (parity-check bits with and without n_PC^wm)
# and two with CRC11 (the HARQ-ACK case and one with two segments)
DTX_CONFIGS = {
    "crc6_a12_e256": (12, 256),
    "crc6_a16_e100": (16, 100),
    "crc11_a20_e1024": (20, 1024),
    "crc11_a400_e4096": (400, 4096),
}
MAX_LOSS_DB = 0.3
SWEEP_POINTS = 6
NOISE_SIGMA = 8.0  # LSBs, the spread of received LLRs near BLER 0.1 at 8 LSBs per unit
MAX_JOBS = 4
KNOWN_LLR = 1000.0  # floating-point input of a shortened position


def _code(a, e_uci):
    status, code = uci.validate(a, e_uci)
    if status != uci.ST_OK:
        raise ValueError(f"A {a} E_UCI {e_uci}: status {status:#x}")
    return code


def _rng(seed, name, value):
    return np.random.default_rng([seed, sum(map(ord, name)), int(round(value * 1000)) + 100000])


def loss_blocks(name, ebn0_db, blocks, seed, scale=uci.LLR_SCALE):
    """Block errors of the bit-exact and the floating-point decoder on the same
    AWGN blocks. Eb/N0 is over the A payload bits of the job, and the memory
    bytes carry `scale` LSBs per unit of LLR."""
    a, e_uci = LOSS_CONFIGS[name][:2]
    code = _code(a, e_uci)
    kinds = polar.construct(code)
    where = polar.positions(code)
    shortened = (np.bincount(where, minlength=code.n) == 0) & (code.rm == polar.RM_SHORTEN)
    snr_db = ebn0_db + 10 * math.log10(a / (code.c * code.e_r))
    rng = _rng(seed, name, ebn0_db)
    errors = {"fixed": 0, "float": 0}
    for _ in range(blocks):
        payload = rng.integers(0, 2, a).astype(np.uint8)
        coded = uci.encode_job(payload, code)
        memory, llr = uci.channel_bytes(coded, snr_db, rng, scale)
        wrong = {"fixed": False, "float": False}
        for r, sent in enumerate(uci.segment_bits(payload, code)):
            part = slice(r * code.e_r, (r + 1) * code.e_r)
            fixed = scl.decode(polar.Recovery(memory[part] & 0xFF, code).llr, kinds, code.crc_name)
            soft = np.bincount(where, weights=llr[part], minlength=code.n)
            soft[shortened] = KNOWN_LLR
            floating = scl.decode_float(soft, kinds, code.crc_name)
            wrong["fixed"] |= not fixed.crc_ok or not np.array_equal(fixed.bits, sent)
            wrong["float"] |= not floating.crc_ok or not np.array_equal(floating.bits, sent)
        for decoder, value in wrong.items():
            errors[decoder] += value
    return errors


def dtx_blocks(name, blocks, seed, sigma=NOISE_SIGMA):
    """Noise-only blocks through rate recovery and the bit-exact decoder with
    the magnitude test off (threshold 0). Returns the blocks reported as CRC
    passes and the blocks decoded."""
    code = _code(*DTX_CONFIGS[name])
    kinds = polar.construct(code)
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


def _loss_task(task):
    name, ebn0_db, seed, count, scale = task
    return name, ebn0_db, count, loss_blocks(name, ebn0_db, count, seed, scale)


def _dtx_task(task):
    name, seed, count = task
    return name, count, dtx_blocks(name, count, seed)


def _map(function, tasks, jobs):
    if jobs == 1:
        return [function(task) for task in tasks]
    with multiprocessing.Pool(jobs) as pool:
        return list(pool.imap_unordered(function, tasks))


def loss_sweep(names, blocks, seed, jobs=1, chunk=50, points=SWEEP_POINTS, scale=uci.LLR_SCALE):
    """{(name, Eb/N0): {decoder: (errors, blocks)}} on a fixed grid per case."""
    tasks = []
    for name in names:
        start, step = LOSS_CONFIGS[name][2:]
        for i in range(points):
            ebn0_db = round(start + i * step, 3)
            for first in range(0, blocks, chunk):
                tasks.append((name, ebn0_db, seed + first, min(chunk, blocks - first), scale))
    totals = {}
    for name, ebn0_db, count, errors in _map(_loss_task, tasks, jobs):
        point = totals.setdefault((name, ebn0_db), {"fixed": (0, 0), "float": (0, 0)})
        for decoder, value in errors.items():
            old = point[decoder]
            point[decoder] = (old[0] + value, old[1] + count)
    return totals


def loss_report(totals):
    """Eb/N0 at BLER 0.1 per decoder, the loss and the verdict per case."""
    lines = []
    verdicts = {}
    for name in sorted({name for name, _ in totals}):
        snr = {}
        for decoder in ("fixed", "float"):
            curve = [(s, e / n) for (c, s), point in totals.items() if c == name for e, n in [point[decoder]]]
            snr[decoder], _ = fxp.crossing(curve)
        if None in snr.values():
            verdicts[name] = None
            lines.append(f"{name}: the grid does not bracket BLER 0.1 for both decoders")
            continue
        loss = snr["fixed"] - snr["float"]
        verdicts[name] = loss
        result = "pass" if loss <= MAX_LOSS_DB else "FAIL"
        lines.append(
            f"{name}: Eb/N0 at BLER 0.1 fixed {snr['fixed']:.2f} dB, float {snr['float']:.2f} dB, "
            f"loss {loss:.2f} dB (target {MAX_LOSS_DB}) {result}"
        )
    lines.append("points (Eb/N0 dB, fixed errors/blocks, float errors/blocks):")
    for (name, ebn0_db), point in sorted(totals.items()):
        (fe, fn), (ge, gn) = point["fixed"], point["float"]
        lines.append(f"  {name} {ebn0_db:6.2f} fixed {fe}/{fn} float {ge}/{gn}")
    return verdicts, lines


def dtx_sweep(names, blocks, seed, jobs=1, chunk=250):
    tasks = [(name, seed + first, min(chunk, blocks - first)) for name in names for first in range(0, blocks, chunk)]
    totals = {}
    for name, count, (passed, decoded) in _map(_dtx_task, tasks, jobs):
        old = totals.get(name, (0, 0, 0))
        totals[name] = (old[0] + passed, old[1] + decoded, old[2] + count)
    return totals


def dtx_report(totals):
    lines = []
    for name, (passed, decoded, blocks) in sorted(totals.items()):
        code = _code(*DTX_CONFIGS[name])
        rate = passed / decoded if decoded else float("nan")
        expected = expected_false_rate(code)
        sigma = math.sqrt(expected * (1 - expected) / decoded) if decoded else float("nan")
        lines.append(
            f"{name}: {passed} false passes in {decoded} decoded noise-only blocks ({blocks} sent), "
            f"rate {rate:.4f}, CRC rate {expected:.4f} (one standard deviation {sigma:.4f})"
        )
    return lines


def main():
    parser = argparse.ArgumentParser(description="UCI fixed-point loss and DTX false-success figures")
    parser.add_argument("--out", required=True)
    parser.add_argument("--blocks", type=int, default=2000, help="blocks per SNR point")
    parser.add_argument("--dtx-blocks", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--scale", type=float, default=uci.LLR_SCALE, help="LSBs per unit of LLR")
    parser.add_argument("--points", type=int, default=SWEEP_POINTS)
    parser.add_argument("--configs", default=",".join(LOSS_CONFIGS))
    parser.add_argument("--dtx-configs", default=",".join(DTX_CONFIGS))
    args = parser.parse_args()
    if not 1 <= args.jobs <= MAX_JOBS:
        parser.error(f"--jobs must be 1 to {MAX_JOBS}")
    os.makedirs(args.out, exist_ok=True)
    started = time.time()
    loss_names = [name for name in args.configs.split(",") if name]
    dtx_names = [name for name in args.dtx_configs.split(",") if name]
    lines = [
        f"loss: {args.blocks} blocks per point, {args.scale:g} LSBs per unit of LLR; "
        f"DTX: {args.dtx_blocks} noise-only blocks per case, standard deviation {NOISE_SIGMA:g} LSBs"
    ]
    failed = False
    if loss_names and args.blocks:
        totals = loss_sweep(loss_names, args.blocks, args.seed, args.jobs, points=args.points, scale=args.scale)
        verdicts, text = loss_report(totals)
        lines += text
        failed |= any(v is None or v > MAX_LOSS_DB for v in verdicts.values())
    if dtx_names and args.dtx_blocks:
        lines += dtx_report(dtx_sweep(dtx_names, args.dtx_blocks, args.seed, args.jobs))
    lines.append(f"wall time {time.time() - started:.0f} s on {args.jobs} processes")
    with open(os.path.join(args.out, "uci_result.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
