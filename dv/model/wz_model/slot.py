import argparse
import os

import numpy as np

from . import gen_dl, gen_top, seg

SLOT_TBS = 1179864
SLOT_G = 1257984

# Downlink slot: 273 PRBs, 12 symbols, 4 layers, 256-QAM, BG1 MCS 27, RV0
DL_SLOT_TBS = 1179864
DL_SLOT_G = 1257984

# QPSK at code rate 0.1 on the same slot geometry, so E is about three
# times the buffer length and every block repeats.
LOW_RATE_TBS = 31432
LOW_RATE_G = 273 * 12 * 12 * 4 * 2

# Downlink cases: alone, beside the uplink RV2 combine case and beside RV2 flush
DOWNLINK_CASES = ("dl", "dl_rv2", "dl_rv2_flush")


def build(seed, rv, bits=None, preload=None, flush=False):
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
        combine=0 if flush else 1,
        g=SLOT_G,
        max_iter=8,
        et=seg.ET_OFF,
        offset=1,
        process=0,
        tb_bits=bits,
        ebn0=4.0,
    )
    if flush:
        # a first transmission at any RV, with no prior in memory
        run.notes.append(f"slot target case, RV{rv} flush")
        return run, bits
    if preload is None:
        # the prior is what an RV0 flush of the same slot leaves in memory
        run.preload_prior(desc, bits, ebn0=4.0)
    else:
        run.preload.data.update(preload)
    run.notes.append(f"slot target case, RV{rv} combined with the RV0 prior")
    return run, bits


def build_low_rate(seed):
    run = gen_top.TopRun(seed)
    run.latency = {"sys": (100, 100), "harq": (100, 100)}
    run.gap_pct = 0
    bits = np.random.default_rng(seed).integers(0, 2, LOW_RATE_TBS).astype(np.uint8)
    run.add_job(
        LOW_RATE_TBS,
        crc_type=seg.CRC_24A,
        qm=2,
        layers=4,
        rv=0,
        combine=0,
        g=LOW_RATE_G,
        max_iter=8,
        et=seg.ET_OFF,
        offset=1,
        process=0,
        tb_bits=bits,
        ebn0=4.0,
    )
    run.notes.append("low-rate slot case, QPSK at code rate 0.1 with repetition, flush")
    return run


def build_downlink(seed, uplink=None):
    """The downlink slot job, alone or beside an uplink run."""
    if uplink is None:
        uplink = gen_top.TopRun(seed)
        uplink.latency = {"sys": (100, 100), "harq": (100, 100)}
        uplink.gap_pct = 0
    run = gen_dl.DlRun(seed, uplink=uplink)
    desc = run.add_job(DL_SLOT_TBS, crc_type=seg.CRC_24A, qm=8, layers=4, rv=0, g=DL_SLOT_G)
    _, sg, _ = gen_dl.dl.validate(desc)
    assert sg.c == 141 and sorted(set(sg.e)) == [8896, 8928]
    run.notes.append("downlink slot target case, RV0")
    return run


def main():
    parser = argparse.ArgumentParser(description="Slot-target vectors, one directory per case")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--rv", type=int, nargs="*", default=[0, 1, 2, 3], help="combine cases")
    parser.add_argument("--flush-rv", type=int, nargs="*", default=[], help="flush cases, without a prior")
    parser.add_argument("--no-low-rate", action="store_true", help="skip the low-rate QPSK case")
    parser.add_argument("--downlink", nargs="*", choices=DOWNLINK_CASES, default=[], help="downlink cases")
    args = parser.parse_args()
    bits = preload = None
    for rv in args.rv:
        run, bits = build(args.seed, rv, bits, preload)
        preload = run.preload.data
        results = run.write(os.path.join(args.out, f"rv{rv}"))
        res = results[0]
        print(f"rv{rv}: status {res.status:02x} flags {res.flags:03x} blocks {len(res.reports)} failed {res.failed_blocks}")
    for rv in args.flush_rv:
        run, bits = build(args.seed, rv, bits, flush=True)
        res = run.write(os.path.join(args.out, f"rv{rv}_flush"))[0]
        print(
            f"rv{rv}_flush: status {res.status:02x} flags {res.flags:03x} blocks {len(res.reports)} "
            f"failed {res.failed_blocks}"
        )
    for name in args.downlink:
        beside = None
        if name == "dl_rv2":
            beside, _ = build(args.seed, 2, bits, preload)
        elif name == "dl_rv2_flush":
            beside, _ = build(args.seed, 2, bits, flush=True)
        res = build_downlink(args.seed, beside).write(os.path.join(args.out, name))[0]
        print(f"{name}: downlink status {res.status:02x} blocks {res.blocks_written}")
    if not args.no_low_rate:
        res = build_low_rate(args.seed).write(os.path.join(args.out, "low_rate"))[0]
        print(f"low_rate: status {res.status:02x} flags {res.flags:03x} blocks {len(res.reports)} failed {res.failed_blocks}")


if __name__ == "__main__":
    main()
