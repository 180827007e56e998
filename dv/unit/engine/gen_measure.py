#!/usr/bin/env python3
"""BG1 Zc 384 cases with random soft values for the cycle measurement, expected values from the model."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from wz_model import ldpc, vecio  # noqa: E402

ZC = 384
KP = K = 8448
CB_CRC_SEL = 1
OFFSET = 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--iterations", type=int, default=4)
    args = parser.parse_args()

    rng = np.random.default_rng(7)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    cases, sb, exp = ["# case bg2 zc ils kp k f c cb_crc_sel max_iter et_mode offset"], [], []
    index = 0
    # every column (46 rows), RV0 columns (4 rows), RV2 columns (28 rows), ET off then ET CRC
    for et_mode in (0, 2):
        for first, last in ((0, 65), (0, 23), (33, 56)):
            rng = np.random.default_rng(7 + first)
            has_data = (1 << (last + 1)) - (1 << first)
            columns = np.zeros((66, ZC), dtype=np.int32)
            for col in range(first, last + 1):
                columns[col] = rng.integers(-20, 60, ZC)
            soft = columns.reshape(-1)
            res = ldpc.decode(
                soft.copy(), has_data, 0, ZC, KP, K, 66 * ZC, args.iterations, et_mode, OFFSET, CB_CRC_SEL
            )
            cases.append(f"{index} 0 {ZC} 1 {KP} {K} 0 2 {CB_CRC_SEL} {args.iterations} {et_mode} {OFFSET}")
            sb.append(f"{has_data:017x}")
            sb.extend(vecio.lanes_hex(columns[col]) for col in range(66))
            exp.append(f"{res.iterations} {res.syn_ok} {res.crc_ok} {res.no_data}")
            exp.extend(vecio.bits_hex(res.hard[col * ZC : (col + 1) * ZC]) for col in range(22))
            index += 1
    (out / "engine_cases.txt").write_text("\n".join(cases) + "\n")
    (out / "engine_sb.txt").write_text("\n".join(sb) + "\n")
    (out / "engine_exp.txt").write_text("\n".join(exp) + "\n")


if __name__ == "__main__":
    main()
