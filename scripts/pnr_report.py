#!/usr/bin/env python3
import argparse
import fcntl
import io
import json
import math
import os
import re
import subprocess
import sys
import tarfile
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SPLIT_TABLE = ROOT / "syn" / "pnr_split.txt"
# Read by every layout besides its RTL and the flow hooks
FLOW_SETUP = ["syn/config.mk", "syn/constraints.sdc"]
# Hold repair runs after clock-tree synthesis and again after global routing.
HOLD_REPAIRS = [("4_1_cts", "cts"), ("5_1_grt", "globalroute")]
STAGES = [("5_1_grt", "globalroute"), ("4_1_cts", "cts"), ("3_4_place_resized", "placeopt"),
          ("2_1_floorplan", "floorplan")]


class ReportError(Exception):
    pass


def text_of(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def read_json(path):
    return json.loads(text_of(path))


def metric(data, key, path):
    if key not in data:
        raise ReportError(f"no {key} in {path}")
    return data[key]


def signoff(path, corners):
    found, unrouted = {}, None
    for line in text_of(path).splitlines():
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
    lines = text_of(path).splitlines()
    if lines == ["no clock sinks"]:
        return "no sinks"
    found, budgets = {}, 0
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
    finish_path, route_path, commit = logs / "6_report.json", logs / "5_2_route.json", work / "commit.txt"
    finish, route = read_json(finish_path), read_json(route_path)
    row = {
        "commit": next(iter(commit.read_text().split()), None) if commit.is_file() else None,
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
        raise ReportError(f"missing or empty {commit}")
    return row


def hold_buffers(logs, last=None):
    """Hold buffers of the repairs, up to the stage last where it is given."""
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


def furthest_stage(work, unit, logs):
    """The furthest stage with timing, for a unit whose layout did not finish."""
    for stage, prefix in STAGES:
        path = logs / f"{stage}.json"
        if not path.is_file():
            continue
        data = json.loads(path.read_text())
        setup, hold = (data.get(f"{prefix}__timing__{kind}__ws") for kind in ("setup", "hold"))
        if setup is None or hold is None:
            continue
        held = ""
        if stage in dict(HOLD_REPAIRS):
            try:
                held = f", {hold_buffers(logs, stage)} hold buffers"
            except (ReportError, json.JSONDecodeError) as error:
                held = f", hold buffers not read: {error}"
        cells = data.get(f"{prefix}__design__instance__count__stdcell")
        return f"last stage {stage}, {cells} cells{held}, worst of the corners setup {setup:.1f} hold {hold:.1f}"
    try:
        return "synthesized only, {} cells, {} port bits".format(*synth_size(work, unit))
    except ReportError:
        return "no stage with timing"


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
    for number, fields in table_rows(path.read_text() if text is None else text, 6, path):
        if not fields[3].isdigit():
            raise ReportError(f"unparsed line {number} in {path}")
        unit, layout, top, count, params, cut = fields
        split.setdefault(unit, []).append({"layout": layout, "top": top, "count": int(count),
                                           "params": "" if params == "-" else params.replace(",", " "),
                                           "cut": "" if cut == "-" else cut.replace(",", " ")})
    return split


def synth_size(work, layout):
    path = work / "reports" / "asap7" / layout / "base" / "synth_stat.txt"
    text = text_of(path)
    cells, pins = (re.search(rf"^\s*(\d+)\s+{kind}$", text, re.M) for kind in (r"\S+\s+cells", r"-?\s*port bits"))
    if not cells or not pins:
        raise ReportError(f"no cell or port count in {path}")
    return int(cells.group(1)), int(pins.group(1))


def git(*args):
    run = subprocess.run(["git", "-C", str(ROOT), *args], capture_output=True, text=True)
    if run.returncode:
        raise ReportError(f"git {' '.join(args)}: {run.stderr.strip()}")
    return run.stdout


def git_ok(*args):
    return not subprocess.run(["git", "-C", str(ROOT), *args], capture_output=True).returncode


def layout_files(layout, tree=ROOT):
    """Sources that the layout's top references, from slang's dependency list, the flow setup and hooks."""
    run = subprocess.run([str(tree / "syn" / "run_pnr.sh"), "--files", layout], capture_output=True, text=True)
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
    defines = re.search(r"^export\s+VERILOG_DEFINES\s*=(.*)$", (tree / FLOW_SETUP[0]).read_text(), re.M)
    if top is None or not files or not defines:
        raise ReportError(f"no top, files or defines for {layout}")
    with tempfile.TemporaryDirectory() as tmp:
        deps = Path(tmp) / "deps"
        # The RAM macros have no RTL, they are library cells of the flow
        run = subprocess.run(["slang", "-q", "--ignore-unknown-modules", *defines.group(1).split(), "--top", top,
                              *params, "--Mmodule", str(deps), "--depfile-trim", *files],
                             cwd=tree, capture_output=True, text=True)
        if run.returncode or not deps.is_file():
            error = next((l for l in run.stderr.splitlines() if "error" in l), run.stderr.strip())
            raise ReportError(f"slang on the files of {layout}: {error}")
        used = [os.path.relpath(tree / f, tree) for f in deps.read_text().split()]
    if not used:
        raise ReportError(f"no dependency list for {layout}")
    return used + FLOW_SETUP + flow_hooks(tree)


def flow_hooks(tree):
    """syn/run_pnr.sh and the Tcl files of syn/ that it or syn/config.mk hands to the flow."""
    # Hooks are found by file name. Every name ending in .tcl in run_pnr.sh,
    # config.mk or a hook found so far counts when syn/ of the tree holds that
    # file. The flow's own scripts, such as load.tcl, are not in syn/ and drop out.
    hooks, unread = ["syn/run_pnr.sh"], ["syn/run_pnr.sh", FLOW_SETUP[0]]
    while unread:
        for name in re.findall(r"[\w.-]+\.tcl\b", (tree / unread.pop()).read_text()):
            if f"syn/{name}" not in hooks and (tree / "syn" / name).is_file():
                hooks.append(f"syn/{name}")
                unread.append(f"syn/{name}")
    return hooks


def at_commit(commit, path):
    """A file's text at a commit, None where the commit has no such file."""
    if not git("ls-tree", "--name-only", commit, "--", path).strip():
        return None
    return git("show", f"{commit}:{path}")


def split_row(commit, layout):
    """The layout's row in the split table of a commit, None where it is laid out whole."""
    text = at_commit(commit, "syn/pnr_split.txt")
    table = read_split(SPLIT_TABLE, text) if text is not None else {}
    return next((row for rows in table.values() for row in rows if row["layout"] == layout), None)


def budget_rows(commit, layout):
    """The layout's rows in the port budget table of a commit."""
    text = at_commit(commit, "syn/port_budgets.txt") or ""
    return [fields[1:] for _, fields in table_rows(text, 4, f"syn/port_budgets.txt of {commit}")
            if fields[0] == layout]


def run_commit(work):
    """The commit a layout started on and the local changes under rtl and syn at the start."""
    path = work / "commit.txt"
    lines = path.read_text().splitlines() if path.is_file() else []
    if not lines or not lines[0].split():
        raise ReportError(f"missing or empty {path}")
    return lines[0].split()[0], [line.strip() for line in lines[1:] if line.strip()]


FLOW_SCRIPT = "syn/run_pnr.sh"
OPTION_TABLE = re.compile(r"^declare -A (layout_\w+)=\((.*)\)$")
OPTION_ENTRY = re.compile(r'\[(\w+)\]=("[^"]*"|[^\s"]+)\s*')


def option_tables(text, where):
    """The flow script without comments, blank lines and per-layout option tables, and those tables."""
    rest, tables = [], {}
    for line in text.splitlines():
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        table = OPTION_TABLE.match(line.strip())
        if not table:
            rest.append(line.rstrip())
            continue
        entries, body = {}, table.group(2).strip()
        while body:
            entry = OPTION_ENTRY.match(body)
            if not entry:
                raise ReportError(f"unparsed option table {table.group(1)} in {FLOW_SCRIPT} of {where}")
            entries[entry.group(1)] = entry.group(2).strip('"')
            body = body[entry.end():]
        tables[table.group(1)] = entries
    return rest, tables


def same_flow_script(commit, against, layout):
    """Whether the flow script of two commits runs a layout the same way."""
    old_rest, old_tables = option_tables(git("show", f"{commit}:{FLOW_SCRIPT}"), commit)
    new_rest, new_tables = option_tables(git("show", f"{against}:{FLOW_SCRIPT}"), against)
    if old_rest != new_rest or sorted(old_tables) != sorted(new_tables):
        return False
    return all(old_tables[name].get(layout) == new_tables[name].get(layout) for name in old_tables)


def stale_since(commit, local, layout, against="HEAD", tree=ROOT):
    """Why a layout run on a commit does not stand for another, with the sources listed from that one's tree."""
    if not git_ok("cat-file", "-e", f"{commit}^{{commit}}"):
        return f"commit {commit} not in the history"
    if local:
        return f"local changes in rtl or syn at the run: {', '.join(local)}"
    changed = git("diff", "--name-only", commit, against, "--", *layout_files(layout, tree)).split()
    # The flow script holds tables of per-layout options. An entry added or
    # changed for another layout leaves this one's flow as it was, so the
    # script counts as changed only where its text outside those tables or
    # this layout's entries differ.
    if FLOW_SCRIPT in changed and same_flow_script(commit, against, layout):
        changed.remove(FLOW_SCRIPT)
    if split_row(commit, layout) != split_row(against, layout):
        changed.append(f"row of {layout} in syn/pnr_split.txt")
    if budget_rows(commit, layout) != budget_rows(against, layout):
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


# LAYOUT RECORD
RECORD = ROOT / "syn" / "layout_record.tsv"
RECORD_NOTE = "# Generated by scripts/pnr_report.py from the layout build folders it reads. Do not edit by hand."
RECORD_CORNERS = ["WC", "BC"]
SLACK_HEADS = [f"{c} {kind}" for c in RECORD_CORNERS for kind in ("setup", "hold")]
COUNT_HEADS = ["DRC", "unrouted", "hold buffers"]
RECORD_HEADS = ["layout", "commit", "local changes", "status", "cells", *SLACK_HEADS, *COUNT_HEADS, "failure"]


def read_folder(work, layout, corners):
    """The figures of a routed layout, or why it is not routed and how far it got."""
    try:
        return unit_row(work, layout, corners), None
    except (ReportError, ValueError) as error:
        logs = work / "logs" / "asap7" / layout / "base"
        stop = stopped_repair(logs)
        reached = furthest_stage(work, layout, logs)
        return None, f"{error} ({stop}; {reached})" if stop else f"{error} ({reached})"


def record_entry(work, layout, row, failure):
    """A record line of a build folder, from the figures read there."""
    commit, local = run_commit(work)
    entry = dict.fromkeys(RECORD_HEADS, "-")
    entry.update({"layout": layout, "commit": commit, "local changes": ", ".join(local) or "-"})
    if row:
        entry["status"] = "routed"
        entry["cells"] = str(row["cells"])
        for corner in RECORD_CORNERS:
            if corner in row["slack"]:
                entry[f"{corner} setup"], entry[f"{corner} hold"] = (str(s) for s in row["slack"][corner])
        entry.update({"DRC": str(row["drc"]), "unrouted": str(row["unrouted"]),
                      "hold buffers": str(row["hold buffers"])})
    else:
        # A layout still running or killed has no runtime file yet
        entry["status"] = "failed" if (work / "runtime_s.txt").is_file() else "stopped"
        entry["failure"] = failure.replace(f"{work}/", "")
    return {head: " ".join(str(value).split()) or "-" for head, value in entry.items()}


def parse_record(text, path):
    lines = text.splitlines()
    if lines and lines[:2] != [RECORD_NOTE, "\t".join(RECORD_HEADS)]:
        raise ReportError(f"{path} does not start with the generated note and column heads")
    entries = []
    for number, line in enumerate(lines[2:], 3):
        fields = line.split("\t")
        if len(fields) != len(RECORD_HEADS) or not all(fields):
            raise ReportError(f"unparsed line {number} in {path}")
        entries.append(dict(zip(RECORD_HEADS, fields)))
    return entries


def merge_entry(entries, entry):
    """Replace the line of the same layout, commit and local changes, else add it in commit order."""
    same = [i for i, line in enumerate(entries) if line["layout"] == entry["layout"]]
    for i in same:
        if (entries[i]["commit"], entries[i]["local changes"]) != (entry["commit"], entry["local changes"]):
            continue
        # A run again on the same commit clears its build folder first, so a
        # read of it that has not routed yet keeps the routed line.
        if entries[i]["status"] != "routed" or entry["status"] == "routed":
            entries[i] = entry
        return
    # The layout's last line is the one that counts, so an earlier commit read
    # later goes before the lines of the commits that follow it.
    later = [i for i in same
             if entries[i]["commit"] != entry["commit"]
             and git_ok("merge-base", "--is-ancestor", entry["commit"], entries[i]["commit"])]
    entries.insert(later[0] if later else same[-1] + 1 if same else len(entries), entry)


def add_to_record(path, new):
    """Merge the read layouts whose flow has ended into the record; the names of those recorded."""
    # A flow still running, or killed, has not ended: it has nothing to record yet
    ended = [entry for entry in new if entry["status"] != "stopped"]
    # Reports of layouts that finish side by side may write at the same time
    with open(path, "a+") as file:
        fcntl.flock(file, fcntl.LOCK_EX)
        file.seek(0)
        entries = parse_record(file.read(), path)
        for entry in ended:
            merge_entry(entries, entry)
        file.seek(0)
        file.truncate()
        file.write("\n".join([RECORD_NOTE, "\t".join(RECORD_HEADS),
                              *("\t".join(e[h] for h in RECORD_HEADS) for e in entries)]) + "\n")
    return [entry["layout"] for entry in ended]


def shown(path):
    return os.path.relpath(path, ROOT) if path.resolve().is_relative_to(ROOT) else str(path)


def record(path, read):
    """add_to_record, None after printing why it failed."""
    try:
        return add_to_record(path, read)
    except (ReportError, OSError) as error:
        print(f"FAIL: not recorded in {shown(path)}: {error}")
        return None


# RELEASE CHECK
def default_units(script):
    """The units that syn/run_pnr.sh lays out when PNR_UNITS is not given."""
    units = re.search(r"^units=\(\$\{PNR_UNITS:-([^}]*)\}\)", script.read_text(), re.M)
    if not units or not units.group(1).split():
        raise ReportError(f"no default unit list in {script}")
    return units.group(1).split()


def export_tree(commit, tree):
    """The rtl and syn folders of a commit, so its layouts are listed from its own scripts and sources."""
    run = subprocess.run(["git", "-C", str(ROOT), "archive", "--format=tar", commit, "--", "rtl", "syn"],
                         capture_output=True)
    if run.returncode:
        raise ReportError(f"git archive {commit}: {run.stderr.decode().strip()}")
    with tarfile.open(fileobj=io.BytesIO(run.stdout)) as archive:
        archive.extractall(tree, filter="data")


def release_faults(entry, release, tree):
    """Why a layout's folder or record line does not count for the release, empty when it does."""
    faults = []
    if entry["status"] != "routed":
        faults.append(f"not routed, {entry['status']}: {entry['failure']}")
    for head in ["cells", *SLACK_HEADS, *COUNT_HEADS] if not faults else []:
        try:
            value = float(entry[head]) if head in SLACK_HEADS else int(entry[head])
        except ValueError:
            faults.append(f"no {head}")
            continue
        # corner_slack.txt rounds to a tenth of a picosecond, so -0.0 counts as negative
        if head in SLACK_HEADS and (not math.isfinite(value) or math.copysign(1, value) < 0):
            faults.append(f"{head} slack {entry[head]}")
        elif head in COUNT_HEADS[:2] and value:
            faults.append(f"{head} {value}")
    local = [] if entry["local changes"] == "-" else [entry["local changes"]]
    try:
        reason = stale_since(entry["commit"], local, entry["layout"], release, tree)
    except (ReportError, OSError) as error:
        faults.append(f"freshness not checked: {error}")
    else:
        if reason:
            faults.append(f"stale: {reason}")
    return faults


def layout_owners(split, units):
    """The layouts of the given units in order, each with the units it belongs to."""
    owners = {}
    for unit in units:
        for row in split.get(unit, [{"layout": unit}]):
            owners.setdefault(row["layout"], []).append(unit)
    return owners


def release_check(build, corners, release, record_path, recording):
    try:
        commit = git("rev-parse", "--verify", "--quiet", f"{release}^{{commit}}").strip()
    except ReportError:
        print(f"FAIL: no commit {release}")
        return 1
    short = git("rev-parse", "--short", commit).strip()
    try:
        entries = parse_record(record_path.read_text(), record_path) if record_path.is_file() else []
    except ReportError as error:
        print(f"FAIL: {error}")
        return 1

    heads = ["unit", "layout", "read from", "commit", "status", "cells", *SLACK_HEADS, *COUNT_HEADS, "release"]
    print(" | ".join(heads))
    failed = 0
    read = []
    with tempfile.TemporaryDirectory() as tmp:
        tree = Path(tmp)
        try:
            export_tree(commit, tree)
            split = read_split(tree / "syn" / "pnr_split.txt")
            units = default_units(tree / "syn" / "run_pnr.sh")
        except ReportError as error:
            print(f"FAIL: {error}")
            return 1
        # A layout under two units, such as wz_crc, is checked once
        owners = layout_owners(split, units)
        for layout, unit in ((layout, ", ".join(units)) for layout, units in owners.items()):
            work = build / layout
            if work.is_dir():
                source = "folder"
                try:
                    entry = record_entry(work, layout, *read_folder(work, layout, corners))
                except ReportError as error:
                    print(f"{unit} | {layout} | folder | FAIL: {error}")
                    failed += 1
                    continue
                read.append(entry)
            else:
                source = "record"
                entry = next((e for e in reversed(entries) if e["layout"] == layout), None)
                if entry is None:
                    print(f"{unit} | {layout} | - | FAIL: no build folder in {build} "
                          f"and no line in {shown(record_path)}")
                    failed += 1
                    continue
            faults = release_faults(entry, commit, tree)
            failed += bool(faults)
            verdict = f"FAIL: {'; '.join(faults)}" if faults else "ok"
            figures = [entry[h] for h in ["commit", "status", "cells", *SLACK_HEADS, *COUNT_HEADS]]
            print(" | ".join([unit, layout, source, *figures, verdict]))

    print(f"release {short}: {len(owners)} layouts, {failed} not laid out clean on its sources")
    if recording and read and record(record_path, read) is None:
        return 1
    return 1 if failed else 0


def elaborate_tops():
    """Elaborates the top of every layout of the default units with its parameters, as the flow reads it."""
    try:
        split = read_split(SPLIT_TABLE)
        units = default_units(ROOT / "syn" / "run_pnr.sh")
    except ReportError as error:
        print(f"FAIL: {error}")
        return 1
    layouts = layout_owners(split, units)
    failed = 0
    for layout in layouts:
        try:
            layout_files(layout)
        except ReportError as error:
            print(f"{layout} | FAIL: {error}")
            failed += 1
        else:
            print(f"{layout} | elaborates")
    print(f"{len(layouts)} layout tops, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="*", help="units or sub-units to report, every layout under --build by default")
    parser.add_argument("--build", default="build/pnr")
    parser.add_argument("--corners", default="WC BC")
    parser.add_argument("--plan", action="store_true", help="synthesized size of each sub-unit against the budget")
    parser.add_argument("--max-cells", type=int, default=40000)
    parser.add_argument("--record", action=argparse.BooleanOptionalAction, default=True,
                        help="add the figures of each build folder read to the layout record")
    parser.add_argument("--record-file", type=Path, default=RECORD)
    parser.add_argument("--release", nargs="?", const="HEAD", metavar="COMMIT",
                        help="check every layout of the default units against a commit, HEAD by default, "
                             "from its build folder or else its newest record line")
    parser.add_argument("--elaborate", action="store_true",
                        help="elaborate the top of every layout with slang and fail on any error")
    args = parser.parse_args()
    if args.elaborate:
        return elaborate_tops()
    build = Path(args.build)
    corners = args.corners.split()
    if args.release:
        if args.units or args.plan:
            parser.error("--release checks every layout and takes no units or --plan")
        return release_check(build, corners, args.release, args.record_file, args.record)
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
    read, unread = [], []

    def report(name, label):
        row, failure = read_folder(build / name, name, corners)
        if (build / name).is_dir():
            try:
                read.append(record_entry(build / name, name, row, failure))
            except ReportError as error:
                unread.append(f"{name} ({error})")
        if failure:
            print(f"{label} | FAIL: {failure}")
            return 1
        try:
            reason = stale_since(*run_commit(build / name), name)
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

    # RECORD
    if args.record and read:
        recorded = record(args.record_file, read)
        if recorded is None:
            return 1
        print(f"recorded in {shown(args.record_file)}: {', '.join(recorded) or 'none'}")
        unread += [f"{e['layout']} (flow not ended)" for e in read if e["layout"] not in recorded]
    if args.record and unread:
        print(f"not recorded: {', '.join(unread)}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
