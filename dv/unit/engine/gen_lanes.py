#!/usr/bin/env python3
"""Engine vectors of every lifting size up to a small lane count, expected values from the model."""

import argparse
import functools
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from wz_model import gen_engine, ldpc, vecio  # noqa: E402

# Block pairs as in gen_engine.OVERLAP_PAIRS. At Zc 16 and below the final
# readout is 22 or 10 words at one a cycle, so without the stall it would end
# before the second block's 66 or 50 soft-buffer reads.
OVERLAP_PAIRS = (
    (0, 16, 1, 16, 100),
    (1, 16, 0, 16, 100),
    (0, 13, 1, 8, 100),
    (1, 6, 0, 3, 100),
    (0, 2, 1, 15, 100),
)


def block_sizes(lanes):
    """Base graph and Zc pairs up to the lane count of blocks with a CRC16.

    gen_engine.make_case draws no CRC type none for a given size, and blocks
    with a CRC24A are larger, so BG2 has no Zc 2, 3, 5, 9 or 13 here.
    """
    sizes = []
    for bg2 in (0, 1):
        _, table = gen_engine.tbs_by_zc(bg2, "16")
        sizes += [(bg2, zc) for zc in sorted(table) if zc <= lanes]
    return sizes


def et_case(rng, stop, want):
    """gen_engine.et_crc_case for one base graph and Zc.

    There "before_last" also asks for Zc 300 or more, so that the check can end
    after the last iteration's rows. No size here gets a check that long, and
    only the short iterations are kept.
    """
    while True:
        cfg, soft, has_data, _ = gen_engine.make_case(rng, 0, want)
        if stop == "before_last" and len(ldpc.active_rows(cfg["bg2"], has_data)) > 4:
            continue
        decode = functools.partial(
            ldpc.decode, soft, has_data, cfg["bg2"], cfg["zc"], cfg["kp"], cfg["k"], len(soft)
        )
        probe = decode(12, 2, cfg["offset"], cfg["cb_crc_sel"]) if stop != "no_data" else None
        if stop == "no_data":
            soft[:] = 0
            cfg["max_iter"] = int(rng.integers(3, 13))
        elif stop == "converged":
            settled = decode(12, 1, cfg["offset"], cfg["cb_crc_sel"])
            if not probe.crc_ok or probe.iterations >= 12 or settled.iterations != probe.iterations:
                continue
            cfg["max_iter"] = 12
        elif stop == "never":
            if probe.crc_ok or probe.no_data:
                continue
            cfg["max_iter"] = 12
        else:
            wanted = 2 if stop == "last" else 3
            if not probe.crc_ok or probe.iterations < wanted:
                continue
            cfg["max_iter"] = probe.iterations + (0 if stop == "last" else 1)
        cfg["et_mode"] = 2
        result = decode(cfg["max_iter"], 2, cfg["offset"], cfg["cb_crc_sel"])
        return cfg, soft, has_data, result


def write_blocks(rng, lanes, repeat, out):
    sizes = block_sizes(lanes)
    largest = [size for size in sizes if size[1] == max(zc for _, zc in sizes)]
    summary = {"blocks": 0, "passed": 0, "zc": set()}
    with vecio.open_out(out, "engine_cases.txt") as cases, vecio.open_out(
        out, "engine_sb.txt"
    ) as sb_file, vecio.open_out(out, "engine_exp.txt") as exp_file:
        files = (cases, sb_file, exp_file)
        cases.write("# case " + " ".join(gen_engine.FIELDS) + "\n")
        index = 0

        # Every size, then the largest sizes again
        for want in sizes * repeat + largest:
            cfg, soft, has_data, res = gen_engine.make_case(rng, index, want)
            gen_engine.write_case(files, index, cfg, soft, has_data, res)
            summary["passed"] += res.crc_ok
            summary["zc"].add(cfg["zc"])
            index += 1

        # ET CRC stops, the first two at the lane count, BG2 then BG1
        for number, stop in enumerate(gen_engine.ET_STOPS):
            want = (1 - number, lanes) if number < 2 else sizes[int(rng.integers(len(sizes)))]
            cfg, soft, has_data, res = et_case(rng, stop, want)
            gen_engine.write_case(files, index, cfg, soft, has_data, res)
            summary["passed"] += res.crc_ok
            index += 1

        # ET CRC blocks decided by a negative filler posterior
        for cfg, soft, has_data, res in gen_engine.filler_cases(lanes):
            gen_engine.write_case(files, index, cfg, soft, has_data, res)
            summary["passed"] += res.crc_ok
            summary["zc"].add(cfg["zc"])
            index += 1
        summary["blocks"] = index
    return summary


def write_overlap(rng, lanes, out):
    with vecio.open_out(out, "overlap_cases.txt") as cases, vecio.open_out(
        out, "overlap_sb.txt"
    ) as sb_file, vecio.open_out(out, "overlap_exp.txt") as exp_file:
        cases.write("# case " + " ".join(gen_engine.FIELDS) + " stall\n")
        for pair, (bg2_a, zc_a, bg2_b, zc_b, stall) in enumerate(OVERLAP_PAIRS):
            if max(zc_a, zc_b) > lanes:
                continue
            for block, want in enumerate(((bg2_a, zc_a), (bg2_b, zc_b))):
                cfg, soft, has_data, res = gen_engine.overlap_case(rng, *want)
                gen_engine.write_case(
                    (cases, sb_file, exp_file), 2000 + 2 * pair + block, cfg, soft, has_data, res,
                    [stall if block == 0 else 0]
                )


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--repeat", type=int, default=1, help="blocks of each base graph and Zc")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.lanes not in {zc for _, zc in block_sizes(args.lanes)}:
        parser.error(f"no block with a code-block CRC 16 has Zc {args.lanes}")

    summary = write_blocks(np.random.default_rng([args.seed, args.lanes]), args.lanes, args.repeat, args.out)
    write_overlap(np.random.default_rng([args.seed, args.lanes, 1]), args.lanes, args.out)
    print(
        f"{summary['blocks']} blocks, {summary['passed']} pass their CRC, "
        f"lifting sizes {' '.join(str(zc) for zc in sorted(summary['zc']))}"
    )


if __name__ == "__main__":
    main()
