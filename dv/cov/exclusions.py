import argparse
import collections
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
SOURCE_SUFFIXES = (".sv", ".svh", ".v", ".vh")
OFF = "// verilator coverage_off"
ON = "// verilator coverage_on"
REASON = re.compile(r"^// Coverage: (\S.*)$")
# Any spelling of a coverage directive, so a form the scan does not accept is reported.
DIRECTIVE = re.compile(r"verilator\s+coverage_(block_)?(off|on)\b")
CONFIG_DIRECTIVE = re.compile(r"^\s*coverage_(off|on)\b")

Region = collections.namedtuple("Region", "file off on reason first_code")


def is_code(text):
    return bool(text) and not text.startswith("//")


def scan_file(path, name):
    regions = []
    errors = []
    lines = path.read_text(encoding="utf-8", errors="replace").split("\n")
    opened = None
    for number, raw in enumerate(lines, 1):
        text = raw.strip()
        if not DIRECTIVE.search(text):
            continue
        if text == OFF:
            if opened:
                errors.append(f"{name}:{number}: coverage_off inside the region opened on line {opened[0]}")
                continue
            following = lines[number].strip() if number < len(lines) else ""
            match = REASON.match(following)
            if not match:
                errors.append(f"{name}:{number}: coverage_off without a '// Coverage: <reason>' line below it")
            opened = (number, match.group(1).strip() if match else "")
        elif text == ON:
            if not opened:
                errors.append(f"{name}:{number}: coverage_on without a coverage_off above it")
                continue
            body = lines[opened[0] : number - 1]
            code = [line.strip() for line in body if is_code(line.strip())]
            if not code:
                errors.append(f"{name}:{opened[0]}: exclusion holds no code")
            regions.append(Region(name, opened[0], number, opened[1], code[0] if code else ""))
            opened = None
        else:
            errors.append(f"{name}:{number}: coverage directive not written as '{OFF}' or '{ON}' on a line of its own")
    if opened:
        errors.append(f"{name}:{opened[0]}: coverage_off without a coverage_on below it")
    return regions, errors


def scan(root=ROOT):
    """Regions and errors of every RTL file, and errors for exclusions kept anywhere else."""
    regions = []
    errors = []
    rtl = root / "rtl"
    if not rtl.is_dir():
        return [], [f"{rtl}: no RTL folder"]
    for path in sorted(rtl.rglob("*")):
        if path.suffix in SOURCE_SUFFIXES and path.is_file():
            found, wrong = scan_file(path, path.relative_to(root).as_posix())
            regions += found
            errors += wrong
    # Verilator configuration files can exclude line ranges as well.
    for path in sorted(root.rglob("*.vlt")):
        if "build" in path.relative_to(root).parts:
            continue
        for number, raw in enumerate(path.read_text(encoding="utf-8", errors="replace").split("\n"), 1):
            if CONFIG_DIRECTIVE.match(raw):
                errors.append(f"{path.relative_to(root).as_posix()}:{number}: coverage exclusion outside the RTL")
    return regions, errors


def table(regions):
    rows = []
    for region in regions:
        rows.append(f"  {region.file} {region.off}-{region.on}: {region.reason}")
        rows.append(f"      {region.first_code}")
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", type=pathlib.Path, default=ROOT)
    args = parser.parse_args()
    regions, errors = scan(args.root.resolve())
    print(f"exclusions ({len(regions)}):")
    print("\n".join(table(regions)))
    for error in errors:
        print(f"exclusion error: {error}")
    print(f"{len(regions)} exclusions, {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
