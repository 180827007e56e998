"""UCI jobs, decoder words and expected payload bytes and done records for the wz_pol_out bench."""

import argparse
import random

A_MIN, A_MAX = 12, 1706
WORD_BITS = 32
UCI_SLOTS = 4
REGION = 0x2000
BASE = 0x1000_0000
RESP_SLVERR, RESP_DECERR = 2, 3


def crc_len(a):
    return 6 if a <= 19 else 11


def draw_a(rng):
    kind = rng.random()
    if kind < 0.25:
        return rng.randint(A_MIN, 19)
    if kind < 0.5:
        return rng.randint(20, 359)
    return rng.randint(360, A_MAX)


def segments(a, two_seg):
    """Payload slices and code bits per segment: filler, payload part, then L CRC bits."""
    if not two_seg:
        return [(0, a, 0)]
    half = a // 2
    filler = a % 2
    return [(0, half, filler), (half, a, 0)]


def payload_bytes(bits):
    """Bit t goes to byte t // 8, bit 7 - t % 8, and the unused low bits stay zero."""
    out = bytearray((len(bits) + 7) // 8)
    for t, bit in enumerate(bits):
        if bit:
            out[t // 8] |= 1 << (7 - t % 8)
    return bytes(out)


def make_job(rng, index, args):
    a = draw_a(rng)
    if a >= 1013:
        two_seg = True
    elif a >= 360:
        two_seg = rng.random() < 0.6
    else:
        two_seg = False
    if two_seg and rng.random() < 0.5 and a % 2 == 0:
        a += 1 if a < A_MAX else -1
    slot = index % UCI_SLOTS
    region = BASE + index * REGION
    if rng.random() < 0.3:
        addr = region + 0x1000 - 16 * rng.randint(1, 14)
    else:
        addr = region + 16 * rng.randint(1, 0x1D0)

    payload = [rng.getrandbits(1) for _ in range(a)]
    l_crc = crc_len(a)
    job = {"slot": slot, "idx": index & 0xFFFF, "a": a, "two_seg": int(two_seg),
           "filler": int(two_seg and a % 2 == 1), "addr": addr, "blocks": [], "stale": 0}

    written = []
    ended = False
    flags = {"dtx": [0, 0], "crc_fail": [0, 0], "metric": [0, 0], "mag": [0, 0],
             "llr_err": 0, "aborted": 0}
    segs = segments(a, two_seg)
    for seg, (lo, hi, filler) in enumerate(segs):
        last_seg = seg == len(segs) - 1
        draw = rng.random()
        if draw < args.p_dtx:
            kind = "dtx"
        elif draw < args.p_dtx + args.p_llr:
            kind = "llr_err"
        elif draw < args.p_dtx + args.p_llr + args.p_abort:
            kind = "aborted"
        else:
            kind = "decoded"
        metric = rng.getrandbits(12)
        mag = rng.getrandbits(24)
        crc_ok = int(rng.random() < 0.7)
        stop = kind in ("llr_err", "aborted")
        # A block that ends the job early may or may not carry the job's last flag.
        last = int(last_seg or (stop and rng.random() < 0.5))
        blk = {"seg": seg, "last": last, "dtx": int(kind == "dtx"),
               "llr_err": int(kind == "llr_err"), "aborted": int(kind == "aborted"),
               "decoded": int(kind == "decoded"), "crc_ok": crc_ok if kind == "decoded" else 0,
               "metric": metric, "mag": mag, "words": []}
        if kind == "decoded":
            code = [0] * filler + payload[lo:hi] + [rng.getrandbits(1) for _ in range(l_crc)]
            for w in range(0, len(code), WORD_BITS):
                part = code[w:w + WORD_BITS]
                value = sum(bit << i for i, bit in enumerate(part))
                # Bits above the count are noise that the unit must ignore.
                value |= rng.getrandbits(WORD_BITS) & ~((1 << len(part)) - 1)
                blk["words"].append((value, len(part), int(w + WORD_BITS >= len(code))))
        else:
            blk["words"].append((rng.getrandbits(WORD_BITS), 0, 1))
        job["blocks"].append(blk)

        if stop:
            flags["llr_err" if kind == "llr_err" else "aborted"] = 1
            ended = True
        else:
            flags["dtx"][seg] = int(kind == "dtx")
            flags["crc_fail"][seg] = int(kind == "decoded" and not crc_ok)
            flags["metric"][seg] = metric if kind == "decoded" else 0
            flags["mag"][seg] = mag
            written += payload[lo:hi] if kind == "decoded" else [0] * (hi - lo)
        if ended:
            # A further marker of the ended job, which the unit must drop.
            if not last_seg and rng.random() < 0.5:
                extra = dict(blk)
                extra.update(seg=1, last=1, words=[(rng.getrandbits(WORD_BITS), 0, 1)],
                             metric=rng.getrandbits(12), mag=rng.getrandbits(24))
                job["blocks"].append(extra)
                job["stale"] = 1
            break

    data = payload_bytes(written)
    faults = []
    if data and rng.random() < args.p_fault:
        for _ in range(rng.choice([1, 1, 2])):
            faults.append((addr + rng.randrange(len(data)), rng.choice([RESP_SLVERR, RESP_DECERR])))
    job["faults"] = faults
    job["exp"] = {"bits": len(written), "out_err": int(bool(faults)), "bytes": data, **flags}
    return job


def write_cases(jobs, path):
    with open(path, "w") as out:
        out.write(f"jobs {len(jobs)}\n")
        for job in jobs:
            out.write(f"job {job['slot']} {job['idx']} {job['a']} {job['two_seg']} "
                      f"{job['filler']} {job['addr']:x} {len(job['blocks'])} "
                      f"{len(job['faults'])}\n")
            for addr, resp in job["faults"]:
                out.write(f"fault {addr:x} {resp}\n")
            for blk in job["blocks"]:
                out.write(f"blk {blk['seg']} {blk['last']} {blk['dtx']} {blk['llr_err']} "
                          f"{blk['aborted']} {blk['decoded']} {blk['crc_ok']} {blk['metric']} "
                          f"{blk['mag']:x} {len(blk['words'])}\n")
                for value, count, last in blk["words"]:
                    out.write(f"word {value:x} {count} {last}\n")
            exp = job["exp"]
            crc_fail = exp["crc_fail"][0] | exp["crc_fail"][1] << 1
            dtx = exp["dtx"][0] | exp["dtx"][1] << 1
            hexbytes = exp["bytes"].hex() if exp["bytes"] else "-"
            out.write(f"exp {exp['bits']} {crc_fail} {dtx} {exp['llr_err']} {exp['aborted']} "
                      f"{exp['out_err']} {exp['metric'][0]} {exp['metric'][1]} "
                      f"{exp['mag'][0]:x} {exp['mag'][1]:x} {len(exp['bytes'])} {hexbytes}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=400)
    parser.add_argument("--p-dtx", type=float, default=0.15)
    parser.add_argument("--p-llr", type=float, default=0.08)
    parser.add_argument("--p-abort", type=float, default=0.07)
    parser.add_argument("--p-fault", type=float, default=0.15)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    jobs = [make_job(rng, index, args) for index in range(args.jobs)]
    write_cases(jobs, args.out)

    counts = {"two_seg": 0, "odd_two": 0, "dtx": 0, "early": 0, "faults": 0, "no_bits": 0,
              "cross_4k": 0, "stale": 0}
    for job in jobs:
        exp = job["exp"]
        counts["two_seg"] += job["two_seg"]
        counts["odd_two"] += job["filler"]
        counts["dtx"] += int(any(exp["dtx"]))
        counts["early"] += exp["llr_err"] | exp["aborted"]
        counts["faults"] += exp["out_err"]
        counts["no_bits"] += int(exp["bits"] == 0)
        end = job["addr"] + len(exp["bytes"]) - 1
        counts["cross_4k"] += int(bool(exp["bytes"]) and end // 4096 != job["addr"] // 4096)
        counts["stale"] += job["stale"]
    print(f"{len(jobs)} jobs: " + ", ".join(f"{k} {v}" for k, v in counts.items()))


if __name__ == "__main__":
    main()
