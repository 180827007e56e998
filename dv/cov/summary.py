"""Per-file line and branch coverage of rtl/ from Verilator coverage.dat files."""

import argparse
import collections
import re
import sys

RTL_PREFIX = "rtl/"


def parse_ranges(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    exclusions = collections.defaultdict(list)
    pattern = re.compile(r"^(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)$")
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                sys.exit(f"{path}:{number}: expected FILE FIRST[-LAST] REASON")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            exclusions[match.group(1)].append((first, last))
    return exclusions


def read_points(paths):
    """Sum every point over instances and runs, keyed by file, line, column and kind."""
    points = collections.Counter()
    spans = {}
    for path in paths:
        with open(path, "rb") as handle:
            for raw in handle:
                text = raw.decode("latin1")
                if not text.startswith("C '"):
                    continue
                key, count = text[3:].rstrip("\n").rsplit("' ", 1)
                fields = {}
                for item in key.split("\x01"):
                    if "\x02" in item:
                        name, value = item.split("\x02", 1)
                        fields[name] = value
                page = fields.get("page", "").split("/")[0]
                ident = (fields["f"], int(fields["l"]), fields.get("n", ""), page, fields.get("o", ""))
                points[ident] += int(count)
                spans.setdefault(ident, fields.get("S", fields["l"]))
    return points, spans


def excluded(exclusions, file, line):
    return any(first <= line <= last for first, last in exclusions.get(file, ()))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--summary", required=True)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions)
    points, spans = read_points(args.data)

    # LINES AND BRANCHES PER FILE
    line_hits = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    covers = {}
    for ident, count in points.items():
        file, line, _, page, kind = ident
        if page == "v_user" and file.startswith("dv/cov/"):
            covers[kind] = covers.get(kind, 0) + count
        if not file.startswith(RTL_PREFIX):
            continue
        if page == "v_line":
            for covered_line in parse_ranges(spans[ident]):
                if not excluded(exclusions, file, covered_line):
                    hits = line_hits[file]
                    hits[covered_line] = hits.get(covered_line, 0) + count
        # Case arms are recorded as line points, if/else and ?: as branch points.
        if page == "v_branch" or (page == "v_line" and kind == "case"):
            if not excluded(exclusions, file, line):
                branches[file][ident] = count

    # Exclusions that match no point are stale and must be removed.
    stale = []
    for file, ranges in exclusions.items():
        for first, last in ranges:
            if not any(
                ident[0] == file and any(first <= l <= last for l in parse_ranges(spans[ident]))
                for ident in points
            ):
                stale.append(f"{file} {first}-{last}")

    # TABLE
    rows = []
    totals = [0, 0, 0, 0]
    uncovered = []
    for file in sorted(set(line_hits) | set(branches)):
        lines = line_hits[file]
        arms = branches[file]
        counts = [
            sum(1 for c in lines.values() if c),
            len(lines),
            sum(1 for c in arms.values() if c),
            len(arms),
        ]
        totals = [a + b for a, b in zip(totals, counts)]
        rows.append((file, counts))
        missed_lines = sorted(l for l, c in lines.items() if not c)
        missed_arms = sorted((i[1], i[4]) for i, c in arms.items() if not c)
        if missed_lines or missed_arms:
            uncovered.append(f"{file}")
            uncovered.append("  lines: " + " ".join(map(str, missed_lines)))
            uncovered.append("  branches: " + " ".join(f"{l}:{k}" for l, k in missed_arms))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    out = []
    out.append(f"{'file':40} {'lines':>14} {'%':>6} {'branches':>14} {'%':>6}")
    for file, (lh, lt, bh, bt) in rows:
        out.append(
            f"{file:40} {lh:>6}/{lt:<7} {percent(lh, lt):6.1f} {bh:>6}/{bt:<7} {percent(bh, bt):6.1f}"
        )
    lh, lt, bh, bt = totals
    line_pct = percent(lh, lt)
    branch_pct = percent(bh, bt)
    out.append(f"{'total':40} {lh:>6}/{lt:<7} {line_pct:6.1f} {bh:>6}/{bt:<7} {branch_pct:6.1f}")
    out.append("")
    out.append(f"cover points hit: {sum(1 for c in covers.values() if c)} of {len(covers)}")
    for name in sorted(covers):
        out.append(f"  {name:36} {covers[name]}")
    # The first line of every range is shown, so a range left behind by an edit stands out.
    out.append("")
    out.append("exclusions:")
    for file, ranges in sorted(exclusions.items()):
        try:
            source = open(file).read().split("\n")
        except OSError:
            source = []
        for first, last in ranges:
            if last > len(source):
                stale.append(f"{file} {first}-{last} (past the end of the file)")
            text = source[first - 1].strip() if first <= len(source) else ""
            out.append(f"  {file} {first}-{last}: {text}")

    for entry in stale:
        out.append(f"stale exclusion: {entry}")

    with open(args.summary, "w") as handle:
        handle.write("\n".join(out) + "\n")
    with open(args.uncovered, "w") as handle:
        handle.write("\n".join(uncovered) + "\n")

    print(f"line coverage {line_pct:.1f}% ({lh}/{lt}), branch coverage {branch_pct:.1f}% ({bh}/{bt})")
    print(f"cover points hit: {sum(1 for c in covers.values() if c)} of {len(covers)}")
    for entry in stale:
        print(f"stale exclusion: {entry}")
    failed = (line_pct < args.min) + (branch_pct < args.min) + (1 if stale else 0)
    print(f"RESULT {3 - failed} {failed}")


if __name__ == "__main__":
    main()
