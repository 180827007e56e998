#!/usr/bin/env python3
"""Sweep of A and E_UCI for the UCI code parameter sequencer, with the model's status and code."""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from wz_model import uci  # noqa: E402

E_UCI_MAX = (1 << 32) - 1


def e_values(a):
    """E_UCI values at the rule and code-length edges of one A."""
    out = {0, 1, 2, 1087, 1088, 1089, E_UCI_MAX, random.randrange(1, E_UCI_MAX)}
    for c in (1, 2):
        size = -(-a // c) + (6 if a < uci.CRC11_A_MIN else 11)
        need = size + (uci.N_PC if a < uci.CRC11_A_MIN else 0)
        edges = {need - 1, need, need + 1, uci.E_MAX, uci.E_MAX + 1, random.randrange(need, uci.E_MAX + 1)}
        # puncturing against shortening, n1 against ceil(log2 E_r) and the parity-check weight
        edges |= {-(-16 * size // 7) + d for d in (-1, 0, 1)}
        edges |= {-(-16 * size // 9) + d for d in (-1, 0, 1)}
        edges |= {size + 189 + d for d in (0, 1)}
        for e_r in edges:
            if e_r > 0:
                out |= {c * e_r, c * e_r + c - 1}
    return sorted(e for e in out if 0 <= e <= E_UCI_MAX)


def shared_edges():
    """E_r values at powers of two, 9/8 of them and the triangle sizes."""
    out = set()
    for m in range(4, 14):
        p = 1 << m
        out |= {p - 1, p, p + 1, 9 * p // 16, 9 * p // 16 + 1}
    for t in range(1, 129):
        out |= {t * (t + 1) // 2, t * (t + 1) // 2 + 1}
    return sorted(e for e in out if 1 <= e <= uci.E_MAX)


def line(a, e_uci, misaligned):
    status, code = uci.validate(a, e_uci, 8 if misaligned else 0, 0)
    two = uci.segments(a, e_uci) == 2
    fields = (0,) * 10
    if code is not None:
        fields = (code.filler, code.log_n, code.k, code.crc11, code.pc, code.n_pc_wm, code.rm, code.e_r, code.t, code.c)
    return "%d %d %d %02x %d %s" % (a, e_uci, int(misaligned), status, int(two), " ".join(map(str, fields)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    random.seed(args.seed)

    rows = []
    for a in range(0, 2048):
        for e in e_values(a):
            rows.append(line(a, e, random.random() < 0.05))
    edges = shared_edges()
    for _ in range(3000):
        a = random.randrange(uci.A_MIN, uci.A_MAX + 1)
        c = uci.segments(a, 1 << 20) if a >= uci.SEG_A_MIN_E else 1
        e_r = random.choice(edges)
        rows.append(line(a, c * e_r + random.randrange(c), False))

    with open(args.out, "w") as out:
        out.write("# a e_uci misaligned status two_seg filler log_n k crc11 pc pc_wm rm e t c\n")
        out.write("\n".join(rows) + "\n")
    accepted = sum(1 for r in rows if r.split()[3] == "00")
    print("%d cases, %d accepted" % (len(rows), accepted))


if __name__ == "__main__":
    main()
