#!/usr/bin/env python3
import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cells  # noqa: E402

INSTANCE = re.compile(r"^  (\S+) (\S+|\\\S+ ) \($")
PIN = re.compile(r"^    \.([A-Za-z0-9_]+)\((.*)\),?$")
IDENTIFIER = re.compile(r"\b[A-Za-z_][A-Za-z0-9_]*\b")


def instance_lines(cell, connections, index, constants):
    names = {}
    for pin in cell.inputs:
        if pin not in connections:
            raise ValueError(f"input {pin} is not connected")
        net = connections[pin]
        names[pin] = constants.get(net, f"({net} )")
    for state in cell.states:
        names[state] = f"gl_{index}_{state}"

    def rename(match):
        return names.get(match.group(0), match.group(0))

    lines = []
    skip_body = False
    for line in cell.lines:
        if skip_body:
            skip_body = False
            continue
        # An edge of a tied pin never comes, so it leaves the event list. The
        # release process of a flop matters only while both its clear and
        # preset are live, and is dropped otherwise.
        events = re.match(r"  always @\((.*)\)$", line)
        if events and "edge" in events.group(1):
            live = [event for event in events.group(1).split(" or ")
                    if names[event.split()[1]].startswith("(")]
            clocked = any(pin in events.group(1).split() for pin in cell.clocks)
            if not live or (not clocked and len(live) < 2):
                skip_body = True
                continue
            line = f"  always @({' or '.join(live)})"
        assignment = re.match(r"  assign (\w+) = (.*);$", line)
        if assignment:
            output, function = assignment.groups()
            net = connections.get(output, "")
            if net:
                lines.append(f"  assign {net} = {IDENTIFIER.sub(rename, function)};")
            continue
        # Keywords and literals are not pin names, so only pins and states change.
        lines.append(IDENTIFIER.sub(rename, line))
    return lines


def main():
    parser = argparse.ArgumentParser(description="Replace the cells of a flat gate netlist by their functions.")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("libs", nargs="+")
    options = parser.parse_args()

    models, _ = cells.read_cells(options.libs)
    ties = {}
    for name, cell in models.items():
        if not cell.inputs and not cell.states:
            ties[name] = {output: re.search(rf"assign {output} = (1'b[01]);", cell.text).group(1)
                          for output in cell.outputs}

    # TIE NETS
    constants = {}
    pending = None
    with open(options.netlist) as source:
        for line in source:
            match = INSTANCE.match(line.rstrip("\n"))
            if match:
                pending = match.group(1) if match.group(1) in ties else None
                continue
            pin = PIN.match(line.rstrip("\n")) if pending else None
            if pin and pin.group(2).strip():
                constants[pin.group(2).strip()] = ties[pending][pin.group(1)]

    counts = {}
    kept = 0
    with open(options.netlist) as source, open(options.out, "w") as sink:
        sink.write("// Gate netlist with its cells replaced by their functions, written by dv/gl/expand.py.\n")
        pending = None
        for line in source:
            line = line.rstrip("\n")
            if pending is None:
                match = INSTANCE.match(line)
                if match and match.group(1) in models:
                    pending = (match.group(1), {})
                    continue
                if match:
                    kept += 1
                sink.write(line + "\n")
                continue
            if line == "  );":
                name, connections = pending
                counts[name] = counts.get(name, 0) + 1
                index = sum(counts.values())
                sink.write("\n".join(instance_lines(models[name], connections, index, constants)) + "\n")
                pending = None
                continue
            pin = PIN.match(line)
            if not pin:
                raise SystemExit(f"cannot read connection {line!r} of a {pending[0]}")
            pending[1][pin.group(1)] = pin.group(2).strip()
        if pending is not None:
            raise SystemExit("netlist ends inside an instance")

    total = sum(counts.values())
    print(f"{total} cells of {len(counts)} types replaced by their functions, {kept} other instances kept, "
          f"{len(constants)} tie nets")


if __name__ == "__main__":
    main()
