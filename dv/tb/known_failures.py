#!/usr/bin/env python3
import argparse
import os
import re
import sys

LIST = "dv/tests/cases/known_failures.txt"

# The testbench and its checkers print every error as a line that begins with
# ERROR or MISMATCH. A failed assertion prints a Verilator %Error line, after a
# time stamp. The %Fatal of the final verdict and the $stop after it follow
# the first error and are not failures of their own.
FAILING_LINE = re.compile(r"^(ERROR |MISMATCH |(\[\d+\] )?%Error: .*Assertion failed)")
RUN_LOG = re.compile(r"\blog (\S+/run\.log)\)$")


def read_list(path):
    """Listed runs, each with the first failing line that its log must show."""
    entries = {}
    with open(path) as listing:
        for number, line in enumerate(listing, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split(" | ", 2)]
            if len(fields) != 3 or not all(fields):
                raise ValueError(f"{path} line {number}: expected 'test seed [plusargs] | first failing line | reason'")
            run = " ".join(fields[0].split())
            if run in entries:
                raise ValueError(f"{path} line {number}: {run} is listed twice")
            entries[run] = fields[1]
    return entries


def matches(listed, actual):
    """Exact match, where each # of the listed line stands for one decimal number."""
    pattern = r"\d+".join(re.escape(part) for part in listed.split("#"))
    return re.fullmatch(pattern, actual) is not None


def first_failing_line(path):
    with open(path, errors="replace") as log:
        for line in log:
            if FAILING_LINE.match(line):
                return line.rstrip("\n")
    return None


def run_log(suite_log):
    """The simulation log named on the last line that dv/tb/run_top.sh printed."""
    with open(suite_log, errors="replace") as log:
        lines = log.read().splitlines()
    match = RUN_LOG.search(lines[-1]) if lines else None
    if match and os.path.isfile(match.group(1)):
        return match.group(1)
    return None


def check(entries, run, suite_log):
    """0 when the failed run stopped on its listed first failing line, else 1 with the reason."""
    listed = entries[run]
    log = run_log(suite_log) if os.path.isfile(suite_log) else None
    if log is None:
        print(f"FAIL: known failure {run} has no simulation log (see {suite_log})")
        return 1
    actual = first_failing_line(log)
    if actual is None:
        print(f"FAIL: known failure {run} printed no failing line (see {log})")
        return 1
    if not matches(listed, actual):
        print(f"FAIL: known failure {run} fails on another line (see {log})")
        print(f"  listed: {listed}")
        print(f"  first:  {actual}")
        return 1
    print(f"known failure: {run}")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Reads the known failures of the top-level suite.")
    parser.add_argument("--list", default=LIST)
    commands = parser.add_subparsers(dest="command", required=True)
    commands.add_parser("runs", help="print every listed run")
    first = commands.add_parser("first", help="print the first failing line of a simulation log")
    first.add_argument("log")
    compare = commands.add_parser("check", help="compare a failed run with its listed first failing line")
    compare.add_argument("run", help="test seed [plusargs], as one argument")
    compare.add_argument("suite_log", help="output of dv/tb/run_top.sh for the run")
    args = parser.parse_args()

    if args.command == "first":
        line = first_failing_line(args.log)
        if line is None:
            return 1
        print(line)
        return 0

    try:
        entries = read_list(args.list)
    except (OSError, ValueError) as error:
        print(f"FAIL: known failures: {error}")
        return 2
    if args.command == "runs":
        for run in entries:
            print(run)
        return 0
    run = " ".join(args.run.split())
    if run not in entries:
        print(f"FAIL: {run} is not a listed known failure")
        return 1
    return check(entries, run, args.suite_log)


if __name__ == "__main__":
    sys.exit(main())
