"""Per-file line and branch coverage of rtl/ from Verilator coverage.dat files."""

import argparse
import collections
import pathlib
import re

import exclusions

RTL_PREFIX = "rtl/"


def parse_ranges(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def plan_covers(path):
    """Names of the cover points of the test plan, in file order."""
    with open(path) as handle:
        return re.findall(r"`WZ_COVER\((\w+),", handle.read())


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


KNOWN_UNHIT = pathlib.Path(__file__).resolve().parent.parent / "tests/cases/known_unhit_covers.txt"


def read_known_unhit(path):
    """Cover point name to reason, from lines "name | reason"."""
    known = {}
    file = pathlib.Path(path)
    if not file.exists():
        return known
    for line in file.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition("|")
        if not reason.strip():
            raise SystemExit(f"{file.name}: {name.strip()} has no reason")
        known[name.strip()] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--covers", required=True, help="SystemVerilog file of the plan's cover points")
    parser.add_argument("--summary", required=True)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--known-unhit", default=str(KNOWN_UNHIT),
                        help="cover points that only listed known-failure tests reach")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    regions, exclusion_errors = exclusions.scan()
    plan = plan_covers(args.covers)
    points, spans = read_points(args.data)

    # EXCLUDED LINES
    # Lines strictly between a coverage_off and its coverage_on.
    excluded = collections.defaultdict(set)
    for region in regions:
        excluded[region.file].update(range(region.off + 1, region.on))

    # LINES AND BRANCHES PER FILE
    # A point on an excluded line comes from a build older than the comments
    # or from a comment that Verilator ignored, so it fails the check.
    line_hits = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    covers = {}
    leaked = []
    for ident, count in points.items():
        file, line, _, page, kind = ident
        if page == "v_user" and file.startswith("dv/cov/"):
            covers[kind] = covers.get(kind, 0) + count
        if not file.startswith(RTL_PREFIX):
            continue
        covered_lines = parse_ranges(spans[ident]) | {line}
        if covered_lines & excluded[file]:
            leaked.append(f"{file}:{line} {page} {kind} ({count} hits)")
            continue
        if page == "v_line":
            for covered_line in parse_ranges(spans[ident]):
                hits = line_hits[file]
                hits[covered_line] = hits.get(covered_line, 0) + count
        # Case arms are recorded as line points, if/else and ?: as branch points.
        if page == "v_branch" or (page == "v_line" and kind == "case"):
            branches[file][ident] = count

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

    # COVER POINTS
    # A point listed as known unhit is reported with its reason and does not
    # fail the check. A listed point that is hit is reported so that its line
    # can be removed, as the suite does for a known failure that passes.
    known = read_known_unhit(args.known_unhit)
    missed_all = [name for name in plan if not covers.get(name)]
    missed_covers = [name for name in missed_all if name not in known]
    missed_known = [name for name in missed_all if name in known]
    stale_known = sorted(name for name in known if covers.get(name))
    unknown_known = sorted(name for name in known if name not in plan)
    unplanned = sorted(set(covers) - set(plan))
    out.append("")
    out.append(f"cover points hit: {len(plan) - len(missed_all)} of {len(plan)}")
    for name in plan:
        out.append(f"  {name:36} {covers.get(name, 'no data')}")
    for name in unplanned:
        out.append(f"  {name:36} {covers[name]} (not in {args.covers})")

    # EXCLUSIONS
    out.append("")
    out.append(f"exclusions ({len(regions)}, lines between coverage_off and coverage_on):")
    out += exclusions.table(regions)

    problems = [f"exclusion error: {error}" for error in exclusion_errors]
    problems += [f"point inside an exclusion: {entry}" for entry in leaked]
    problems += [f"cover point not hit: {name}" for name in missed_covers]
    problems += [f"cover point listed as known unhit is not in the plan: {name}" for name in unknown_known]
    notes = [f"cover point not hit, known issue: {name} | {known[name]}" for name in missed_known]
    notes += [f"cover point listed as known unhit is now hit: {name}" for name in stale_known]
    out += [""] + notes if notes else []
    out += [""] + problems if problems else []

    with open(args.summary, "w") as handle:
        handle.write("\n".join(out) + "\n")
    with open(args.uncovered, "w") as handle:
        handle.write("\n".join(uncovered) + "\n")

    print(f"line coverage {line_pct:.1f}% ({lh}/{lt}), branch coverage {branch_pct:.1f}% ({bh}/{bt})")
    print(f"cover points hit: {len(plan) - len(missed_all)} of {len(plan)}, {len(missed_known)} listed as known unhit")
    print(f"exclusions: {len(regions)}")
    for entry in notes + problems:
        print(entry)
    checks = [
        line_pct >= args.min,
        branch_pct >= args.min,
        not exclusion_errors,
        not leaked,
        bool(plan) and not missed_covers,
        not unknown_known,
    ]
    failed = checks.count(False)
    print(f"RESULT {len(checks) - failed} {failed}")


if __name__ == "__main__":
    main()
