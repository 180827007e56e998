"""Jobs, payloads and expected codewords for the downlink encoder bench, from the Python model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from wz_model import crc, ldpc, rm, seg, tx  # noqa: E402

LANES = 384
BEAT_BITS = 128
END_PAYLOAD, END_ABORT = 1, 2

# name, bg2, crc type, TBS, Qm, G, RV, error beat or None, abort block or None,
# cycles rate matching holds each buffer (0 for a random hold of up to 40)
CASES = [
    ("bg2_z2_none", 1, seg.CRC_NONE, 8, 2, 24, 0, None, None, 0),
    ("bg2_z2_none_rv3", 1, seg.CRC_NONE, 8, 2, 60, 3, None, None, 0),
    ("bg2_crc16", 1, seg.CRC_16, 1000, 4, 2400, 0, None, None, 0),
    ("bg2_crc16_all_rows", 1, seg.CRC_16, 1000, 2, 12000, 2, None, None, 0),
    ("bg1_crc24a_c1", 0, seg.CRC_24A, 4000, 6, 9000, 0, None, None, 0),
    ("bg1_crc16_c1", 0, seg.CRC_16, 200, 2, 800, 1, None, None, 0),
    ("bg2_c2", 1, seg.CRC_24A, 5000, 2, 6000, 0, None, None, 0),
    ("bg1_c3_rv0", 0, seg.CRC_24A, 24000, 8, 36000, 0, None, None, 0),
    ("bg1_c3_all_rows", 0, seg.CRC_24A, 24000, 2, 3 * 27000, 3, None, None, 0),
    ("bg1_c3_slverr", 0, seg.CRC_24A, 24000, 8, 36000, 0, "straddle", None, 0),
    ("bg1_c3_abort", 0, seg.CRC_24A, 24000, 8, 36000, 0, None, 2, 0),
    ("bg1_c3_abort_first", 0, seg.CRC_24A, 24000, 8, 36000, 0, None, 0, 0),
    ("bg1_c8_slot", 0, seg.CRC_24A, 67176, 8, 8 * 8928, 0, None, None, 558),
    ("bg2_c6_abort_readahead", 1, seg.CRC_24A, 19992, 2, 24000, 0, ("block", 4), 3, 600),
    ("bg1_c8_err_late", 0, seg.CRC_24A, 67176, 8, 8 * 8928, 0, ("block", 5), None, 558),
]


def hex_word(bits, width):
    data = np.zeros(width, dtype=np.uint8)
    data[: len(bits)] = bits
    return np.packbits(data, bitorder="little")[::-1].tobytes().hex()


def beat_words(payload_bytes):
    """128-bit AXI data words, byte 0 of each beat in the low byte."""
    padded = payload_bytes + bytes((-len(payload_bytes)) % 16)
    return [padded[i : i + 16][::-1].hex() for i in range(0, len(padded), 16)]


def block_beats(sg, tbs, r):
    """First and last payload beat holding bits of block r."""
    if sg.c == 1:
        return 0, (tbs - 1) // BEAT_BITS
    part = sg.kp - sg.l_cb
    start = r * part
    end = min((r + 1) * part, tbs)  # the TB CRC is not payload
    return start // BEAT_BITS, (end - 1) // BEAT_BITS


def columns_read(sg, e):
    fs, fe = sg.filler_range()
    last = int(rm.buffer_positions(e, sg.k0, sg.ncb, fs, fe).max())
    return 2 + last // sg.zc + 1


def make_case(index, spec, rng, out):
    name, bg2, crc_type, tbs, qm, g, rv, err, abort, hold = spec
    desc = seg.Descriptor(tag=index, crc_type=crc_type, bg2=bg2, rv=rv, qm=qm, layers=1, tbs=tbs, g=g)
    desc.zc = seg.code_block_geometry(tbs, crc_type, bool(bg2))[6]
    status, sg, _ = seg.validate(desc)
    assert status == seg.ST_OK, (name, hex(status))

    tb_bits = rng.integers(0, 2, tbs, dtype=np.uint8)
    payload = bytes(np.packbits(tb_bits).tobytes())
    beats = beat_words(payload)
    blocks = tx.code_blocks(tb_bits, crc_type, sg)

    # reference check of the attached CRCs against the model's own CRC
    if sg.c > 1:
        assert crc.remainder(blocks[0][: sg.kp], "24B") == 0

    err_beat = -1
    if err == "straddle":
        part = sg.kp - sg.l_cb
        err_beat = (2 * part) // BEAT_BITS
        assert (2 * part) % BEAT_BITS, "error beat must hold the end of block 1 and the start of block 2"
    elif err is not None:
        # a beat that carries bits of the named block only
        err_beat = block_beats(sg, tbs, err[1])[0] + 1
        assert err_beat < block_beats(sg, tbs, err[1])[1]
    stop = sg.c
    cause = 0
    if err_beat >= 0:
        stop = next(r for r in range(sg.c) if block_beats(sg, tbs, r)[0] <= err_beat <= block_beats(sg, tbs, r)[1])
        cause = END_PAYLOAD
    if abort is not None and abort < stop:
        # the abort is taken at the start of its block, and a failed beat
        # of a later block is dropped with the rest of the read
        stop, cause = abort, END_ABORT
    elif abort is not None:
        assert stop < abort, "the failed block and the abort block must differ"

    slot = index % 4
    n_e0 = sum(1 for e in sg.e if e == sg.e[0]) if len(set(sg.e)) > 1 else sg.c
    e0, e1 = sg.e[0], sg.e[-1]
    addr = 0x10000 * (index + 1) + 0x1000 - 16 * 37  # bursts must split at the 4 KB boundary
    items = stop + (1 if cause else 0)
    out.write(
        f"case {index} {slot} {bg2} {sg.zc} {sg.ils} {tbs} {crc_type} {sg.c} {sg.kp} {sg.k} {sg.l_cb} "
        f"{sg.ncb} {sg.k0} {e0} {e1} {n_e0} {addr:x} {len(beats)} {err_beat} "
        f"{-1 if abort is None else abort} {items} {hold} {name}\n"
    )
    for word in beats:
        out.write(word + "\n")
    for r in range(stop):
        cw = ldpc.encode(blocks[r], bool(bg2), sg.zc)
        ncols = columns_read(sg, sg.e[r])
        out.write(f"blk {r} {int(r == sg.c - 1)} {ncols}\n")
        for col in range(ncols):
            out.write(hex_word(cw[col], LANES) + "\n")
    if cause:
        out.write(f"end {stop} {cause}\n")
    return name, sg.c, stop, cause


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    with open(args.out, "w", encoding="ascii") as out:
        out.write(f"cases {len(CASES)}\n")
        for index, spec in enumerate(CASES):
            name, c, stop, cause = make_case(index, spec, rng, out)
            print(f"{name}: C={c}, blocks expected {stop}, end cause {cause}")


if __name__ == "__main__":
    main()
