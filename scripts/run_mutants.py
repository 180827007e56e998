#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs its test."""
import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
WORK = ROOT / "build/mutants"
RESULT = re.compile(r"^(\d+) passed, (\d+) failed", re.M)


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
    ident, file, line, _kind, old, new, test = row
    dest = WORK / ident
    shutil.rmtree(dest, ignore_errors=True)
    copy_tree(dest)
    path = dest / file
    lines = path.read_text().split("\n")
    # Edits above a row move its line, so the row follows its text to the
    # nearest place where it still stands.
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    if not matches:
        return ident, "line gone", ""
    index = min(matches, key=lambda i: abs(i - (int(line) - 1)))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    path.write_text("\n".join(lines))
    try:
        proc = subprocess.run(command_for(test), cwd=dest, capture_output=True, text=True,
                              timeout=timeout)
    except subprocess.TimeoutExpired:
        return ident, "timeout (not a kill)", ""
    log = proc.stdout + proc.stderr
    (WORK / f"{ident}.log").write_text(log)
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma list of tests to run, e.g. unit:seg,unit:crc")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    enabled = set(filter(None, args.units.split(",")))

    rows = [r.split("\t") for r in TABLE.read_text().splitlines()[1:] if r.strip()]
    rows = [r for r in rows if not enabled or r[6] in enabled]
    waived = set()
    if WAIVERS.exists():
        waived = {r.split("\t")[0] for r in WAIVERS.read_text().splitlines()[1:] if r.strip()}
    WORK.mkdir(parents=True, exist_ok=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, outcome, detail in pool.map(lambda r: run_one(r, args.timeout), rows):
            if outcome == "survived" and ident in waived:
                outcome = "waived"
            print(f"{ident} {outcome} {detail}".rstrip(), flush=True)
            results.append(outcome)
    killed = results.count("killed") + results.count("waived")
    other = len(results) - killed
    print(f"{killed} passed, {other} failed")
    return 0 if other == 0 else 1


if __name__ == "__main__":
    raise SystemExit(main())
