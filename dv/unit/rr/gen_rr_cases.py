#!/usr/bin/env python3

import argparse
import os
import sys

import numpy as np
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC
from py3gpp.nrRateRecoverLDPC import _rateRecover

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "../../model"))
from wz_model import rm  # noqa: E402

SB_COLS = 66
MAX_LANES = 384
BANK_LANES = 32
QM_NAMES = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
K0_FACTOR = {False: (0, 17, 33, 56), True: (0, 13, 25, 43)}


def code_sizes(bg2, zc):
    k = (10 if bg2 else 22) * zc
    n = (50 if bg2 else 66) * zc
    return k, n


def start_offset(bg2, rv, ncb, n, zc):
    return (K0_FACTOR[bg2][rv] * ncb // n) * zc


def walk(zc, kp, k, ncb, k0):
    """Circular-buffer positions of the rate-matched sequence, one lap."""
    fill_lo = kp - 2 * zc
    fill_hi = k - 2 * zc
    lap = []
    for step in range(ncb):
        pos = (k0 + step) % ncb
        if not fill_lo <= pos < fill_hi:
            lap.append(pos)
    return lap


def positions(case):
    lap = walk(case["zc"], case["kp"], case["k"], case["ncb"], case["k0"])
    e_len = case["e"]
    qm = case["qm"]
    rows = e_len // qm
    out = []
    for n in range(e_len):
        j = (n % qm) * rows + n // qm
        out.append(lap[j % len(lap)])
    return out


def recover(case, llrs, prior):
    """Per-LLR saturating accumulation. Returns image, touched and saturation seen."""
    zc = case["zc"]
    image = {pos: int(prior[pos]) for pos in range(case["ncb"])}
    touched = set()
    saturated = False
    for pos, llr in zip(positions(case), llrs):
        total = image[pos] + int(llr)
        if total > 127 or total < -127:
            saturated = True
        image[pos] = max(-127, min(127, total))
        touched.add(pos // zc)
    return image, touched, saturated


def model_image(case, llrs, prior):
    """Expected image and touched mask from the reference model."""
    zc, kp, k = case["zc"], case["kp"], case["k"]
    soft, touched = rm.recover(llrs, prior, case["qm"], case["k0"], case["ncb"], kp - 2 * zc,
                               k - 2 * zc, zc)
    return {pos: int(v) for pos, v in enumerate(soft)}, touched


def reversed_image(case, llrs, prior):
    """The image with the LLRs applied in reverse stream order."""
    image = list(prior[:case["ncb"]])
    for pos, llr in zip(reversed(positions(case)), reversed(list(llrs))):
        image[pos] = max(-127, min(127, image[pos] + int(llr)))
    return image


def row_distances(case):
    """Distance of every row from row 0 among the kept positions."""
    kept = case["ncb"] - case["f"]
    rows = case["e"] // case["qm"]
    return [(r * rows) % kept for r in range(case["qm"])]


def crosscheck(case, llrs, saturated):
    """Positions against py3gpp's rate matcher, values against its recovery."""
    zc, kp, k, ncb = case["zc"], case["kp"], case["k"], case["ncb"]
    _, n = code_sizes(case["bg2"], zc)
    if ncb != n or case["layers"] != 1:
        return None
    word = np.arange(n)
    word[kp - 2 * zc:k - 2 * zc] = -1
    ref = nrRateMatchLDPC(word.reshape(n, 1), case["e"], case["rv"], QM_NAMES[case["qm"]], 1)
    ours = positions(case)
    if list(ref.astype(int)) != ours:
        return "position mismatch against nrRateMatchLDPC"
    buffer_len = ncb - (k - kp)
    if saturated or case["prior"] or (case["e"] % buffer_len == 0 and case["e"] > buffer_len):
        return "positions"
    info = {"K": k, "Zc": zc, "F": k - kp, "N": n}
    ref_vals = _rateRecover(np.array(llrs, dtype=float), info, case["k0"], ncb, case["qm"])
    image, _, _ = recover(case, llrs, [0] * ncb)
    for pos in range(ncb):
        if kp - 2 * zc <= pos < k - 2 * zc:
            continue
        if ref_vals[pos] != image[pos]:
            return f"value mismatch against py3gpp rate recovery at position {pos}"
    return "positions and values"


def column_lines(values, zc, ncb):
    lines = []
    for col in range(SB_COLS):
        lanes = [0] * MAX_LANES
        for lane in range(zc):
            pos = col * zc + lane
            if pos < ncb:
                lanes[lane] = values.get(pos, 0) & 0xFF
        lines.append("".join(f"{v:02x}" for v in reversed(lanes)))
    return lines


def make_case(rng, bg2, zc, qm, layers, rv, e_groups, kp=None, nref=None,
              prior=False, pattern="random"):
    k, n = code_sizes(bg2, zc)
    if kp is None:
        kp = int(rng.integers(2 * zc + 1, k + 1))
    ncb = n if nref is None else min(n, nref)
    assert ncb >= k
    e_len = qm * layers * e_groups
    case = {
        "bg2": bg2, "zc": zc, "kp": kp, "k": k, "f": k - kp, "ncb": ncb,
        "k0": start_offset(bg2, rv, ncb, n, zc), "qm": qm, "e": e_len,
        "rv": rv, "layers": layers, "prior": prior,
    }
    if pattern == "saturate":
        llrs = list(rng.choice([100, 100, -100, 90, -127, 127], size=e_len))
    elif pattern == "small":
        llrs = list(rng.integers(-20, 21, size=e_len))
    else:
        llrs = list(rng.integers(-127, 128, size=e_len))
    prior_vals = [0] * ncb
    if prior:
        # Prior on about half of the columns, as a HARQ bitmap would leave it.
        for col in range(SB_COLS):
            if rng.random() < 0.5:
                for lane in range(zc):
                    pos = col * zc + lane
                    if pos < ncb and not kp - 2 * zc <= pos < k - 2 * zc:
                        prior_vals[pos] = int(rng.integers(-127, 128))
    case["llrs"] = llrs
    case["prior_vals"] = prior_vals
    return case


def closest_rows(kept, qm, rows):
    """Smallest circular distance between two rows, for every candidate row length."""
    dist = (np.arange(1, qm)[:, None] * rows[None, :]) % kept
    return np.minimum(dist, kept - dist).min(axis=0)


def distance_case(rng, bg2, zc, qm, target, ratio=(1.5, 8.5), whole=False):
    """Repetition case whose closest pair of rows is exactly target positions apart.

    A negative target asks for the pair where the higher row trails, and whole
    asks for E / Qm to be a multiple of the buffer length.
    """
    k, n = code_sizes(bg2, zc)
    for _ in range(200):
        kp = int(rng.integers(max(2 * zc + 1, k - 3 * zc), k + 1))
        kept = n - (k - kp)
        rows = np.arange(int(ratio[0] * kept / qm) + 1, int(ratio[1] * kept / qm) + 1)
        close = closest_rows(kept, qm, rows)
        dist = (np.arange(1, qm)[:, None] * rows[None, :]) % kept
        if target >= 0:
            fits = (close == target) & (dist == target).any(axis=0)
        else:
            fits = (close == -target) & (dist == kept + target).any(axis=0)
        if whole:
            fits &= rows % kept == 0
        if fits.any():
            choice = rows[np.flatnonzero(fits)]
            groups = int(choice[int(rng.integers(0, len(choice)))])
            case = make_case(rng, bg2, zc, qm, 1, int(rng.integers(0, 4)), groups, kp=kp,
                             prior=True, pattern="saturate")
            case["order_matters"] = True
            return case
    raise RuntimeError(f"no E gives rows {target} apart at Zc {zc} Qm {qm}")


def build_cases(rng):
    cases = []
    # Zc 384, every Qm and RV, no repetition
    for qm in (1, 2, 4, 6, 8):
        for rv in range(4):
            layers = 1 + (qm + rv) % 4
            groups = int(rng.integers(200, 8000 // (qm * layers)))
            cases.append(make_case(rng, False, 384, qm, layers, rv, groups))
    for qm in (2, 8):
        for rv in (0, 2, 3):
            groups = int(rng.integers(100, 3000 // qm))
            cases.append(make_case(rng, True, 384, qm, 1, rv, groups))
    # small lifting sizes, both graphs, filler
    for zc in (2, 3, 15, 36):
        for bg2 in (False, True):
            for qm in (1, 2, 4, 6, 8):
                rv = int(rng.integers(0, 4))
                k, n = code_sizes(bg2, zc)
                groups = int(rng.integers(1, max(2, (n - k // 2) // qm)))
                cases.append(make_case(rng, bg2, zc, qm, 1, rv, groups))
    # repetition with values chosen to saturate
    for zc in (2, 3, 15, 36):
        for qm in (1, 2, 4, 6, 8):
            bg2 = bool(rng.integers(0, 2))
            k, n = code_sizes(bg2, zc)
            groups = int(rng.integers(n // qm + 1, 3 * n // qm + 2))
            cases.append(make_case(rng, bg2, zc, qm, 1, int(rng.integers(0, 4)), groups,
                                   pattern="saturate"))
    # heavy repetition, where the order of several rows on one position matters
    for zc, qm in ((2, 2), (2, 4), (3, 6), (2, 8), (3, 2), (5, 4), (36, 2), (36, 8), (64, 4),
                   (36, 6)):
        bg2 = bool(rng.integers(0, 2))
        k, n = code_sizes(bg2, zc)
        groups = int(rng.integers(2 * n // qm, 4 * n // qm))
        cases.append(make_case(rng, bg2, zc, qm, 1, int(rng.integers(0, 4)), groups,
                               pattern="saturate"))
    # rows that walk the same positions side by side (E / Qm near the buffer length)
    for zc, qm, shift in ((36, 2, 0), (36, 4, 1), (15, 8, 0), (64, 6, -1), (36, 8, 2)):
        bg2 = bool(rng.integers(0, 2))
        k, n = code_sizes(bg2, zc)
        kp = k - int(rng.integers(1, zc + 1))
        kept = n - (k - kp)
        cases.append(make_case(rng, bg2, zc, qm, 1, int(rng.integers(0, 4)), kept + shift,
                               kp=kp, pattern="saturate"))
    # repetition without saturation, for the value cross-check
    for qm in (2, 6):
        cases.append(make_case(rng, False, 15, qm, 1, 1, 1100 // qm, pattern="small"))
    # exact multiple of the buffer length
    k, n = code_sizes(True, 3)
    kp = 20
    cases.append(make_case(rng, True, 3, 2, 1, 0, (n - (k - kp)), kp=kp, pattern="saturate"))
    # limited buffer, RV3 wrapping across the filler
    for zc, bg2, qm in ((36, False, 2), (15, True, 4), (384, False, 8), (3, True, 6)):
        k, n = code_sizes(bg2, zc)
        nref = k + int(rng.integers(1, (n - k) // 2))
        kp = k - int(rng.integers(zc // 2 + 1, 2 * zc + 1))
        ncb = min(n, nref)
        kept = ncb - (k - kp)
        k0 = start_offset(bg2, 3, ncb, n, zc)
        crossing = (ncb - k0) + (kp - 2 * zc) - (k - kp)
        for e_min, e_max in ((crossing + 1, kept), (kept + 1, kept + 4 * zc)):
            groups = int(rng.integers(e_min // qm + 1, e_max // qm + 1))
            cases.append(make_case(rng, bg2, zc, qm, 1, 3, groups, kp=kp, nref=nref))
    # nonzero prior
    for zc, bg2, qm, rv in ((384, False, 4, 2), (36, True, 6, 1), (15, False, 8, 3),
                            (384, True, 2, 0), (2, True, 2, 3)):
        k, n = code_sizes(bg2, zc)
        groups = int(rng.integers(n // (2 * qm), 2 * n // qm))
        cases.append(make_case(rng, bg2, zc, qm, 1, rv, groups, prior=True,
                               pattern="saturate"))
    # throughput, Zc 384 without repetition
    for qm in (1, 2, 8):
        cases.append(make_case(rng, False, 384, qm, 1, 0, 8448 // qm))
    # throughput with repetition, E from 1.5 to 4 times the buffer length
    for zc in (384, 36):
        for qm in (2, 4, 6, 8):
            for low, high in ((1.5, 2.0), (3.0, 4.0)):
                bg2 = bool(rng.integers(0, 2))
                k, n = code_sizes(bg2, zc)
                kp = int(rng.integers(k - 2 * zc, k + 1))
                kept = n - (k - kp)
                groups = int(rng.integers(int(low * kept) // qm + 1, int(high * kept) // qm + 1))
                case = make_case(rng, bg2, zc, qm, 1, int(rng.integers(0, 4)), groups, kp=kp,
                                 prior=True, pattern="saturate")
                case["order_matters"] = True
                cases.append(case)
    # rows zero, one, 64 (checked) and 65 (not checked) positions apart
    for qm, targets in ((2, (0, 1, -1, 64, 65, -64, -65)), (4, (0, 1)), (6, (0, 64)),
                        (8, (0, 65))):
        for target in targets:
            cases.append(distance_case(rng, False, 384, qm, target, whole=(target == 0 and qm != 6)))
    for zc in (36, 15):
        for qm in (2, 4, 6, 8):
            for target in (0, 1, -1, 64, 65, -64, -65):
                cases.append(distance_case(rng, bool(rng.integers(0, 2)), zc, qm, target))
    # rows inside the window, where the round robin alone would misorder them
    for qm, targets in ((4, (32, -32)), (8, (24, -24, 40, -40))):
        for target in targets:
            cases.append(distance_case(rng, False, 384, qm, target))
    # rows 0 and 2 (and 1 and 3) two positions apart one way, L - 2 the other
    k, n = code_sizes(False, 384)
    case = make_case(rng, False, 384, 4, 1, 0, (2 * (n - 56) - 4) // 4, kp=k - 56, prior=True,
                     pattern="saturate")
    case["order_matters"] = True
    cases.append(case)
    # limited buffer shorter than the window, rows level and one apart
    for qm, laps, shift in ((2, 3, 0), (4, 2, 0), (8, 1, 0), (2, 3, 1), (6, 2, -1)):
        k, n = code_sizes(True, 3)
        kp = 20
        nref = k + 1 + int(rng.integers(0, 8))
        kept = nref - (k - kp)
        case = make_case(rng, True, 3, qm, 1, int(rng.integers(0, 4)), laps * kept + shift, kp=kp,
                         nref=nref, prior=True, pattern="saturate")
        case["order_matters"] = True
        cases.append(case)
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    cases = build_cases(rng)
    checks = {"positions": 0, "positions and values": 0}
    with open(f"{args.out}/rr_cases.txt", "w") as f_case, \
         open(f"{args.out}/rr_llr.txt", "w") as f_llr, \
         open(f"{args.out}/rr_prior.txt", "w") as f_prior, \
         open(f"{args.out}/rr_exp.txt", "w") as f_exp:
        f_case.write("# case bg2 zc kp k f ncb k0 qm e prior_present\n")
        for index, case in enumerate(cases):
            image, touched = model_image(case, case["llrs"], case["prior_vals"])
            loop_image, loop_touched, saturated = recover(case, case["llrs"], case["prior_vals"])
            if loop_image != image or sum(1 << col for col in loop_touched) != touched:
                print(f"case {index}: model and per-LLR loop disagree", file=sys.stderr)
                return 1
            if case.get("order_matters"):
                reordered = reversed_image(case, case["llrs"], case["prior_vals"])
                moved = sum(1 for pos in range(case["ncb"]) if reordered[pos] != image[pos])
                if moved == 0:
                    print(f"case {index}: order of the additions does not change the result",
                          file=sys.stderr)
                    return 1
                kept = case["ncb"] - case["f"]
                dist = row_distances(case)[1:]
                closest = min(min(d, kept - d) for d in dist)
                print(f"case {index}: zc {case['zc']} qm {case['qm']} e {case['e']} "
                      f"e/buffer {case['e'] / kept:.2f} closest rows {closest}, "
                      f"{moved} positions change in reverse order")
            result = crosscheck(case, case["llrs"], saturated)
            if result is not None:
                if result not in checks:
                    print(f"case {index}: {result}", file=sys.stderr)
                    return 1
                checks[result] += 1
            f_case.write(f"{index} {int(case['bg2'])} {case['zc']} {case['kp']} {case['k']} "
                         f"{case['f']} {case['ncb']} {case['k0']} {case['qm']} {case['e']} "
                         f"{int(case['prior'])}\n")
            f_llr.write("".join(f"{int(v) & 0xFF:02x}\n" for v in case["llrs"]))
            prior = {pos: v for pos, v in enumerate(case["prior_vals"])}
            f_prior.write("\n".join(column_lines(prior, case["zc"], case["ncb"])) + "\n")
            f_exp.write("\n".join(column_lines(image, case["zc"], case["ncb"])) + "\n")
            f_exp.write(f"{touched:017x}\n")
    print(f"{len(cases)} cases, py3gpp checked positions of "
          f"{checks['positions'] + checks['positions and values']} "
          f"and values of {checks['positions and values']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
