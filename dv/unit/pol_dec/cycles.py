"""Cycles per decoded block from the measure run, by code, with the cases' names from the vector file."""

import re
import sys


def main():
    cases, log = sys.argv[1], sys.argv[2]
    names = {}
    with open(cases) as fh:
        for line in fh:
            found = re.match(r"# (\d+): (A \d+ E_UCI \d+) segment (\d), ([a-z]+)", line)
            if found:
                names[int(found.group(1))] = (found.group(2), found.group(4))
    rows = {}
    with open(log) as fh:
        for line in fh:
            found = re.match(r"measure case (\d+) log_n (\d+) k (\d+) cycles (\d+)$", line.strip())
            if found:
                case, log_n, k, cycles = (int(v) for v in found.groups())
                code = names.get(case, ("random", ""))[0]
                key = (1 << log_n, k, code)
                rows.setdefault(key, []).append(cycles)
    if not rows:
        print("cycles: no measure lines in", log)
        return 1
    print("cycles per block, hand-over to last output word (N, K, code: min to max over blocks)")
    for (n, k, code), values in sorted(rows.items()):
        print(f"cycles N {n} K {k} {code}: {min(values)} to {max(values)} over {len(values)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
