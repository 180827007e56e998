import argparse
import sys

import numpy as np

from . import ldpc, rm, scramble, seg, tables, tx

CASES = {
    "a": dict(tbs=160, g=1780, max_iter=17),
    "b": dict(tbs=48, g=1048, max_iter=23),
}

# Blocks found by main() and kept by the generator: block seed, Eb/N0 in dB, LLR amplitude
BLOCKS = {
    "a": (3054, 2.4, 56.0),
    "b": (261, 1.0, 24.0),
}


def descriptor(tbs, g, max_iter):
    """One BG2 CRC16 block at QM 2, one layer, RV0, ET CRC, OFFSET 1 and DESCR_OFF 1."""
    zc = seg.code_block_geometry(tbs, seg.CRC_16, 1)[6]
    return seg.Descriptor(
        crc_type=seg.CRC_16,
        bg2=1,
        rv=0,
        qm=2,
        layers=1,
        descr_off=1,
        zc=zc,
        max_iter=max_iter,
        et_mode=seg.ET_CRC,
        offset=1,
        tbs=tbs,
        g=g,
    )


def channel(desc, seed, ebn0, amplitude):
    """Transport block bits and noisy LLRs of the block, drawn from its own seed."""
    _, sg, _ = seg.validate(desc, tables.MAX_LANES)
    rng = np.random.default_rng(seed)
    tb_bits = rng.integers(0, 2, desc.tbs).astype(np.uint8)
    block = tx.code_blocks(tb_bits, desc.crc_type, sg)[0]
    bits = tx.transmit_block(block, desc.bg2, sg, sg.e[0], desc.qm)
    sigma = tx.sigma_for(amplitude, sg.b / desc.g, ebn0)
    return tb_bits, tx.noisy_llrs(bits, amplitude, sigma, rng)


def decode(desc, llrs, filler_zero=True):
    _, sg, _ = seg.validate(desc, tables.MAX_LANES)
    fs, fe = sg.filler_range()
    received = np.ones(len(llrs), dtype=bool)
    conditioned = scramble.condition(llrs, desc.c_init, received, not desc.descr_off)
    soft, touched = rm.recover(conditioned, np.zeros(sg.ncb, dtype=np.int32), desc.qm, sg.k0, sg.ncb, fs, fe, sg.zc)
    return ldpc.decode(
        soft, touched, desc.bg2, sg.zc, sg.kp, sg.k, sg.ncb, desc.max_iter, desc.et_mode, desc.offset, sg.cb_crc_sel,
        filler_zero,
    )


def outcomes(case, seed, ebn0, amplitude):
    """Transport block bits and the decodes with filler decisions 0 and with their signs."""
    desc = descriptor(**CASES[case])
    tb_bits, llrs = channel(desc, seed, ebn0, amplitude)
    return tb_bits, decode(desc, llrs), decode(desc, llrs, filler_zero=False)


def fits(case, tb_bits, specified, sign):
    """Case a decodes the transport block in about nine iterations while filler signs fail every
    check. Case b drives a filler posterior below zero, decodes the transport block and passes
    after another iteration count with signs. A CRC that passes on wrong bits does not count."""
    if not (specified.crc_ok and np.array_equal(specified.hard[: len(tb_bits)], tb_bits)):
        return False
    if case == "a":
        return 8 <= specified.iterations <= 10 and not sign.crc_ok
    return sign.crc_ok and specified.filler_min < 0 and specified.iterations != sign.iterations


def decodes(case, seed, ebn0, amplitude):
    tb_bits, specified, _ = outcomes(case, seed, ebn0, amplitude)
    return specified.crc_ok and np.array_equal(specified.hard[: len(tb_bits)], tb_bits)


def main():
    # Blocks that fit sit just above the Eb/N0 where a block starts to decode, so for every
    # seed and amplitude the search finds that point on a coarse grid and scans below it.
    parser = argparse.ArgumentParser(description="Search blocks for the filler tests")
    parser.add_argument("--case", choices=sorted(CASES), required=True)
    parser.add_argument("--amplitude", type=float, nargs="+", default=[24.0, 32.0, 40.0, 56.0])
    parser.add_argument("--first-seed", type=int, default=0)
    parser.add_argument("--seeds", type=int, default=1000)
    parser.add_argument("--hits", type=int, default=1)
    args = parser.parse_args()
    found = 0
    for seed in range(args.first_seed, args.first_seed + args.seeds):
        for amplitude in args.amplitude:
            edge = next((e for e in np.arange(-1.0, 2.51, 0.25) if decodes(args.case, seed, e, amplitude)), None)
            if edge is None:
                continue
            for ebn0 in np.round(np.arange(edge - 0.25, edge + 0.001, 0.0125), 4):
                tb_bits, specified, sign = outcomes(args.case, seed, float(ebn0), amplitude)
                if not fits(args.case, tb_bits, specified, sign):
                    continue
                print(
                    f"seed {seed} ebn0 {ebn0} amplitude {amplitude}: filler 0 iterations {specified.iterations}, "
                    f"lowest filler {specified.filler_min}, filler sign crc {sign.crc_ok} iterations {sign.iterations}"
                )
                found += 1
                if found >= args.hits:
                    return 0
    return 0 if found else 1


if __name__ == "__main__":
    sys.exit(main())
