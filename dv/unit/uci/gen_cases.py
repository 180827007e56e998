#!/usr/bin/env python3
"""UCI subsystem cases: descriptors and LLR bytes in memory, with the model's payloads and completions."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from wz_model import uci, uci_job  # noqa: E402

RING_LOG2 = 3
DESC_BASE = 0x0000_0001_0000
CMPL_BASE = 0x0000_0001_0800
LLR_BASE = 0x0000_0010_0000
LLR_STRIDE = 0x4000
PAYLOAD_BASE = 0x0000_0020_0000
PAYLOAD_STRIDE = 0x1000
DTX_THRESHOLD = 6
SNR_DB = 2.0  # Es/N0, a mean LLR magnitude near 25, well above the threshold
TRIES = 200

# (label, A, E_UCI, LLR kind, batch). Batch 0 runs alone on an idle path, and
# batch 1 is posted with one doorbell, more jobs than slots.
PLAN = (
    ("A 19 E 8192, E_r 8192, 32 repetitions, n_PC^wm", 19, 8192, "clean", 0),
    ("A 361 E 1100, C 2 with filler", 361, 1100, "clean", 1),
    ("A 64 E 2048, weak LLRs, DTX by the threshold", 64, 2048, "weak", 1),
    ("A 100 E 400, noise, CRC failure", 100, 400, "crc_fail", 1),
    ("A 12 E 24, N 32, parity checks, CRC6", 12, 24, "clean", 1),
    ("A 200 E 700, N 1024, puncturing", 200, 700, "clean", 1),
)

# Cases the bench must see each set reach
REACH = (
    "K_N32",
    "K_N1024",
    "K_REPEAT",
    "K_PUNCTURE",
    "K_SHORTEN",
    "K_SEG1",
    "K_FILLER",
    "K_PC",
    "K_PC_WM",
    "K_E_8192",
    "K_CRC6",
    "K_DTX_THRESHOLD",
    "K_CRC_FAIL",
    "K_ACC_OVER",
)
ERROR_REACH = ("K_LLR_ERR", "K_ABORTED", "K_OUT_ERR", "K_DTX_ZERO")

# The error set, one batch: (label, A, E_UCI, LLR kind, events). Job 0's LLR
# reads are held until the abort of job 1 is found, so job 1 is still queued.
ERROR_PLAN = (
    ("A 400 E 4096, read error in segment 1", 400, 4096, "clean", {"llr_error_beats": (138,)}),
    ("A 20 E 1024, aborted while queued", 20, 1024, "clean", {"abort_before": 0}),
    ("A 64 E 2048, payload write error", 64, 2048, "clean", {"out_error_beats": (0,)}),
    ("A 20 E 1024, every LLR zero, DTX", 20, 1024, "zero", {}),
)


def llr_bytes(code, kind, rng):
    """LLR bytes of every segment, and the payload they carry."""
    a_bits = rng.integers(0, 2, code.a).astype(np.uint8)
    coded = uci.encode_job(a_bits, code)
    if kind == "zero":
        data = np.zeros(len(coded), dtype=np.int64)
    elif kind == "weak":
        data = rng.integers(-3, 4, len(coded))
    elif kind == "crc_fail":
        data = rng.integers(-128, 128, len(coded))
    else:
        data, _ = uci.channel_bytes(coded, SNR_DB, rng)
    return (np.asarray(data, dtype=np.int64) & 0xFF).astype(np.uint8), a_bits


def make_job(index, label, a, e_uci, kind, rng, events=None):
    status, code = uci.validate(a, e_uci)
    if status != uci.ST_OK:
        raise ValueError(f"{label}: rejected with {status:#x}")
    desc = uci_job.UciDescriptor(
        tag=0x5A00 + index,
        a=a,
        e_uci=e_uci,
        llr_addr=LLR_BASE + index * LLR_STRIDE,
        payload_addr=PAYLOAD_BASE + index * PAYLOAD_STRIDE,
        cookie=int(rng.integers(0, 1 << 63)) | (index << 56),
    )
    # Noise is drawn again until the model reports a CRC failure, and a clean
    # job must decode to the payload it carries.
    events = uci_job.UciEvents(**(events or {}))
    for _ in range(TRIES):
        data, a_bits = llr_bytes(code, kind, rng)
        res = uci_job.run_job(index, desc, data, DTX_THRESHOLD, events)
        if events.llr_error_beats and res.status == uci.ST_UCI_LLR_ERR:
            break
        if events.abort_before is not None and res.status == uci.ST_ABORTED:
            break
        if events.out_error_beats and res.status == uci.ST_OUTPUT_ERR:
            break
        if kind == "zero" and res.status == uci.ST_UCI_DTX and res.mag_sums[0] == 0:
            break
        if kind == "crc_fail" and res.status == uci.ST_UCI_CRC_FAIL:
            break
        if kind == "weak" and res.status == uci.ST_UCI_DTX and res.mag_sums[0] != 0:
            break
        if kind == "clean" and res.status == uci.ST_OK and np.array_equal(res.payload_bits, a_bits):
            break
    else:
        raise RuntimeError(f"{label}: no draw gave the planned outcome in {TRIES} tries")
    return desc, data, res


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True, help="directory for cases.txt and mem.txt")
    parser.add_argument("--errors", action="store_true", help="the set of read, write and abort errors")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    totals = {"rejected": 0, "blocks": 0, "crc_fail": 0, "dtx": 0}
    irq = 0
    with open(os.path.join(args.out, "cases.txt"), "w") as cases, open(
        os.path.join(args.out, "mem.txt"), "w"
    ) as mem:
        cases.write("# ring log2 desc_base cmpl_base dtx_threshold\n")
        cases.write(f"ring {RING_LOG2} {DESC_BASE:x} {CMPL_BASE:x} {DTX_THRESHOLD}\n")
        cases.write("# job index batch llr_addr llr_bytes llr_beats payload_addr record payload\n")
        plan = [(label, a, e, kind, 0, events) for label, a, e, kind, events in ERROR_PLAN]
        if not args.errors:
            plan = [(label, a, e, kind, batch, {}) for label, a, e, kind, batch in PLAN]
        for index, (label, a, e_uci, kind, batch, events) in enumerate(plan):
            desc, data, res = make_job(index, label, a, e_uci, kind, rng, events)
            desc_addr = DESC_BASE + 64 * (index % (1 << RING_LOG2))
            mem.write(f"{desc_addr:x} {desc.pack().hex()}\n")
            for offset in range(0, len(data), 64):
                mem.write(f"{desc.llr_addr + offset:x} {data[offset:offset + 64].tobytes().hex()}\n")
            payload = res.payload.hex() if res.payload else "-"
            cases.write(f"# {index}: {label}, status {res.status:#04x}, W {res.bits_written}\n")
            cases.write(
                f"job {index} {batch} {desc.llr_addr:x} {len(data)} {res.llr_beats} "
                f"{desc.payload_addr:x} {res.record.hex()} {payload}\n"
            )
            for beat in events.get("llr_error_beats", ()):
                cases.write(f"llr_fault {index} {beat}\n")
            for beat in events.get("out_error_beats", ()):
                cases.write(f"out_fault {index} {beat}\n")
            if events.get("abort_before") is not None:
                cases.write(f"abort {index} {index - 1}\n")
            for key in totals:
                totals[key] += res.counted[key]
            irq |= res.irq
            print(f"job {index}: {label}: status {res.status:#04x}, metrics {res.metrics}, mag {res.mag_sums}")
        cases.write(f"reach {' '.join(ERROR_REACH if args.errors else REACH)}\n")
        cases.write("# end done rejected blocks crc_fail dtx irq_status\n")
        cases.write(
            f"end {len(plan)} {totals['rejected']} {totals['blocks']} {totals['crc_fail']} {totals['dtx']} {irq:x}\n"
        )
    print(f"{len(plan)} jobs, {totals['blocks']} segments decoded")


if __name__ == "__main__":
    main()
