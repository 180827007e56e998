#!/usr/bin/env python3
"""Draws mutant lines from the RTL with shuf and appends them to the mutant table."""
import argparse
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
HEADER = "id\tfile\tline\tclass\told\tnew\ttest\n"

# Fixed operator list, tried in this order on each drawn line.
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" < ", " <= "),
    (" > ", " >= "),
    (" >= ", " > "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("!", ""),
]

CONTROL = re.compile(r"valid|ready|state|count|cnt|busy|done|ptr|head|tail|last|first|grant|stall|pending|seq|idx|abort|halt|open|closed|live|fire|pop|push|take|run|issue")
SKIP = re.compile(r"assert|assume|cover|\$error|\$fatal|property|localparam|parameter|typedef|^\s*//|^\s*(input|output|logic|wire)\b|generated|rst_ni|^\s*for\s*\(")

UNIT_TEST = {
    "seg": "unit:seg",
    "jobq": "unit:jobq",
    "crc": "unit:crc",
    "ingress": "unit:ingress",
    "rr": "unit:rr",
    "harq": "unit:harq",
    "engine": "unit:engine",
    "dispatch": "unit:rr",
    "out": "unit:out",
}


def candidates():
    rows = []
    for unit in UNIT_TEST:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            text = path.read_text().splitlines()
            if text and "generated" in text[0].lower():
                continue
            in_checks = False
            for number, line in enumerate(text, start=1):
                if "ifndef SYNTHESIS" in line:
                    in_checks = True
                if in_checks:
                    if "endif" in line:
                        in_checks = False
                    continue
                if SKIP.search(line):
                    continue
                code = line.split("//")[0]
                for old, new in OPERATORS:
                    if old in code:
                        kind = "control" if CONTROL.search(code) else "data"
                        rel = path.relative_to(ROOT)
                        rows.append((str(rel), number, kind, old, new, UNIT_TEST[unit]))
                        break
    return rows


def shuf_pick(items, count, seed):
    listing = "\n".join(f"{i}" for i in range(len(items))) + "\n"
    picked = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
        input=listing, capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in picked]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    args = parser.parse_args()

    existing = set()
    next_id = 1
    if TABLE.exists():
        for row in TABLE.read_text().splitlines()[1:]:
            fields = row.split("\t")
            existing.add((fields[1], int(fields[2])))
            next_id = max(next_id, int(fields[0][1:]) + 1)
    else:
        TABLE.write_text(HEADER)

    rows = [r for r in candidates() if (r[0], r[1]) not in existing]
    control = [r for r in rows if r[2] == "control"]
    data = [r for r in rows if r[2] == "data"]
    chosen = shuf_pick(control, args.control, args.seed) + shuf_pick(data, args.data, args.seed + 1)

    with TABLE.open("a") as table:
        for file, number, kind, old, new, test in chosen:
            line = (ROOT / file).read_text().splitlines()[number - 1]
            old_text = line.strip()
            new_text = line.replace(old, new, 1).strip()
            table.write(f"M{next_id:02d}\t{file}\t{number}\t{kind}\t{old_text}\t{new_text}\t{test}\n")
            next_id += 1


if __name__ == "__main__":
    main()
