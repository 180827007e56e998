import argparse
import os

from . import gen_uci, slot

LATENCY = {"sys": (100, 100), "harq": (100, 100)}

# Latency cases: name, A, E_UCI
LATENCY_CASES = (
    ("uci_ack", 20, 1024),
    ("uci_ack12", 12, 256),
    ("uci_max", 1706, 16384),
)

# UCI slot: eight UEs, each with HARQ-ACK, CSI part 1 and CSI part 2
SLOT_UES = 8
HARQ_ACK = (20, 1024)
CSI_PART1 = (64, 2048)
CSI_PART2 = (400, 4096)
CSI_PART2_DELAY = 500
SLOT_RING_LOG2 = 5


def build_latency(seed, a, e_uci):
    run = gen_uci.UciRun(seed)
    run.top.latency = dict(LATENCY)
    run.top.gap_pct = 0
    run.add_job(a, e_uci)
    run.notes.append(f"UCI latency case, A {a} E_UCI {e_uci}, path idle")
    return run


def build_slot(seed, flush=False):
    """The UCI slot beside the uplink RV2 slot, combined or flushed, and the downlink slot.
    The HARQ-ACK and CSI part 1 jobs of every UE are rung at once. CSI part 2 of UE u is
    descriptor 16 + u, rung CSI_PART2_DELAY cycles after the completion of the UE's CSI
    part 1."""
    if flush:
        uplink, _ = slot.build(seed, 2, flush=True)
    else:
        first, bits = slot.build(seed, 0)
        uplink, _ = slot.build(seed, 2, bits, first.preload.data)
    run = gen_uci.UciRun(seed, ring_log2=SLOT_RING_LOG2)
    run.top = uplink
    run.downlink = slot.build_downlink(seed, uplink)
    for ue in range(SLOT_UES):
        run.add_job(*HARQ_ACK, label=f"UE {ue} HARQ-ACK")
        run.add_job(*CSI_PART1, label=f"UE {ue} CSI part 1")
    for ue in range(SLOT_UES):
        run.add_job(*CSI_PART2, label=f"UE {ue} CSI part 2")
    run.submits = [(2 * SLOT_UES + ue, 2 * ue + 1, CSI_PART2_DELAY) for ue in range(SLOT_UES)]
    mode = "flush" if flush else "combine"
    run.notes.append(f"UCI slot of 24 jobs beside the uplink RV2 {mode} slot and the downlink slot")
    return run


def write(run, out):
    os.makedirs(out, exist_ok=True)
    results = run.write(out)
    with open(os.path.join(out, "config.txt"), "a", encoding="ascii") as handle:
        for job, after, delay in getattr(run, "submits", []):
            handle.write(f"uci_submit {job} {after} {delay}\n")
    return results


def main():
    parser = argparse.ArgumentParser(description="UCI latency and slot vectors, one directory per case")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument(
        "--cases", nargs="*", default=[name for name, _, _ in LATENCY_CASES] + ["uci_slot", "uci_slot_flush"]
    )
    args = parser.parse_args()
    for name, a, e_uci in LATENCY_CASES:
        if name in args.cases:
            res = write(build_latency(args.seed, a, e_uci), os.path.join(args.out, name))[0]
            print(f"{name}: A {a} E_UCI {e_uci} status {res.status:02x} C {res.c_field}")
    for name, flush in (("uci_slot", False), ("uci_slot_flush", True)):
        if name in args.cases:
            results = write(build_slot(args.seed, flush), os.path.join(args.out, name))
            statuses = sorted({f"{res.status:02x}" for res in results})
            print(f"{name}: {len(results)} UCI jobs, statuses {' '.join(statuses)}")


if __name__ == "__main__":
    main()
