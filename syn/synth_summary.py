#!/usr/bin/env python3
import pathlib
import re
import sys

# The engine is boxed at the top, so a path through it would be missed there.
# It must show no port-to-port path of its own, exactly like the top. The
# UCI units sit behind one wrapper and register their inputs, so they are held
# to the same rule.
NO_PORT_PATHS = {"wz_top", "wz_engine", "wz_ucq", "wz_pol_cons", "wz_pol_src",
                 "wz_pol_chbuf", "wz_pol_dec", "wz_pol_out"}

LINE_FORMS = [
    ("unit", re.compile(r"unit (\S+)$")),
    ("clock_period", re.compile(r"clock_period ([0-9.]+)$")),
    ("worst_setup_slack", re.compile(r"worst_setup_slack (-?[0-9.]+)$")),
    ("total_negative_slack", re.compile(r"total_negative_slack (-?[0-9.]+)$")),
    ("paths", re.compile(r"paths (\d+)$")),
    ("path", re.compile(r"path (\d+) slack (-?[0-9.]+) start (\S+) end (\S+)$")),
    ("port_to_port_paths", re.compile(r"port_to_port_paths (\d+)$")),
    ("port_to_port", re.compile(r"port_to_port start (\S+) end (\S+)$")),
    ("end", re.compile(r"end$")),
]


class ReportError(Exception):
    pass


def read_cells(path):
    if not path.exists():
        raise ReportError(f"{path} is missing")
    text = path.read_text()
    counts = re.findall(r"^\s*(\d+)\s+[0-9.Ee+-]+\s+cells$", text, re.M)
    areas = re.findall(r"^\s*Chip area for (?:top )?module '\\\S+': ([0-9.]+)$", text, re.M)
    if not counts or not areas:
        raise ReportError(f"{path} has no cell count or area")
    # The last figures are the design totals after the per-module ones.
    return int(counts[-1]), float(areas[-1])


def read_port_bits(path, unit):
    if not path.exists():
        raise ReportError(f"{path} is missing")
    sections = re.split(r"^=== (\S+) ===$", path.read_text(), flags=re.M)
    for name, body in zip(sections[1::2], sections[2::2]):
        if name.lstrip("\\") != unit:
            continue
        match = re.search(r"^\s*(\d+)\s+(?:[0-9.Ee+-]+\s+)?port bits$", body, re.M)
        if not match:
            raise ReportError(f"{path}: no port bit count for {unit}")
        return int(match.group(1))
    raise ReportError(f"{path}: no statistics section for {unit}")


def read_timing(path):
    if not path.exists():
        raise ReportError(f"{path} is missing")
    fields = {"path": [], "port_to_port": []}
    for number, line in enumerate(path.read_text().split("\n"), 1):
        if not line.strip():
            continue
        for key, form in LINE_FORMS:
            match = form.match(line)
            if match:
                if key in ("path", "port_to_port"):
                    fields[key].append(match.groups())
                else:
                    fields[key] = match.group(1) if match.groups() else True
                break
        else:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
    for key, _ in LINE_FORMS:
        if key not in fields:
            raise ReportError(f"{path}: section '{key}' is missing")
    if int(fields["paths"]) != len(fields["path"]) or not fields["path"]:
        raise ReportError(f"{path}: {fields['paths']} paths announced, {len(fields['path'])} listed")
    if int(fields["port_to_port_paths"]) != len(fields["port_to_port"]):
        raise ReportError(f"{path}: port-to-port count and list disagree")
    return fields


def main():
    build = pathlib.Path(sys.argv[1])
    units = sys.argv[2:]
    failed = []
    rows = []
    for unit in units:
        out = build / unit
        try:
            cells, area = read_cells(out / "stat.txt")
            port_bits = read_port_bits(out / "stat.txt", unit)
            timing = read_timing(out / "timing.txt")
        except ReportError as error:
            print(f"{unit}: FAIL {error}")
            failed.append(unit)
            rows.append(f"{unit}\t-\t-\t-\t-\t-\treport error")
            continue

        slack = float(timing["worst_setup_slack"])
        port_paths = int(timing["port_to_port_paths"])
        problems = []
        if slack < 0:
            problems.append(f"setup slack {slack:.1f} ps")
        if unit in NO_PORT_PATHS and port_paths:
            problems.append(f"{port_paths} input-to-output paths")

        lines = [
            f"unit {unit}",
            f"cells {cells}",
            f"area_um2 {area:.1f}",
            f"port_bits {port_bits}",
            f"worst_setup_slack_ps {slack:.1f}",
            f"total_negative_slack_ps {float(timing['total_negative_slack']):.1f}",
            f"port_to_port_paths {port_paths}",
        ]
        for rank, path_slack, start, end in timing["path"]:
            lines.append(f"path {rank} slack_ps {path_slack} start {start} end {end}")
        for start, end in timing["port_to_port"]:
            lines.append(f"port_to_port start {start} end {end}")
        (out / "summary.txt").write_text("\n".join(lines) + "\n")

        worst = timing["path"][0]
        verdict = "pass" if not problems else "FAIL " + ", ".join(problems)
        rows.append(
            f"{unit}\t{cells}\t{area:.0f}\t{port_bits}\t{slack:.1f}\t{port_paths}\t{verdict}\t{worst[2]} -> {worst[3]}"
        )
        print(f"{unit}: {verdict} (cells {cells}, port bits {port_bits}, worst slack {slack:.1f} ps)")
        if problems:
            failed.append(unit)

    table = ["unit\tcells\tarea_um2\tport_bits\tworst_slack_ps\tport_paths\tresult\tworst_path"] + rows
    (build / "summary.txt").write_text("\n".join(table) + "\n")
    if failed:
        print(f"synth: {len(failed)} of {len(units)} units failed: {' '.join(failed)}")
        return 1
    print(f"synth: all {len(units)} units passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
