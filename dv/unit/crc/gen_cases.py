"""Random CRC streams for the wz_crc and wz_bitpack bench, checked against py3gpp."""

import argparse
import random
import sys

import numpy as np
from py3gpp import nrCRCEncode

WORD_W = 128
POLYS = {
    # select code: (py3gpp name, degree, generator without the leading term)
    0: ("24A", 24, 0x864CFB),
    1: ("24B", 24, 0x800063),
    2: ("16", 16, 0x1021),
}
EDGE_LENGTHS = [1, 2, 127, 128, 129, 255, 256, 257, 8448]


def bitwise_crc(bits, degree, poly):
    rem = 0
    top = 1 << (degree - 1)
    mask = (1 << degree) - 1
    for bit in bits:
        feedback = ((rem & top) != 0) ^ bit
        rem = (rem << 1) & mask
        if feedback:
            rem ^= poly
    return rem


def chunk_sizes(total, in_w, rng, style=None):
    style = style or rng.choice(["random", "random", "full", "small", "ones"])
    if style == "ones" and total > 600:
        style = "small"
    sizes = []
    left = total
    while left > 0:
        if style == "full":
            size = in_w
        elif style == "small":
            size = rng.randint(1, min(in_w, 9))
        elif style == "ones":
            size = 1
        else:
            size = rng.randint(1, in_w)
        size = min(size, left)
        sizes.append(size)
        left -= size
    return sizes


def write_stream(out, sel, bits, in_w, rng, fast=False):
    name, degree, poly = POLYS[sel]
    padded = bits + [0] * (-len(bits) % WORD_W)
    rem = bitwise_crc(padded, degree, poly)
    sizes = chunk_sizes(len(bits), in_w, rng, "full" if fast else None)
    out.write(f"S {sel} {len(sizes)} {int(rem == 0)} {rem:06x} {int(fast)}\n")
    pos = 0
    for i, size in enumerate(sizes):
        value = 0
        for j, bit in enumerate(bits[pos : pos + size]):
            value |= bit << j
        # Bits above the count are filled with noise, the packer must drop them.
        value |= rng.getrandbits(in_w) & ~((1 << size) - 1) & ((1 << in_w) - 1)
        out.write(f"C {size} {int(i == len(sizes) - 1)} {value:0{in_w // 4}x}\n")
        pos += size
    return rem


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--in-w", type=int, default=384)
    parser.add_argument("--messages", type=int, default=40)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    assert args.in_w % 4 == 0

    rng = random.Random(args.seed)
    lengths = EDGE_LENGTHS + [rng.randint(1, 8448) for _ in range(args.messages)]
    model_errors = 0
    streams = 0
    with open(args.out, "w") as out:
        for length in lengths:
            sel = rng.choice(list(POLYS))
            name, degree, poly = POLYS[sel]
            message = [rng.getrandbits(1) for _ in range(length)]

            # Cross-check the bitwise model against py3gpp on the parity bits
            coded = nrCRCEncode(np.array(message, dtype=int), name).flatten().tolist()
            parity = bitwise_crc(message, degree, poly)
            expected = [(parity >> (degree - 1 - i)) & 1 for i in range(degree)]
            if coded[:length] != message or coded[length:] != expected:
                print(f"model mismatch against py3gpp, CRC{name}, length {length}")
                model_errors += 1

            write_stream(out, sel, message, args.in_w, rng)
            if write_stream(out, sel, coded, args.in_w, rng) != 0:
                print(f"coded message has nonzero remainder, CRC{name}, length {length}")
                model_errors += 1
            flipped = list(coded)
            flipped[rng.randrange(len(flipped))] ^= 1
            if write_stream(out, sel, flipped, args.in_w, rng) == 0:
                print(f"flipped bit not detected by the model, CRC{name}, length {length}")
                model_errors += 1
            streams += 3

        # Full chunks without gaps or back-pressure, for the throughput check
        for _ in range(2):
            sel = rng.choice(list(POLYS))
            message = [rng.getrandbits(1) for _ in range(8448)]
            write_stream(out, sel, message, args.in_w, rng, fast=True)
            streams += 1
    print(f"{streams} streams written, {model_errors} model errors")
    return 1 if model_errors else 0


if __name__ == "__main__":
    sys.exit(main())
