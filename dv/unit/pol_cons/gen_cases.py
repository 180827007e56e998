#!/usr/bin/env python3
"""Construction cases beside the model's unit vectors: parity-check codes with
and without n_PC^wm (minimum-weight ties included), puncturing on both sides of
E_r = 3N/4 and shortening at every N. The kinds come from the model and are
written in the cons_cases.txt and cons_kinds.txt formats of the vector writer."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "../../model"))
from wz_model import polar, uci, uci_vectors, vecio  # noqa: E402


def wm_tie(c):
    """True when the lightest of the K most reliable picks is not unique."""
    blocked = np.zeros(c.n, dtype=bool)
    blocked[polar.frozen_by_rate_matching(c.n, c.e_r, c.rm)] = True
    order = polar.reliability_below(c.n)
    allowed = order[~blocked[order]]
    best = allowed[len(allowed) - (c.k + c.n_pc):][c.n_pc:]
    weights = [bin(int(i)).count("1") for i in best]
    return weights.count(min(weights)) > 1


def extra_codes(rng):
    codes = []
    want = {"pc": 12, "pc_wm": 6, "pc_wm_tie": 6, "puncture_hi": 8, "puncture_lo": 8, "shorten": 12}
    got = {name: 0 for name in want}
    tries = 0
    while any(got[name] < want[name] for name in want) and tries < 200000:
        tries += 1
        a = int(rng.integers(uci.A_MIN, 20)) if rng.random() < 0.6 else int(rng.integers(20, uci.A_MAX + 1))
        e = int(rng.integers(1, 3 * a + 400)) if rng.random() < 0.7 else int(rng.integers(1, 2 * uci.E_MAX + 1))
        status, c = uci.validate(a, e)
        if status != uci.ST_OK:
            continue
        if c.n_pc and c.n_pc_wm:
            name = "pc_wm_tie" if wm_tie(c) else "pc_wm"
        elif c.n_pc:
            name = "pc"
        elif c.rm == polar.RM_PUNCTURE:
            name = "puncture_hi" if 4 * c.e_r >= 3 * c.n else "puncture_lo"
        elif c.rm == polar.RM_SHORTEN:
            name = "shorten"
        else:
            continue
        if got[name] < want[name]:
            got[name] += 1
            codes.append((a, e))
    missing = [name for name in want if got[name] < want[name]]
    if missing:
        raise SystemExit(f"no codes found for {missing}")
    return codes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    args = parser.parse_args()
    rng = np.random.default_rng([args.seed, 101])
    codes = extra_codes(rng)
    with vecio.open_out(args.out, "extra_cases.txt") as cases, vecio.open_out(args.out, "extra_kinds.txt") as kinds:
        cases.write("# case a e_uci c a_prime filler k l n_pc n_pc_wm e_r log_n rm t\n")
        for index, (a, e) in enumerate(codes):
            c = uci_vectors.code(a, e)
            cases.write(f"{index} {a} {e} " + " ".join(map(str, uci_vectors.param_fields(c))) + "\n")
            kinds.writelines(uci_vectors.kinds_lines(polar.construct(c)))
    print(f"extra: {len(codes)} cases")


if __name__ == "__main__":
    main()
