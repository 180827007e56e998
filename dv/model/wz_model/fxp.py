import argparse
import multiprocessing
import os
import sys
import time

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrLDPCDecode import nrLDPCDecode
from py3gpp.nrLDPCEncode import nrLDPCEncode
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

from . import ldpc, rm, seg

# Transport blocks of one code block with CRC16. Each transmission has length e.
CONFIGS = {
    "bg1_r13": dict(bg2=0, tbs=1376, e=(4176,)),
    "bg2_r15": dict(bg2=1, tbs=1000, e=(5080,)),
    "bg1_rv0_rv2": dict(bg2=0, tbs=1376, e=(2088, 2088)),
}
RVS = {1: (0,), 2: (0, 2)}

ITERATIONS = 8
LLR_SCALE = 8  # int8 LSBs per unit of LLR
OFFSET = 2  # model offset, in LSBs (0.25 in LLR units)
FILLER_LLR = 1000.0
TARGET_BLER = 0.1
MAX_LOSS_DB = 0.3
PILOT_STEP_DB = 0.5
PILOT_POINTS = 5
SWEEP_STEP_DB = 0.2
EXTEND_ROUNDS = 4
MAX_JOBS = 4

# py3gpp 0.6.0 runs the same layered min-sum for every option except that
# "Normalized min-sum" scales both minima by ScalingFactor. "Offset min-sum"
# never applies its Offset, so it is run and reported but matches the default.
REFERENCES = {
    "default": {},
    "normalized": {"Algorithm": "Normalized min-sum"},
    "offset": {"Algorithm": "Offset min-sum"},
}
DECODERS = ("model",) + tuple(REFERENCES)


class Link:
    """Encoder, rate matching and channel of one configuration."""

    def __init__(self, name):
        cfg = CONFIGS[name]
        self.name = name
        self.bg2 = cfg["bg2"]
        self.tbs = cfg["tbs"]
        self.e = cfg["e"]
        self.rvs = RVS[len(self.e)]
        b, _, _, _, kp, kb, zc = seg.code_block_geometry(self.tbs, seg.CRC_16, self.bg2)
        self.kp, self.zc = kp, zc
        self.k = (10 if self.bg2 else 22) * zc
        self.n = (50 if self.bg2 else 66) * zc
        self.filler = (kp - 2 * zc, self.k - 2 * zc)
        self.k0 = [seg.k0_of(self.bg2, rv, self.n, self.n, zc) for rv in self.rvs]
        self.rate = self.tbs / sum(self.e)

        # Rate matching an index vector gives the buffer position of every
        # transmitted bit, which the floating-point receiver needs.
        index = np.arange(self.n)
        index[self.filler[0] : self.filler[1]] = -1
        self.positions = [
            nrRateMatchLDPC(index[:, None], e, rv, "QPSK", 1).astype(np.int64) for e, rv in zip(self.e, self.rvs)
        ]
        for positions, e, k0 in zip(self.positions, self.e, self.k0):
            model = rm.stream_positions(e, 2, k0, self.n, *self.filler)
            assert np.array_equal(positions, model), f"{name}: rate matching differs from py3gpp"

    def transmit(self, rng, snr_db):
        info = rng.integers(0, 2, self.tbs).astype(np.int8)
        block = np.zeros(self.k, dtype=np.int8)
        block[: self.kp] = nrCRCEncode(info[:, None], "16")[:, 0]
        coded = nrLDPCEncode(block[:, None], 2 if self.bg2 else 1)[:, 0].astype(np.int8)
        coded[self.filler[0] : self.filler[1]] = -1
        n0 = 10 ** (-snr_db / 10)
        llrs = []
        for e, rv in zip(self.e, self.rvs):
            bits = nrRateMatchLDPC(coded[:, None], e, rv, "QPSK", 1).astype(np.float64)
            symbols = ((1 - 2 * bits[0::2]) + 1j * (1 - 2 * bits[1::2])) / np.sqrt(2)
            noise = np.sqrt(n0 / 2) * (rng.standard_normal(len(symbols)) + 1j * rng.standard_normal(len(symbols)))
            received = symbols + noise
            llr = np.empty(e)
            llr[0::2] = 2 * np.sqrt(2) * received.real / n0
            llr[1::2] = 2 * np.sqrt(2) * received.imag / n0
            llrs.append(llr)
        return block[: self.kp].astype(np.uint8), llrs

    def decode_float(self, llrs, reference):
        soft = np.zeros(self.n)
        for positions, llr in zip(self.positions, llrs):
            np.add.at(soft, positions, llr)
        soft[self.filler[0] : self.filler[1]] = FILLER_LLR
        hard, _ = nrLDPCDecode(soft[:, None], 2 if self.bg2 else 1, ITERATIONS, **REFERENCES[reference])
        return hard[: self.kp, 0]

    def decode_fixed(self, llrs):
        soft = np.zeros(self.n, dtype=np.int32)
        touched = 0
        for llr, e, k0 in zip(llrs, self.e, self.k0):
            quantized = np.clip(np.round(llr * LLR_SCALE), -127, 127).astype(np.int32)
            soft, columns = rm.recover(quantized, soft, 2, k0, self.n, *self.filler, self.zc)
            touched |= columns
        result = ldpc.decode(
            soft, touched, self.bg2, self.zc, self.kp, self.k, self.n, ITERATIONS, seg.ET_OFF, OFFSET, seg.CRC_SEL_16
        )
        return result.hard[: self.kp]


_LINKS = {}


def run_chunk(task):
    name, snr_db, seed, count, decoders = task
    link = _LINKS.setdefault(name, Link(name))
    rng = np.random.default_rng([seed, int(round(snr_db * 1000)) + 100000])
    errors = {decoder: 0 for decoder in decoders}
    differ = 0
    for _ in range(count):
        sent, llrs = link.transmit(rng, snr_db)
        hard = {}
        for decoder in decoders:
            if decoder == "model":
                hard[decoder] = link.decode_fixed(llrs)
            else:
                hard[decoder] = link.decode_float(llrs, decoder)
            errors[decoder] += int(not np.array_equal(hard[decoder], sent))
        if "default" in hard and "offset" in hard:
            differ += int(not np.array_equal(hard["default"], hard["offset"]))
    return name, snr_db, seed, errors, differ, count


def sweep(pool, points, blocks, chunk, seed, log=None, label=""):
    """points: {(config, snr): decoders}. Returns {(config, snr, decoder): (errors, blocks)}.

    The blocks of a point depend only on the seed and the SNR, so every decoder
    at a point sees the same blocks, also when it is added in a later round.
    """
    tasks = []
    for (name, snr_db), decoders in points.items():
        for start in range(0, blocks, chunk):
            tasks.append((name, snr_db, seed + start, min(chunk, blocks - start), tuple(sorted(decoders))))
    # Points of the model and the normalized reference go first, because they
    # decide the verdict when a run is cut short.
    tasks.sort(key=lambda task: not {"model", "normalized"} & set(task[4]))
    totals = {}
    differ = {}
    for name, snr_db, start, errors, count_differ, count in pool.imap_unordered(run_chunk, tasks):
        if log:
            for decoder, value in errors.items():
                log.write(f"{label} {name} {snr_db:.2f} {decoder} {start} {value} {count}\n")
            if "default" in errors and "offset" in errors:
                log.write(f"{label} {name} {snr_db:.2f} differ {start} {count_differ} {count}\n")
            log.flush()
        for decoder, value in errors.items():
            key = (name, snr_db, decoder)
            old = totals.get(key, (0, 0))
            totals[key] = (old[0] + value, old[1] + count)
        if "default" in errors and "offset" in errors:
            old = differ.get((name, snr_db), (0, 0))
            differ[(name, snr_db)] = (old[0] + count_differ, old[1] + count)
    return totals, differ


def crossing(curve):
    """SNR at the target BLER from (snr, bler) points, interpolating log BLER.

    Next to a point without errors the interpolation is linear in BLER.
    """
    curve = sorted(curve)
    for (s0, b0), (s1, b1) in zip(curve, curve[1:]):
        if not b0 >= TARGET_BLER >= b1 or b0 == b1:
            continue
        if b1 > 0:
            t = (np.log10(b0) - np.log10(TARGET_BLER)) / (np.log10(b0) - np.log10(b1))
        else:
            t = (b0 - TARGET_BLER) / b0
        return s0 + t * (s1 - s0), True
    return None, False


def curve_of(totals, name, decoder):
    return sorted((s, e / n) for (c, s, d), (e, n) in totals.items() if c == name and d == decoder)


def pilot_start(name):
    # Lowest pilot SNR, about 0.5 dB below the waterfall of the best decoder
    return {"bg1_r13": -1.0, "bg2_r15": -3.5, "bg1_rv0_rv2": -1.0}[name]


def on_grid(snr_db, step):
    return float(np.round(np.round(snr_db / step) * step, 2))


def py3gpp_decodes(points, blocks):
    return blocks * sum(len(set(decoders) - {"model"}) for decoders in points.values())


def report(args, names, totals, differ, pilot_failed, wall):
    lines = [
        f"blocks per point {args.blocks}, {ITERATIONS} iterations for every decoder, ET off, "
        f"LLR scale {LLR_SCALE} LSB per unit, model offset {OFFSET}",
        "py3gpp 0.6.0 nrLDPCDecode: default = layered min-sum, normalized = layered min-sum "
        "with both minima times 0.75, offset = layered min-sum (Offset not applied)",
        "",
        "SNR (Es/N0 dB) at BLER 0.1",
        f"{'config':14} {'rate':>6} {'Zc':>4} " + " ".join(f"{d:>10}" for d in DECODERS),
    ]
    failed = bool(pilot_failed)
    short = sorted(key for key, (_, count) in totals.items() if count < args.blocks)
    for name, snr_db, decoder in short:
        failed = True
        count = totals[(name, snr_db, decoder)][1]
        lines.insert(3, f"{name} {snr_db:.2f} {decoder}: {count} blocks, short of {args.blocks}")
    snr = {}
    for name in names:
        link = Link(name)
        cells = []
        for decoder in DECODERS:
            snr[(name, decoder)], _ = crossing(curve_of(totals, name, decoder))
            value = snr[(name, decoder)]
            cells.append(f"{value:10.2f}" if value is not None else f"{'none':>10}")
        lines.append(f"{name:14} {link.rate:6.3f} {link.zc:4} " + " ".join(cells))

    lines += [
        "",
        f"Loss of the model (dB) and margin to the {MAX_LOSS_DB} dB target against the best reference",
        f"{'config':14} " + " ".join(f"{'vs ' + d:>14}" for d in REFERENCES) + f" {'best':>11} {'margin':>7}  result",
    ]
    for name in names:
        model = snr[(name, "model")]
        losses = {}
        for reference in REFERENCES:
            value = snr[(name, reference)]
            losses[reference] = model - value if model is not None and value is not None else None
        cells = " ".join(f"{v:14.2f}" if v is not None else f"{'none':>14}" for v in losses.values())
        if None in losses.values():
            failed = True
            lines.append(f"{name:14} {cells} {'none':>11} {'none':>7}  FAIL (a sweep does not bracket BLER 0.1)")
            continue
        best = min(REFERENCES, key=lambda reference: snr[(name, reference)])
        margin = MAX_LOSS_DB - losses[best]
        verdict = "pass" if margin >= 0 else "FAIL"
        failed |= verdict != "pass"
        lines.append(f"{name:14} {cells} {best:>11} {margin:7.2f}  {verdict}")
    if pilot_failed:
        lines += ["", "pilot grid does not bracket BLER 0.1 for " + ", ".join(pilot_failed)]

    lines += ["", "Blocks where default and offset hard decisions differ:"]
    for (name, snr_db), (count_differ, count) in sorted(differ.items()):
        lines.append(f"{name:14} {snr_db:6.2f} {count_differ:5} of {count:5}")
    lines += ["", "Points (SNR dB, decoder, block errors, blocks):"]
    for (name, snr_db, decoder), (errors, count) in sorted(totals.items()):
        lines.append(f"{name:14} {snr_db:6.2f} {decoder:10} {errors:5} {count:5}  BLER {errors / count:.4f}")
    lines.append(f"wall time {wall:.0f} s on {args.jobs} processes")
    result_name = "partial.txt" if args.from_chunks else "result.txt"
    with open(os.path.join(args.out, result_name), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines), flush=True)
    return failed


def measure(pool, wanted, blocks, chunk, seed, step, started, label, out, known):
    """Runs the wanted points and adds one point beyond the edge of every
    finished curve that misses BLER 0.1, for at most EXTEND_ROUNDS rounds.

    wanted: {(config, snr): decoders}. known holds the counts and the
    default-offset differences of points already finished by an earlier run.
    The blocks of a point depend only on the seed and the SNR, so every decoder
    at a point sees the same blocks, also when it is added in a later round or
    run. Every finished chunk is appended to chunks.txt, so that a run cut short
    still leaves its counts.
    """
    totals, differ = dict(known[0]), dict(known[1])
    curves = {(name, d) for (name, _), decoders in wanted.items() for d in decoders}
    for round_index in range(EXTEND_ROUNDS + 2):
        for name, decoder in sorted(curves):
            own = [(key[1], decoder) for key, decoders in wanted.items() if key[0] == name and decoder in decoders]
            if any((name, snr_db, d) not in totals for snr_db, d in own):
                continue
            curve = curve_of(totals, name, decoder)
            if crossing(curve)[1] or round_index > EXTEND_ROUNDS:
                continue
            edge = curve[-1][0] + step if curve[-1][1] > TARGET_BLER else curve[0][0] - step
            wanted.setdefault((name, on_grid(edge, step)), set()).add(decoder)
        points = {}
        for key, decoders in wanted.items():
            missing = {d for d in decoders if (key[0], key[1], d) not in totals}
            if missing:
                points[key] = missing
        if not points:
            break
        print(
            f"{label} round {round_index}: {len(points)} points, {py3gpp_decodes(points, blocks)} py3gpp decodes, "
            f"{time.time() - started:.0f} s so far",
            flush=True,
        )
        with open(os.path.join(out, "chunks.txt"), "a", encoding="ascii") as log:
            found, found_differ = sweep(pool, points, blocks, chunk, seed, log, label)
        totals.update(found)
        for key, (count_differ, count) in found_differ.items():
            old = differ.get(key, (0, 0))
            differ[key] = (old[0] + count_differ, old[1] + count)
    return totals, differ


def read_chunks(out, names, label, blocks=None):
    """Counts per point from chunks.txt, each chunk once.

    With blocks given, only points that have all their blocks are returned.
    """
    chunks = {}
    with open(os.path.join(out, "chunks.txt"), encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if fields[0] != label or fields[1] not in names:
                continue
            chunks[(fields[1], float(fields[2]), fields[3], int(fields[4]))] = (int(fields[5]), int(fields[6]))
    totals, differ = {}, {}
    for (name, snr_db, decoder, _), (errors, count) in chunks.items():
        table, key = (differ, (name, snr_db)) if decoder == "differ" else (totals, (name, snr_db, decoder))
        old = table.get(key, (0, 0))
        table[key] = (old[0] + errors, old[1] + count)
    if blocks is not None:
        totals = {key: value for key, value in totals.items() if value[1] == blocks}
        differ = {key: value for key, value in differ.items() if value[1] == blocks}
    return totals, differ


def main():
    parser = argparse.ArgumentParser(description="Fixed-point loss against the py3gpp decoders")
    parser.add_argument("--out", default="../../build/fxp")
    parser.add_argument("--blocks", type=int, default=2000)
    parser.add_argument("--pilot-blocks", type=int, default=100)
    parser.add_argument("--jobs", type=int, default=MAX_JOBS)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--configs", default=",".join(CONFIGS))
    parser.add_argument("--from-chunks", action="store_true", help="report the sweep counts in OUT/chunks.txt only")
    parser.add_argument("--resume", action="store_true", help="keep the finished points in OUT/chunks.txt")
    args = parser.parse_args()
    if not 1 <= args.jobs <= MAX_JOBS:
        parser.error(f"--jobs must be 1 to {MAX_JOBS}")
    os.makedirs(args.out, exist_ok=True)
    names = args.configs.split(",")
    started = time.time()
    if args.from_chunks:
        totals, differ = read_chunks(args.out, names, "sweep")
        return 1 if report(args, names, totals, differ, [], 0.0) else 0
    if args.resume:
        known_pilot = read_chunks(args.out, names, "pilot", args.pilot_blocks)
        known_sweep = read_chunks(args.out, names, "sweep", args.blocks)
    else:
        open(os.path.join(args.out, "chunks.txt"), "w", encoding="ascii").close()
        known_pilot = known_sweep = ({}, {})

    with multiprocessing.Pool(args.jobs) as pool:
        # PILOT
        pilot = {
            (name, on_grid(pilot_start(name) + PILOT_STEP_DB * i, PILOT_STEP_DB)): set(DECODERS)
            for name in names
            for i in range(PILOT_POINTS)
        }
        pilot_seed = args.seed + 500000
        found, _ = measure(
            pool, pilot, args.pilot_blocks, 20, pilot_seed, PILOT_STEP_DB, started, "pilot", args.out, known_pilot
        )
        centre = {}
        pilot_failed = []
        for name in names:
            for decoder in DECODERS:
                value, ok = crossing(curve_of(found, name, decoder))
                print(f"pilot {name} {decoder}: {value}", flush=True)
                if ok:
                    centre[(name, decoder)] = value
                else:
                    pilot_failed.append(f"{name} {decoder}")

        # SWEEP
        # Every decoder starts on the two points of a shared 0.2 dB grid that
        # enclose its pilot estimate.
        wanted = {}
        for (name, decoder), value in centre.items():
            lower = on_grid(np.floor(value / SWEEP_STEP_DB) * SWEEP_STEP_DB, SWEEP_STEP_DB)
            for snr_db in (lower, on_grid(lower + SWEEP_STEP_DB, SWEEP_STEP_DB)):
                wanted.setdefault((name, snr_db), set()).add(decoder)
        totals, differ = measure(
            pool, wanted, args.blocks, 50, args.seed, SWEEP_STEP_DB, started, "sweep", args.out, known_sweep
        )

    failed = report(args, names, totals, differ, pilot_failed, time.time() - started)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
