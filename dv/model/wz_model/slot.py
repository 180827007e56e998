import argparse
import os

import numpy as np

from . import gen_top, seg

SLOT_TBS = 1179864
SLOT_G = 1257984


def build(seed, rv, bits=None, preload=None):
    run = gen_top.TopRun(seed)
    run.latency = {"sys": (100, 100), "harq": (100, 100)}
    run.gap_pct = 0
    if bits is None:
        bits = np.random.default_rng(seed).integers(0, 2, SLOT_TBS).astype(np.uint8)
    desc, _, _ = run.add_job(
        SLOT_TBS,
        crc_type=seg.CRC_24A,
        qm=8,
        layers=4,
        rv=rv,
        combine=1,
        g=SLOT_G,
        max_iter=8,
        et=seg.ET_OFF,
        offset=1,
        process=0,
        tb_bits=bits,
        ebn0=4.0,
    )
    if preload is None:
        # the prior is what an RV0 flush of the same slot leaves in memory
        run.preload_prior(desc, bits, ebn0=4.0)
    else:
        run.preload.data.update(preload)
    run.notes.append(f"slot target case, RV{rv} combined with the RV0 prior")
    return run, bits


def main():
    parser = argparse.ArgumentParser(description="Slot-target vectors, one directory per RV")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--rv", type=int, nargs="*", default=[0, 1, 2, 3])
    args = parser.parse_args()
    bits = preload = None
    for rv in args.rv:
        run, bits = build(args.seed, rv, bits, preload)
        preload = run.preload.data
        results = run.write(os.path.join(args.out, f"rv{rv}"))
        res = results[0]
        print(f"rv{rv}: status {res.status:02x} flags {res.flags:03x} blocks {len(res.reports)} failed {res.failed_blocks}")


if __name__ == "__main__":
    main()
