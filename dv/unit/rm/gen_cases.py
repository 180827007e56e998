#!/usr/bin/env python3

import argparse
import os
import sys

import numpy as np
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "../../model"))
from wz_model import rm, seg  # noqa: E402

CW_COLS = 68
MAX_LANES = 384
ROW_STREAMS = 8
QM_NAMES = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
END_NONE, END_PAYLOAD, END_ABORT = 0, 1, 2

# name, descriptor fields, blocks handed over before an end marker (None for
# the whole job), end cause, burst index answered with SLVERR (None for none),
# offset of OUT_ADDR within a 4 KB page
CASES = [
    ("bg1_z384_qm8_rv0", dict(tbs=24000, crc_type=0, bg2=0, qm=8, layers=1, rv=0, g=26784), None, 0, None, 0),
    ("bg1_z384_qm8_ten_blocks", dict(tbs=80056, crc_type=0, bg2=0, qm=8, layers=1, rv=0, g=89240), None, 0, None,
     0x0440),
    ("bg1_z384_qm6_rv1", dict(tbs=16008, crc_type=0, bg2=0, qm=6, layers=2, rv=1, g=18012), None, 0, None, 0x0F00),
    ("bg1_z64_qm4_rv2", dict(tbs=1360, crc_type=1, bg2=0, qm=4, layers=1, rv=2, g=2800), None, 0, None, 0x0FE0),
    ("bg2_z208_qm2_rv3", dict(tbs=2000, crc_type=1, bg2=1, qm=2, layers=1, rv=3, g=4200), None, 0, None, 0x0010),
    ("bg2_z288_qm1_odd_e", dict(tbs=8016, crc_type=0, bg2=1, qm=1, layers=1, rv=0, g=9001), None, 0, None, 0x0A30),
    ("bg1_z384_qm1_rv3", dict(tbs=24000, crc_type=0, bg2=0, qm=1, layers=3, rv=3, g=20001), None, 0, None, 0x0800),
    ("bg2_z28_qm6_repeat", dict(tbs=200, crc_type=1, bg2=1, qm=6, layers=1, rv=1, g=3600), None, 0, None, 0x0FF0),
    ("bg2_z2_qm2_filler", dict(tbs=8, crc_type=2, bg2=1, qm=2, layers=1, rv=0, g=300), None, 0, None, 0),
    ("bg2_z2_qm8_filler_rv2", dict(tbs=8, crc_type=2, bg2=1, qm=8, layers=1, rv=2, g=320), None, 0, None, 0x0100),
    ("bg2_z2_qm1_filler_rv3", dict(tbs=8, crc_type=2, bg2=1, qm=1, layers=1, rv=3, g=77), None, 0, None, 0),
    ("bg2_z2_qm1_tail_125", dict(tbs=8, crc_type=2, bg2=1, qm=1, layers=1, rv=1, g=253), None, 0, None, 0x0FE0),
    ("bg1_z384_qm8_lbrm_rv3", dict(tbs=16008, crc_type=0, bg2=0, qm=8, layers=1, rv=3, g=18000, lbrm=1, nref=19000),
     None, 0, None, 0x0400),
    ("bg2_z28_qm4_lbrm_repeat", dict(tbs=200, crc_type=1, bg2=1, qm=4, layers=1, rv=2, g=2000, lbrm=1, nref=300),
     None, 0, None, 0),
    ("bg1_z16_qm8", dict(tbs=320, crc_type=1, bg2=0, qm=8, layers=1, rv=0, g=3200), None, 0, None, 0),
    ("bg1_z16_qm2", dict(tbs=320, crc_type=1, bg2=0, qm=2, layers=1, rv=1, g=3200), None, 0, None, 0),
    ("bg1_z16_qm1", dict(tbs=320, crc_type=1, bg2=0, qm=1, layers=1, rv=0, g=3200), None, 0, None, 0),
    ("bg1_z8_qm8", dict(tbs=152, crc_type=1, bg2=0, qm=8, layers=1, rv=0, g=2400), None, 0, None, 0),
    ("bg2_z288_qm1_payload_err", dict(tbs=8016, crc_type=0, bg2=1, qm=1, layers=1, rv=0, g=9001), 1, END_PAYLOAD,
     None, 0x0200),
    ("bg2_z288_qm2_abort_first", dict(tbs=8016, crc_type=0, bg2=1, qm=2, layers=1, rv=1, g=9000), 0, END_ABORT,
     None, 0),
    ("bg2_z288_qm4_abort_two", dict(tbs=8016, crc_type=0, bg2=1, qm=4, layers=1, rv=2, g=9000), 2, END_ABORT,
     None, 0x0300),
    ("bg1_z64_qm4_write_err", dict(tbs=1360, crc_type=1, bg2=0, qm=4, layers=1, rv=0, g=2800), None, 0, 1, 0x0FC0),
    ("bg2_z28_qm6_write_err_first", dict(tbs=200, crc_type=1, bg2=1, qm=6, layers=1, rv=3, g=3606), None, 0, 0, 0),
    ("bg1_z384_qm8_abort_one", dict(tbs=24000, crc_type=0, bg2=0, qm=8, layers=1, rv=0, g=26784), 1, END_ABORT,
     None, 0x0FF0),
    # The block before the end marker fills 64 beats, four whole bursts, so the
    # marker arrives with every burst already issued.
    ("bg1_z384_qm4_abort_burst_edge", dict(tbs=8456, crc_type=0, bg2=0, qm=4, layers=1, rv=0, g=16384), 1,
     END_ABORT, None, 0),
]


def segment(fields):
    desc = seg.Descriptor(**fields)
    b, c, l_tb, l_cb, kp, kb, zc = seg.code_block_geometry(desc.tbs, desc.crc_type, desc.bg2)
    desc.zc = zc
    status, sg, _ = seg.validate(desc)
    if status != seg.ST_OK:
        raise SystemExit(f"descriptor rejected with status {status:#x}: {fields}")
    return sg


def row_starts(sg, e, qm):
    """Codeword column and lane of the first element of every interleaver row."""
    fs, fe = sg.filler_range()
    pos = rm.buffer_positions(e, sg.k0, sg.ncb, fs, fe)
    rows = []
    for r in range(ROW_STREAMS):
        if r < qm:
            p = int(pos[r * (e // qm)])
            rows.append((p // sg.zc + 2, p % sg.zc))
        else:
            rows.append((0, 0))
    return rows


def loop_rate_match(cw, sg, e, qm):
    """Per-bit walk written from the interface specification."""
    fs, fe = sg.filler_range()
    sel = []
    p = sg.k0
    while len(sel) < e:
        if not fs <= p < fe:
            sel.append(cw[2 * sg.zc + p])
        p = (p + 1) % sg.ncb
    rows = e // qm
    out = [0] * e
    for i in range(qm):
        for j in range(rows):
            out[i + j * qm] = sel[i * rows + j]
    return out


def pack_bytes(bits):
    nbytes = (len(bits) + 7) // 8
    data = bytearray(nbytes)
    for t, bit in enumerate(bits):
        if bit:
            data[t // 8] |= 0x80 >> (t % 8)
    return bytes(data)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", default="")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    jobs = []
    items = []
    names = []
    base = 0x10000
    cross = {"py3gpp": 0, "loop": 0}
    for name, fields, stop, cause, err_burst, page_offset in CASES:
        if args.only and name not in args.only.split(","):
            continue
        sg = segment(fields)
        qm = fields["qm"]
        e0, e1 = min(sg.e), max(sg.e)
        n_e0 = sum(1 for e in sg.e if e == e0) if e0 != e1 else sg.c
        blocks = sg.c if stop is None else stop
        job = len(jobs)
        bits = []
        codewords = []
        fs, fe = sg.filler_range()
        for r in range(sg.c):
            # Every lane is random, filler and lanes above Zc included, so a
            # read of the wrong position shows up in the output.
            cw = rng.integers(0, 2, size=CW_COLS * sg.zc, dtype=np.int64)
            codewords.append(cw)
            if r >= blocks:
                continue
            e = sg.e[r]
            out = rm.rate_match(cw[2 * sg.zc:2 * sg.zc + sg.ncb], e, qm, sg.k0, sg.ncb, fs, fe)
            if list(out) != loop_rate_match(cw, sg, e, qm):
                raise SystemExit(f"{name}: model and per-bit walk disagree on block {r}")
            cross["loop"] += 1
            bits.extend(int(b) for b in out)
        if not fields.get("lbrm") and fields["layers"] == 1 and stop is None:
            word = np.stack([cw[2 * sg.zc:2 * sg.zc + sg.n] for cw in codewords], axis=1).copy()
            word[fs:fe, :] = -1
            ref = nrRateMatchLDPC(word, fields["g"], fields["rv"], QM_NAMES[qm], 1)
            if list(ref.astype(int)) != bits:
                raise SystemExit(f"{name}: output differs from py3gpp nrRateMatchLDPC")
            cross["py3gpp"] += 1
        if stop is None and len(bits) != fields["g"]:
            raise SystemExit(f"{name}: {len(bits)} coded bits for G {fields['g']}")

        out_addr = base + page_offset
        data = pack_bytes(bits)
        base = (out_addr + len(data) + 0x2000) & ~0xFFF
        rows = {0: row_starts(sg, e0, qm), 1: row_starts(sg, e1, qm)}
        jobs.append(
            dict(
                slot=job % 4,
                bg2=fields["bg2"],
                qm=qm,
                zc=sg.zc,
                kp=sg.kp,
                k=sg.k,
                ncb=sg.ncb,
                e0=e0,
                e1=e1,
                n_e0=n_e0,
                g=fields["g"],
                out_addr=out_addr,
                nbytes=len(data),
                blocks=blocks,
                cause=cause if stop is not None else END_NONE,
                err_burst=-1 if err_burst is None else err_burst,
                rows=rows,
                data=data,
            )
        )
        names.append(name)
        for r in range(blocks):
            items.append(dict(job=job, blk=r, last=int(r == sg.c - 1), end=0, cause=0, cw=codewords[r], zc=sg.zc))
        if stop is not None:
            items.append(dict(job=job, blk=blocks, last=0, end=1, cause=cause, cw=None, zc=sg.zc))

    with open(os.path.join(args.out, "cases.txt"), "w") as f:
        f.write(f"{len(jobs)} {len(items)}\n")
        for j in jobs:
            f.write(
                f"{j['slot']} {j['bg2']} {j['qm']} {j['zc']} {j['kp']} {j['k']} {j['ncb']} {j['e0']} {j['e1']} "
                f"{j['n_e0']} {j['g']} {j['out_addr']:x} {j['nbytes']} {j['blocks']} {j['cause']} {j['err_burst']}\n"
            )
            for sel in (0, 1):
                f.write(" ".join(f"{c} {l}" for c, l in j["rows"][sel]) + "\n")
        for it in items:
            f.write(f"{it['job']} {it['blk']} {it['last']} {it['end']} {it['cause']}\n")
            if it["end"]:
                continue
            cw = it["cw"]
            zc = it["zc"]
            for col in range(CW_COLS):
                word = 0
                for lane in range(zc):
                    if cw[col * zc + lane]:
                        word |= 1 << lane
                # Lanes above Zc carry noise that must never be read.
                word |= int(rng.integers(0, 1 << 62)) << zc
                word &= (1 << MAX_LANES) - 1
                f.write(f"{word:096x}\n")
    with open(os.path.join(args.out, "expect.txt"), "w") as f:
        for j in jobs:
            f.write(f"{j['out_addr']:x} {j['nbytes']}\n")
            for b in j["data"]:
                f.write(f"{b:02x}\n")
    with open(os.path.join(args.out, "names.txt"), "w") as f:
        for n in names:
            f.write(n + "\n")
    print(f"{len(jobs)} jobs, {len(items)} hand-overs, {cross['loop']} blocks checked against the per-bit walk, "
          f"{cross['py3gpp']} jobs against py3gpp")


if __name__ == "__main__":
    main()
