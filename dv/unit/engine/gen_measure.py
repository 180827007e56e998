#!/usr/bin/env python3
"""BG1 Zc 384 cases with random soft values for the cycle measurement, not checked."""

import argparse
import pathlib

import numpy as np


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--iterations", type=int, default=4)
    args = parser.parse_args()

    rng = np.random.default_rng(7)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    cases, sb, exp = ["# case bg2 zc ils kp k f c cb_crc_sel max_iter et_mode offset"], [], []
    # every column (46 rows), RV0 columns (4 rows), RV2 columns (28 rows)
    for index, (first, last) in enumerate(((0, 65), (0, 23), (33, 56))):
        cases.append(f"{index} 0 384 1 8448 8448 0 2 1 {args.iterations} 0 1")
        sb.append(f"{(1 << (last + 1)) - (1 << first):017x}")
        for col in range(66):
            present = first <= col <= last
            llrs = rng.integers(-20, 60, 384) if present else np.zeros(384, dtype=int)
            sb.append("".join(f"{int(v) & 0xff:02x}" for v in llrs[::-1]))
        exp.append(f"{args.iterations} 0 0 0")
        exp.extend(["0" * 96] * 22)
    (out / "engine_cases.txt").write_text("\n".join(cases) + "\n")
    (out / "engine_sb.txt").write_text("\n".join(sb) + "\n")
    (out / "engine_exp.txt").write_text("\n".join(exp) + "\n")


if __name__ == "__main__":
    main()
