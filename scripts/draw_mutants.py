#!/usr/bin/env python3
"""Draws mutant lines from the RTL with shuf and appends them to the mutant table."""
import argparse
import pathlib
import re
import subprocess

from run_mutants import locate, neighbours

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
HEADER = "id\tfile\tline\tclass\told\tnew\ttest\tabove1\tabove2\tbelow1\tbelow2\n"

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
    "dl": "unit:dlq",
    "uci": "unit:pol_dec",
}

# Files whose own bench is not the one of their folder
FILE_TEST = {
    "rtl/seg/wz_seg_arb.sv": "unit:sys_arb",
    "rtl/common/wz_ring_queue.sv": "unit:dlq",
    "rtl/dl/wz_sys_arb.sv": "unit:sys_arb",
    "rtl/dl/wz_enc.sv": "unit:enc",
    "rtl/dl/wz_enc_par.sv": "unit:enc",
    "rtl/dl/wz_enc_rot.sv": "unit:enc",
    "rtl/dl/wz_enc_src.sv": "unit:enc",
    "rtl/dl/wz_enc_src_col.sv": "unit:enc",
    "rtl/dl/wz_enc_src_rd.sv": "unit:enc",
    "rtl/dl/wz_rm.sv": "unit:rm",
    "rtl/dl/wz_rm_row.sv": "unit:rm",
    "rtl/dl/wz_rm_wr.sv": "unit:rm",
    "rtl/common/wz_w_issue.sv": "unit:out",
    "rtl/common/wz_ring_slot.sv": "unit:dlq",
    "rtl/common/wz_ring_jobs.sv": "unit:dlq",
    "rtl/common/wz_seg_val.sv": "unit:jobq",
}

# UCI benches by file name, first match wins
PREFIX_TEST = [
    ("rtl/uci/wz_ucq", "unit:ucq"),
    ("rtl/uci/wz_pol_cons", "unit:pol_cons"),
    ("rtl/uci/wz_pol_src", "unit:pol_src"),
    ("rtl/uci/wz_pol_chbuf", "unit:pol_src"),
    ("rtl/uci/wz_pol_out", "unit:pol_out"),
]


def test_of(rel):
    if rel in FILE_TEST:
        return FILE_TEST[rel]
    for prefix, test in PREFIX_TEST:
        if rel.startswith(prefix):
            return test
    return UNIT_TEST.get(pathlib.Path(rel).parent.name)


def source_files(patterns):
    if not patterns:
        return [p for unit in UNIT_TEST for p in sorted((ROOT / "rtl" / unit).glob("*.sv"))]
    paths = {p for pattern in patterns for p in ROOT.glob(pattern) if p.suffix == ".sv"}
    return sorted(paths)


def candidates(tests, patterns):
    rows = []
    for path in source_files(patterns):
        text = path.read_text().splitlines()
        if text and "generated" in text[0].lower():
            continue
        rel = str(path.relative_to(ROOT))
        test = test_of(rel)
        if test is None or (tests and test not in tests):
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
                    above, below = neighbours(text, number - 1)
                    row = [rel, str(number), "", line.strip(), "", "", *above, *below]
                    # A line that its runner could not tell from a twin is never drawn.
                    if locate(text, ["", *row]) != (number - 1, ""):
                        break
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((rel, number, kind, old, new, test, above, below))
                    break
    return rows


def shuf_pick(items, count, seed):
    listing = "\n".join(f"{i}" for i in range(len(items))) + "\n"
    picked = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
        input=listing, capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in picked]


def drawn_lines():
    """Files and present line numbers of the rows already in the table."""
    taken = set()
    next_id = 1
    for row in TABLE.read_text().splitlines()[1:]:
        fields = row.split("\t")
        next_id = max(next_id, int(fields[0][1:]) + 1)
        path = ROOT / fields[1]
        if path.is_file():
            index, _ = locate(path.read_text().split("\n"), fields)
            if index is not None:
                taken.add((fields[1], index + 1))
    return taken, next_id


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True, help="new for every draw, given in the commit message")
    parser.add_argument("--count", type=int, default=6, help="rows to add, half of them control")
    parser.add_argument("--tests", default="", help="draw only lines whose test is listed, e.g. unit:enc,unit:rm")
    parser.add_argument("--files", default="", help="draw only from these files, comma list of globs, e.g. rtl/uci/*.sv")
    args = parser.parse_args()

    if not TABLE.exists():
        TABLE.write_text(HEADER)
    taken, next_id = drawn_lines()
    tests = set(filter(None, args.tests.split(",")))
    patterns = list(filter(None, args.files.split(",")))
    rows = [r for r in candidates(tests, patterns) if (r[0], r[1]) not in taken]
    control = [r for r in rows if r[2] == "control"]
    data = [r for r in rows if r[2] == "data"]
    half = args.count // 2
    chosen = shuf_pick(control, half, args.seed) + shuf_pick(data, args.count - half, args.seed + 1)

    # APPEND
    with TABLE.open("a") as table:
        for file, number, kind, old, new, test, above, below in chosen:
            line = (ROOT / file).read_text().splitlines()[number - 1]
            fields = [f"M{next_id:02d}", file, str(number), kind, line.strip(), line.replace(old, new, 1).strip(), test]
            table.write("\t".join(fields + above + below) + "\n")
            print("\t".join(fields[:4]))
            next_id += 1


if __name__ == "__main__":
    main()
