#!/usr/bin/env python3
import argparse
import json
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return json.loads(path.read_text())


def metric(data, key, path):
    if key not in data:
        raise ReportError(f"no {key} in {path}")
    return data[key]


def signoff(path, corners):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    found = {}
    unrouted = None
    for line in path.read_text().splitlines():
        corner = re.fullmatch(r"corner (\w+) setup (-?[0-9.]+) hold (-?[0-9.]+)", line.strip())
        nets = re.fullmatch(r"unrouted (\d+)", line.strip())
        if corner:
            found[corner.group(1)] = (float(corner.group(2)), float(corner.group(3)))
        elif nets:
            unrouted = int(nets.group(1))
        elif line != "parasitics spef":
            raise ReportError(f"unparsed line '{line}' in {path}")
    for corner in corners:
        if corner not in found:
            raise ReportError(f"no corner {corner} in {path}")
    if unrouted is None:
        raise ReportError(f"no unrouted net count in {path}")
    return found, unrouted


def port_clock(path):
    """Clock arrival at the sinks the port delays were moved to after clock-tree synthesis."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    lines = path.read_text().splitlines()
    if lines == ["no clock sinks"]:
        return "no sinks"
    found = {}
    budgets = 0
    for line in lines:
        sinks = re.fullmatch(r"sinks (\d+)", line)
        side = re.fullmatch(r"(inputs|outputs) \S+ (-?[0-9.]+)", line)
        budget = re.fullmatch(r"budget \S+ (input|output) [0-9.]+", line)
        if sinks:
            found["sinks"] = int(sinks.group(1))
        elif side:
            found[side.group(1)] = float(side.group(2))
        elif budget:
            budgets += 1
        else:
            raise ReportError(f"unparsed line '{line}' in {path}")
    for key in ("sinks", "inputs", "outputs"):
        if key not in found:
            raise ReportError(f"no {key} in {path}")
    text = f"{found['inputs']:.1f} / {found['outputs']:.1f}"
    return f"{text}, {budgets} port budgets" if budgets else text


def unit_row(work, unit, corners):
    logs = work / "logs" / "asap7" / unit / "base"
    finish_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    finish = read_json(finish_path)
    route = read_json(route_path)
    row = {
        "unit": unit,
        "commit": next(iter((work / "commit.txt").read_text().split()), None) if (work / "commit.txt").is_file() else None,
        "cells": metric(finish, "finish__design__instance__count__stdcell", finish_path),
        "macros": metric(finish, "finish__design__instance__count__macros", finish_path),
        "area": metric(finish, "finish__design__instance__area", finish_path),
        "drc": metric(route, "detailedroute__route__drc_errors", route_path),
        "wire": metric(route, "detailedroute__route__wirelength", route_path),
    }
    row["slack"], row["unrouted"] = signoff(work / "corner_slack.txt", corners)
    row["hold buffers"] = hold_buffers(logs)
    row["port clock"] = port_clock(work / "port_clock.txt")
    runtime = work / "runtime_s.txt"
    row["minutes"] = round(int(runtime.read_text()) / 60) if runtime.is_file() else None
    if row["commit"] is None:
        raise ReportError(f"missing or empty {work / 'commit.txt'}")
    return row


# Hold repair runs after clock-tree synthesis and again after global routing.
HOLD_REPAIRS = [("4_1_cts", "cts"), ("5_1_grt", "globalroute")]


def hold_buffers(logs):
    total = 0
    for stage, prefix in HOLD_REPAIRS:
        path = logs / f"{stage}.json"
        total += metric(read_json(path), f"{prefix}__design__instance__count__hold_buffer", path)
    return total


def reached_hold_buffers(logs, last):
    """Hold buffers of the repairs up to a stage that finished."""
    total = 0
    for stage, prefix in HOLD_REPAIRS:
        path = logs / f"{stage}.json"
        total += metric(read_json(path), f"{prefix}__design__instance__count__hold_buffer", path)
        if stage == last:
            break
    return total


def stopped_repair(logs):
    """The repair step that ended in an error, which leaves its log but not its timing metrics."""
    for stage, _ in HOLD_REPAIRS:
        path = logs / f"{stage}.log"
        if not path.is_file():
            return None
        text = path.read_text()
        error = re.search(r"^\[ERROR (\S+)\] (.*)$", text, re.M)
        if not error:
            continue
        inserted = sum(int(n) for n in re.findall(r"Inserted (\d+) hold buffers", text))
        hold = re.findall(r"^\s*final \|\s*\d+ \|\s*\d+ \|\s*\d+ \|\s*[-+][0-9.]+% \|\s*(-?[0-9.]+) \|", text, re.M)
        at_stop = f", hold WNS {float(hold[-1]):.1f} at the stop" if hold else ""
        return f"stopped in {stage} on {error.group(1)} {error.group(2)}, {inserted} hold buffers inserted there{at_stop}"
    return None


STAGES = [
    ("5_1_grt", "globalroute"),
    ("4_1_cts", "cts"),
    ("3_4_place_resized", "placeopt"),
    ("2_1_floorplan", "floorplan"),
]


def last_stage(work, unit):
    """The furthest stage with timing, for a unit whose layout did not finish."""
    logs = work / "logs" / "asap7" / unit / "base"
    stop = stopped_repair(logs)
    reached = furthest_stage(work, unit, logs)
    return f"{stop}; {reached}" if stop else reached


def furthest_stage(work, unit, logs):
    for stage, prefix in STAGES:
        path = logs / f"{stage}.json"
        if not path.is_file():
            continue
        data = json.loads(path.read_text())
        setup = data.get(f"{prefix}__timing__setup__ws")
        hold = data.get(f"{prefix}__timing__hold__ws")
        cells = data.get(f"{prefix}__design__instance__count__stdcell")
        if setup is None or hold is None:
            continue
        held = ""
        if any(repair == stage for repair, _ in HOLD_REPAIRS):
            try:
                held = f", {reached_hold_buffers(logs, stage)} hold buffers"
            except (ReportError, json.JSONDecodeError) as error:
                held = f", hold buffers not read: {error}"
        return f"last stage {stage}, {cells} cells{held}, worst of the corners setup {setup:.1f} hold {hold:.1f}"
    try:
        cells, pins = synth_size(work, unit)
        return f"synthesized only, {cells} cells, {pins} port bits"
    except ReportError:
        pass
    return "no stage with timing"


ROOT = Path(__file__).resolve().parent.parent
SPLIT_TABLE = ROOT / "syn" / "pnr_split.txt"
# Read by every layout besides its RTL
FLOW_SETUP = ["syn/config.mk", "syn/constraints.sdc"]


def table_rows(text, width, name):
    """Fields of each row of a whitespace table, without blank and comment lines."""
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split()
        if len(fields) != width:
            raise ReportError(f"unparsed line {number} in {name}")
        yield number, fields


def read_split(path, text=None):
    """Layouts of the units laid out by sub-unit, by unit, in table order."""
    split = {}
    text = path.read_text() if text is None else text
    for number, fields in table_rows(text, 6, path):
        if not fields[3].isdigit():
            raise ReportError(f"unparsed line {number} in {path}")
        unit, layout, top, count, params, cut = fields
        split.setdefault(unit, []).append({
            "layout": layout,
            "top": top,
            "count": int(count),
            "params": "" if params == "-" else params.replace(",", " "),
            "cut": "" if cut == "-" else cut.replace(",", " "),
        })
    return split


def synth_size(work, layout):
    path = work / "reports" / "asap7" / layout / "base" / "synth_stat.txt"
    if not path.is_file():
        raise ReportError(f"missing {path}")
    text = path.read_text()
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", text, re.M)
    pins = re.search(r"^\s*(\d+)\s+-?\s*port bits$", text, re.M)
    if not cells or not pins:
        raise ReportError(f"no cell or port count in {path}")
    return int(cells.group(1)), int(pins.group(1))


def git(*args):
    run = subprocess.run(["git", "-C", str(ROOT), *args], capture_output=True, text=True)
    if run.returncode:
        raise ReportError(f"git {' '.join(args)}: {run.stderr.strip()}")
    return run.stdout


def layout_files(layout):
    """Sources that the layout's top references, from slang's dependency list, and the flow setup."""
    run = subprocess.run([str(ROOT / "syn" / "run_pnr.sh"), "--files", layout], capture_output=True, text=True)
    if run.returncode:
        raise ReportError(f"syn/run_pnr.sh --files {layout}: {run.stderr.strip()}")
    top, params, files = None, [], []
    for line in run.stdout.splitlines():
        key, _, value = line.partition(" ")
        if key == "top":
            top = value
        elif key == "param":
            params += ["-G", value]
        elif key == "file":
            files.append(value)
        else:
            raise ReportError(f"unparsed line '{line}' from syn/run_pnr.sh --files {layout}")
    defines = re.search(r"^export\s+VERILOG_DEFINES\s*=(.*)$", (ROOT / FLOW_SETUP[0]).read_text(), re.M)
    if top is None or not files or not defines:
        raise ReportError(f"no top, files or defines for {layout}")
    with tempfile.TemporaryDirectory() as tmp:
        deps = Path(tmp) / "deps"
        # The RAM macros have no RTL, they are library cells of the flow
        run = subprocess.run(["slang", "-q", "--ignore-unknown-modules", *defines.group(1).split(), "--top", top,
                              *params, "--Mmodule", str(deps), "--depfile-trim", *files],
                             cwd=ROOT, capture_output=True, text=True)
        if run.returncode or not deps.is_file():
            error = next((l for l in run.stderr.splitlines() if "error" in l), run.stderr.strip())
            raise ReportError(f"slang on the files of {layout}: {error}")
        used = [os.path.relpath(ROOT / f, ROOT) for f in deps.read_text().split()]
    if not used:
        raise ReportError(f"no dependency list for {layout}")
    return used + FLOW_SETUP


def split_row(commit, layout):
    """The layout's row in the split table of a commit, None where it is laid out whole."""
    if not git("ls-tree", "--name-only", commit, "--", "syn/pnr_split.txt").strip():
        return None
    table = read_split(SPLIT_TABLE, git("show", f"{commit}:syn/pnr_split.txt"))
    return next((row for rows in table.values() for row in rows if row["layout"] == layout), None)


def budget_rows(commit, layout):
    """The layout's rows in the port budget table of a commit."""
    if not git("ls-tree", "--name-only", commit, "--", "syn/port_budgets.txt").strip():
        return []
    text = git("show", f"{commit}:syn/port_budgets.txt")
    return [fields[1:] for _, fields in table_rows(text, 4, f"syn/port_budgets.txt of {commit}")
            if fields[0] == layout]


def stale(work, layout):
    """Why a layout row does not stand for HEAD, None when it does."""
    lines = (work / "commit.txt").read_text().splitlines()
    commit = lines[0].split()[0]
    local = [line.strip() for line in lines[1:] if line.strip()]
    if subprocess.run(["git", "-C", str(ROOT), "cat-file", "-e", f"{commit}^{{commit}}"],
                      capture_output=True).returncode:
        return f"commit {commit} not in the history"
    if local:
        return f"local changes in rtl or syn at the run: {', '.join(local)}"
    changed = git("diff", "--name-only", commit, "HEAD", "--", *layout_files(layout)).split()
    if split_row(commit, layout) != split_row("HEAD", layout):
        changed.append(f"row of {layout} in syn/pnr_split.txt")
    if budget_rows(commit, layout) != budget_rows("HEAD", layout):
        changed.append(f"port budgets of {layout} in syn/port_budgets.txt")
    if changed:
        return f"sources changed since {commit} (files changed: {', '.join(changed)})"
    return None


def plan(build, split, max_cells, names):
    """Synthesized size of each layout against the layout budget."""
    print(" | ".join(["unit", "sub-unit", "top", "parameters", "instances", "children cut out", "cells", "port bits", "budget"]))
    failed = 0
    for unit in groups(names, split):
        whole = {"layout": unit, "top": unit, "count": 1, "params": "", "cut": ""}
        for row in split.get(unit, [whole]):
            try:
                cells, pins = synth_size(build / row["layout"], row["layout"])
                fits = "fits" if cells <= max_cells else f"over {max_cells}"
                failed += cells > max_cells
            except ReportError as error:
                cells, pins, fits = "", "", f"FAIL: {error}"
                failed += 1
            print(" | ".join(str(v) for v in [unit, row["layout"], row["top"], row["params"] or "-", row["count"],
                                              row["cut"] or "-", cells, pins, fits]))
    return 1 if failed else 0


def groups(names, split):
    """Whole units alone, and the layouts of a split unit under that unit."""
    owner = {row["layout"]: unit for unit, rows in split.items() for row in rows}
    order = []
    for name in names:
        unit = name if name in split else owner.get(name, name)
        if unit not in order:
            order.append(unit)
    return order


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="*", help="units or sub-units to report, every layout under --build by default")
    parser.add_argument("--build", default="build/pnr")
    parser.add_argument("--corners", default="WC BC")
    parser.add_argument("--plan", action="store_true", help="synthesized size of each sub-unit against the budget")
    parser.add_argument("--max-cells", type=int, default=40000)
    args = parser.parse_args()
    build = Path(args.build)
    corners = args.corners.split()
    try:
        split = read_split(SPLIT_TABLE)
    except ReportError as error:
        print(f"FAIL: {error}")
        return 1
    if args.plan:
        # Every split unit, and the whole units synthesized under the build folder
        names = args.units or [*split, *sorted(p.name for p in build.glob("*/") if p.is_dir())]
        return plan(build, split, args.max_cells, names)
    units = args.units
    if not units and build.is_dir():
        units = sorted(p.name for p in build.iterdir() if p.is_dir())
    if not units:
        print(f"no units under {build}")
        return 1

    slack_heads = [f"{c} {kind}" for c in corners for kind in ("setup", "hold")]
    heads = ["unit", "commit", "cells", "macros", "area um2", *slack_heads, "DRC", "unrouted", "wire um", "hold buffers",
             "port clock ps", "minutes"]
    print(" | ".join(heads))
    failed = 0

    def report(name, label):
        try:
            row = unit_row(build / name, name, corners)
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            print(f"{label} | FAIL: {error} ({last_stage(build / name, name)})")
            return 1
        try:
            reason = stale(build / name, name)
        except (ReportError, OSError, IndexError) as error:
            print(f"{label} | {row['commit']} | FAIL: freshness not checked: {error}")
            return 1
        if reason:
            print(f"{label} | {row['commit']} | STALE: {reason}")
            return 1
        slacks = [f"{row['slack'][c][i]:.1f}" for c in corners for i in (0, 1)]
        print(" | ".join(str(v) for v in [label, row["commit"], row["cells"], row["macros"], f"{row['area']:.1f}",
                                          *slacks, row["drc"], row["unrouted"], row["wire"],
                                          row["hold buffers"], row["port clock"], row["minutes"]]))
        bad = row["drc"] != 0 or row["unrouted"] != 0 or min(min(s) for s in row["slack"].values()) < 0
        return 1 if bad else 0

    # A split unit is laid out only when every one of its sub-units is.
    for unit in groups(units, split):
        if unit not in split:
            failed += report(unit, unit)
            continue
        print(f"{unit} | by sub-unit")
        for row in split[unit]:
            layout = row["layout"]
            top = row["top"] if row["top"] != layout else ""
            count = f"x{row['count']}" if row["count"] > 1 else ""
            notes = [note for note in (top, row["params"], count) if note]
            label = f"  {layout}" + (f" ({', '.join(notes)})" if notes else "")
            failed += report(layout, label)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
