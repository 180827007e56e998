#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs its test."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
EQUIVALENT = ROOT / "dv/mutants/equivalent.tsv"
WORK = ROOT / "build/mutants"
RESULT = re.compile(r"^(\d+) passed, (\d+) failed", re.M)
COLUMNS = 11  # id, file, line, class, old, new, test, two lines above, two below
CONTEXT = 2  # code lines compared above and below a row's line


def is_code(text):
    stripped = text.strip()
    return bool(stripped) and not stripped.startswith("//")


def neighbours(lines, index):
    """Nearest code lines above (nearest first) and below a line, stripped."""
    above = [t.strip() for t in reversed(lines[:index]) if is_code(t)][:CONTEXT]
    below = [t.strip() for t in lines[index + 1 :] if is_code(t)][:CONTEXT]
    above += [""] * (CONTEXT - len(above))
    below += [""] * (CONTEXT - len(below))
    return above, below


def locate(lines, row):
    """Index of a row's line in the present file, or None with the reason.

    A line counts as the drawn one when its text and its four neighbouring
    code lines match those recorded for the row. One neighbour may differ when
    the text occurs only once in the file. The text alone is not enough because
    lines such as `tready = 1'b1;` repeat within one file.
    """
    recorded = row[7:11]
    best, chosen, count = -1, [], 0
    for index, text in enumerate(lines):
        if text.strip() != row[4]:
            continue
        count += 1
        above, below = neighbours(lines, index)
        score = sum(a == b for a, b in zip(above + below, recorded))
        if score > best:
            best, chosen = score, [index]
        elif score == best:
            chosen.append(index)
    if best < (2 * CONTEXT if count > 1 else 2 * CONTEXT - 1):
        return None, "line gone"
    if len(chosen) > 1:
        return None, "line ambiguous"
    return chosen[0], ""


def copy_tree(dest):
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split("\n")
    for name in files:
        if not name or name.startswith("build/"):
            continue
        src = ROOT / name
        if not src.is_file():
            continue
        target = dest / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(src, target)


def command_for(test):
    kind, name = test.split(":", 1)
    if kind == "unit":
        return [f"dv/unit/{name}/run.sh"]
    return ["dv/tb/run_top.sh", name, "1"]


def run_one(row, timeout):
    start = time.monotonic()
    ident, outcome, detail = run_row(row, timeout)
    return ident, outcome, detail, round(time.monotonic() - start)


def run_row(row, timeout):
    """Runs one row in its own copy of the tree, which is removed afterwards.

    Only the row's log is kept, because sixty copies with their Verilator
    builds would fill a small disk.
    """
    dest = WORK / row[0]
    try:
        return run_in_copy(row, timeout, dest)
    finally:
        shutil.rmtree(dest, ignore_errors=True)


def run_in_copy(row, timeout, dest):
    ident, file, _line, _kind, _old, new, test = row[:7]
    shutil.rmtree(dest, ignore_errors=True)
    copy_tree(dest)
    path = dest / file
    if not path.is_file():
        return ident, "line gone", "file gone"
    lines = path.read_text().split("\n")
    index, reason = locate(lines, row)
    if index is None:
        return ident, reason, ""
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    path.write_text("\n".join(lines))
    # The bench stops at its first failed check (see dv/unit/bench_lib.sh).
    env = dict(os.environ, WZ_FIRST_FAILURE="1")
    try:
        proc = subprocess.run(command_for(test), cwd=dest, capture_output=True, text=True,
                              timeout=timeout, env=env)
    except subprocess.TimeoutExpired:
        return ident, "timeout (not a kill)", ""
    log = proc.stdout + proc.stderr
    (WORK / f"{ident}.log").write_text(log)
    if re.search(r"^TIMEOUT:", log, re.M):
        return ident, "timeout (not a kill)", ""
    if re.search(r"^FAIL: [^(]*\bbuild\b", log, re.M):
        return ident, "build error", ""
    if re.search(r"^FAIL: [^(]*\bgenerat(ion|or)\b", log, re.M):
        return ident, "generator error", ""
    match = RESULT.findall(log)
    if "watchdog" in log.lower() and proc.returncode != 0:
        return ident, "killed", "watchdog"
    if match:
        failed = int(match[-1][1])
        if failed > 0 or proc.returncode != 0:
            return ident, "killed", f"{failed} failed"
        return ident, "survived", ""
    if re.search(r"^%Error", log, re.M):
        return ident, "build error", ""
    if proc.returncode != 0:
        return ident, "killed", "test error exit"
    return ident, "survived", "no result line"


def read_table():
    rows = [r.split("\t") for r in TABLE.read_text().splitlines()[1:] if r.strip()]
    for row in rows:
        if len(row) != COLUMNS:
            raise SystemExit(f"{TABLE.name}: row {row[0]} has {len(row)} columns, not {COLUMNS}")
    return rows


def listed_ids(path):
    if not path.exists():
        return set()
    return {r.split("\t")[0] for r in path.read_text().splitlines()[1:] if r.strip()}


def show_locations(rows):
    for row in rows:
        path = ROOT / row[1]
        if not path.is_file():
            print(f"{row[0]} line gone file gone")
            continue
        index, reason = locate(path.read_text().split("\n"), row)
        print(f"{row[0]} {row[1]}:{index + 1}" if index is not None else f"{row[0]} {reason}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma list of tests to run, e.g. unit:seg,unit:crc")
    parser.add_argument("--ids", default="", help="comma list of rows to run, e.g. M19,M28")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--locate", action="store_true", help="print where each row applies and run nothing")
    args = parser.parse_args()
    enabled = set(filter(None, args.units.split(",")))
    idents = set(filter(None, args.ids.split(",")))

    rows = [r for r in read_table() if (not enabled or r[6] in enabled) and (not idents or r[0] in idents)]
    if args.locate:
        show_locations(rows)
        return 0
    waived = listed_ids(WAIVERS)
    equivalent = listed_ids(EQUIVALENT)
    both = sorted(waived & equivalent)
    if both:
        raise SystemExit(f"{', '.join(both)} listed as both waived and equivalent")
    WORK.mkdir(parents=True, exist_ok=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, outcome, detail, seconds in pool.map(lambda r: run_one(r, args.timeout), rows):
            if outcome == "survived" and ident in waived:
                outcome = "waived"
            elif outcome == "survived" and ident in equivalent:
                outcome = "equivalent"
            elif outcome == "killed" and ident in equivalent:
                outcome = "killed but listed equivalent"
            print(f"{ident} {outcome} {detail} ({seconds} s)".replace("  ", " "), flush=True)
            results.append(outcome)

    # SUMMARY
    # A row whose line is gone or ambiguous was not run, so it counts against the
    # table until it is removed, like a build error or a time-out. A killed row
    # listed as equivalent fails too, because a test that tells the mutant apart
    # contradicts its proof.
    counts = {outcome: results.count(outcome) for outcome in dict.fromkeys(results)}
    print(", ".join(f"{count} {outcome}" for outcome, count in counts.items()))
    killed = results.count("killed") + results.count("waived") + results.count("equivalent")
    other = len(results) - killed
    print(f"{killed} passed, {other} failed")
    return 0 if other == 0 else 1


if __name__ == "__main__":
    raise SystemExit(main())
