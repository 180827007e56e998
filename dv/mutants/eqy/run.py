#!/usr/bin/env python3
import argparse
import os
import pathlib
import shutil
import signal
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
WORK = ROOT / "build/eqy"
sys.path.insert(0, str(ROOT / "scripts"))

from run_mutants import locate, read_table  # noqa: E402

# CHECKS
# A check with a patch proves on the design that the state in which the
# mutated line acts is unreachable for the jobs that matter, which makes the
# mutant equivalent for them. A check with a mutant runs a miter of the design
# and a renamed copy of its module with the row applied.
CHECKS = {
    "M20": dict(config="m20.sby", patch=("rtl/seg/wz_seg.sv", "m20_check.sv"),
                extra=("wz_formal_seg_m20.sv", "wz_seg_div_abstract.sv"), tasks=("bmc", "reach"),
                unbounded=("prove",)),
    "M51": dict(config="cons_miter.sby", mutant=("rtl/uci/wz_pol_cons.sv", "wz_pol_cons"),
                extra=("wz_formal_cons_miter.sv", "wz_ram_1r1w_tied.sv"), tasks=("prove", "reach")),
    "M55": dict(config="cons_miter.sby", mutant=("rtl/uci/wz_pol_cons.sv", "wz_pol_cons"),
                extra=("wz_formal_cons_miter.sv", "wz_ram_1r1w_tied.sv"), tasks=("prove", "reach")),
}


def run_tool(command, cwd, timeout):
    """Output and exit code of a tool, or None for the code after a time-out.

    eqy and sby start make, yosys and solvers below them, so a time-out stops
    the whole process group.
    """
    proc = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
        return output, proc.returncode
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGTERM)
        output, _ = proc.communicate()
        return output, None


def copy_rtl(dest):
    shutil.copytree(ROOT / "rtl", dest / "rtl")


def write_mutant(work, file, module, row, index):
    """Copy of a design file with the row applied and its module renamed."""
    lines = (work / "gold" / file).read_text().split("\n")
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row[5]
    text = "\n".join(lines)
    declaration = f"module {module}\n"
    if text.count(declaration) != 1:
        raise SystemExit(f"{file}: module {module} not found once")
    (work / "mutant.sv").write_text(text.replace(declaration, f"module {module}_mutant\n"))


def run_sby(ident, check, row, work, timeout, unbounded):
    copy_rtl(work / "gold")
    file = check["patch"][0] if "patch" in check else check["mutant"][0]
    path = work / "gold" / file
    lines = path.read_text().split("\n")
    index, reason = locate(lines, row)
    if index is None:
        return "FAIL", reason
    where = f"{file}:{index + 1}"
    if "patch" in check:
        text = "\n".join(lines)
        end = text.rindex("endmodule")
        path.write_text(text[:end] + (HERE / check["patch"][1]).read_text() + "\n" + text[end:])
    else:
        write_mutant(work, file, check["mutant"][1], row, index)
    shutil.copy2(HERE / check["config"], work / check["config"])
    for name in check.get("extra", ()):
        shutil.copy2(HERE / name, work / name)
    tasks = list(check["tasks"]) + (list(check.get("unbounded", ())) if unbounded else [])
    results = []
    for task in tasks:
        log, code = run_tool(["sby", "-f", check["config"], task], work, timeout)
        (work / f"{task}.log").write_text(log)
        status_file = work / f"{pathlib.Path(check['config']).stem}_{task}" / "status"
        if code is None:
            status = "TIMEOUT"
        else:
            status = status_file.read_text().split()[0] if status_file.is_file() else "ERROR"
        results.append(f"{task} {status}")
    passed = all(result.endswith(" PASS") for result in results)
    return ("PASS" if passed else "FAIL"), f"{where}, {', '.join(results)}"


def main():
    parser = argparse.ArgumentParser(description="Equivalence runs of surviving mutants")
    parser.add_argument("ids", nargs="*", default=sorted(CHECKS))
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per tool run")
    parser.add_argument("--unbounded", action="store_true", help="also run the unbounded proofs, which may not finish")
    args = parser.parse_args()

    rows = {row[0]: row for row in read_table()}
    passed = failed = 0
    for ident in args.ids:
        if ident not in CHECKS or ident not in rows:
            print(f"{ident} FAIL no such check or row")
            failed += 1
            continue
        check = CHECKS[ident]
        work = WORK / ident
        shutil.rmtree(work, ignore_errors=True)
        work.mkdir(parents=True)
        status, detail = run_sby(ident, check, rows[ident], work, args.timeout, args.unbounded)
        print(f"{ident} {status} {detail}", flush=True)
        passed += status == "PASS"
        failed += status != "PASS"
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    raise SystemExit(main())
