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
FLOAT_ALGORITHM = None  # py3gpp default unless --algorithm is given
TARGET_BLER = 0.1
MAX_LOSS_DB = 0.3
PILOT_STEP_DB = 0.5
PILOT_POINTS = 8
SWEEP_STEP_DB = 0.2
SWEEP_POINTS = 5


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

    def decode_float(self, llrs):
        soft = np.zeros(self.n)
        for positions, llr in zip(self.positions, llrs):
            np.add.at(soft, positions, llr)
        soft[self.filler[0] : self.filler[1]] = FILLER_LLR
        options = {"Algorithm": FLOAT_ALGORITHM} if FLOAT_ALGORITHM else {}
        hard, _ = nrLDPCDecode(soft[:, None], 2 if self.bg2 else 1, ITERATIONS, **options)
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
    for _ in range(count):
        sent, llrs = link.transmit(rng, snr_db)
        if "model" in decoders:
            errors["model"] += int(not np.array_equal(link.decode_fixed(llrs), sent))
        if "py3gpp" in decoders:
            errors["py3gpp"] += int(not np.array_equal(link.decode_float(llrs), sent))
    return name, snr_db, errors, count


def sweep(pool, points, blocks, chunk, seed):
    """points: {(config, snr): decoders}. Returns {(config, snr, decoder): (errors, blocks)}."""
    tasks = []
    for (name, snr_db), decoders in points.items():
        for start in range(0, blocks, chunk):
            tasks.append((name, snr_db, seed + start, min(chunk, blocks - start), tuple(sorted(decoders))))
    totals = {}
    for name, snr_db, errors, count in pool.imap_unordered(run_chunk, tasks):
        for decoder, value in errors.items():
            key = (name, snr_db, decoder)
            old = totals.get(key, (0, 0))
            totals[key] = (old[0] + value, old[1] + count)
    return totals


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


def pilot_start(name):
    # Starting SNRs a little below the expected waterfall of each configuration
    return {"bg1_r13": -1.0, "bg2_r15": -4.0, "bg1_rv0_rv2": -1.0}[name]


def main():
    parser = argparse.ArgumentParser(description="Fixed-point loss against py3gpp")
    parser.add_argument("--out", default="../../build/fxp")
    parser.add_argument("--blocks", type=int, default=2000)
    parser.add_argument("--pilot-blocks", type=int, default=100)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--configs", default=",".join(CONFIGS))
    parser.add_argument("--algorithm", help="py3gpp decoder algorithm instead of its default")
    args = parser.parse_args()
    global FLOAT_ALGORITHM
    FLOAT_ALGORITHM = args.algorithm
    os.makedirs(args.out, exist_ok=True)
    names = args.configs.split(",")
    started = time.time()

    with multiprocessing.Pool(args.jobs) as pool:
        # PILOT
        # A coarse grid with both decoders places each decoder's sweep.
        grids = {name: [pilot_start(name) + PILOT_STEP_DB * step for step in range(PILOT_POINTS)] for name in names}
        pilot = {(name, s): ("model", "py3gpp") for name in names for s in grids[name]}
        found = sweep(pool, pilot, args.pilot_blocks, 20, args.seed + 500000)
        centre = {}
        for name in names:
            for decoder in ("model", "py3gpp"):
                curve = [(s, found[(name, s, decoder)][0] / found[(name, s, decoder)][1]) for s in grids[name]]
                value, ok = crossing(curve)
                print(f"pilot {name} {decoder}: {value}", flush=True)
                if not ok:
                    print(f"{name} {decoder}: pilot grid does not bracket {TARGET_BLER} ({curve})")
                    return 1
                centre[(name, decoder)] = value

        # SWEEP
        points = {}
        for (name, decoder), value in centre.items():
            base = np.round(value / 0.1) * 0.1 - SWEEP_STEP_DB * (SWEEP_POINTS - 1) / 2
            for step in range(SWEEP_POINTS):
                snr_db = float(np.round(base + SWEEP_STEP_DB * step, 2))
                points.setdefault((name, snr_db), set()).add(decoder)
        totals = sweep(pool, points, args.blocks, 50, args.seed)

    lines = [
        f"blocks per point {args.blocks}, {ITERATIONS} iterations for both decoders, ET off, "
        f"LLR scale {LLR_SCALE} LSB per unit, model offset {OFFSET}, "
        f"py3gpp algorithm {FLOAT_ALGORITHM or 'default'}",
        "",
        f"{'config':14} {'rate':>6} {'Zc':>4} {'model dB':>9} {'py3gpp dB':>10} {'loss dB':>8}  result",
    ]
    failed = False
    for name in names:
        link = Link(name)
        snr = {}
        for decoder in ("model", "py3gpp"):
            curve = [(s, e / n) for (c, s, d), (e, n) in totals.items() if c == name and d == decoder]
            snr[decoder], ok = crossing(curve)
            failed |= not ok
        if snr["model"] is None or snr["py3gpp"] is None:
            lines.append(f"{name:14} sweep does not bracket BLER {TARGET_BLER}")
            continue
        loss = snr["model"] - snr["py3gpp"]
        verdict = "pass" if loss <= MAX_LOSS_DB else "FAIL"
        failed |= verdict != "pass"
        lines.append(
            f"{name:14} {link.rate:6.3f} {link.zc:4} {snr['model']:9.2f} {snr['py3gpp']:10.2f} {loss:8.2f}  {verdict}"
        )
    lines += ["", "SNR is Es/N0 of QPSK. Points (SNR dB, decoder, block errors, blocks):"]
    for (name, snr_db, decoder), (errors, count) in sorted(totals.items()):
        lines.append(f"{name:14} {snr_db:6.2f} {decoder:7} {errors:5} {count:5}  BLER {errors / count:.4f}")
    lines.append(f"wall time {time.time() - started:.0f} s on {args.jobs} processes")
    result_name = "result.txt" if not FLOAT_ALGORITHM else f"result_{FLOAT_ALGORITHM.replace(' ', '_').lower()}.txt"
    with open(os.path.join(args.out, result_name), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
