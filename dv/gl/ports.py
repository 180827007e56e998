#!/usr/bin/env python3
import argparse
import json
import re
import sys

HEADER_END = re.compile(r"\)\s*;")
DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\w+)\s*;")
WIDTH_MACRO = re.compile(r"^\s*`WZ_GL_WIDTH\((\w+),\s*(\w+)\)")
WIDTH_DEFINE = re.compile(r"^`define WZ_GL_WIDTH_(\w+) (\d+)$")


def netlist_ports(path, module):
    """Ports of a module in a netlist written by Yosys, in header order."""
    names = None
    header = ""
    directions = {}
    with open(path) as netlist:
        for line in netlist:
            if names is None:
                if not header and not re.match(rf"^\s*module\s+{module}\s*\(", line):
                    continue
                header += line
                if HEADER_END.search(header):
                    listed = header[header.index("(") + 1:HEADER_END.search(header).start()]
                    names = [name.strip() for name in listed.split(",") if name.strip()]
                continue
            declaration = DECLARATION.match(line)
            if declaration and declaration.group(4) in names:
                directions[declaration.group(4)] = declaration.group(1)
                if len(directions) == len(names):
                    break
            if line.startswith("endmodule"):
                break
    if names is None:
        raise ValueError(f"no module {module} in {path}")
    missing = [name for name in names if name not in directions]
    if missing:
        raise ValueError(f"no direction for {', '.join(missing)} in {path}")
    return [(name, directions[name]) for name in names]


def slang_ports(path, module):
    """Ports of an instance body in a slang AST dump (--ast-json)."""
    with open(path) as dump:
        tree = json.load(dump)
    if tree.get("name") != module or "body" not in tree:
        raise ValueError(f"{path} does not start at the instance {module}")
    directions = {"In": "input", "Out": "output", "InOut": "inout"}
    members = tree["body"]["members"]
    # a port of a type parameter names the parameter, which names the package type
    type_parameters = {
        f"{module}.{member['name']}": member["type"].split()[-1]
        for member in members
        if member["kind"] == "TypeParameter"
    }
    ports = []
    for member in members:
        if member["kind"] == "Port":
            type_name = member["type"].split()[-1]
            ports.append((member["name"], directions[member["direction"]], type_parameters.get(type_name, type_name)))
    if not ports:
        raise ValueError(f"no ports of {module} in {path}")
    return ports


def bench_connections(path, module):
    """Named connections of the one instance of module in a testbench."""
    with open(path) as bench:
        text = re.sub(r"//[^\n]*", "", bench.read())
    instances = re.findall(rf"\b{module}\s+(?:#\s*\(.*?\)\s*)?(\w+)\s*\((.*?)\)\s*;", text, re.DOTALL)
    if len(instances) != 1:
        raise ValueError(f"{path} has {len(instances)} instances of {module}, expected one")
    body = instances[0][1]
    if re.search(r"\.\s*\*", body):
        raise ValueError(f"{path} connects {module} with .*, which hides unconnected ports")
    names = re.findall(r"\.\s*(\w+)\s*\(", body)
    if len(names) != body.count("."):
        raise ValueError(f"{path} connects {module} by position, not every port by name")
    return names


def stub(module, ports, widths_file, macros_file):
    """A module with the given ports and no body, the widths taken from the port defines."""
    type_names = {}
    with open(macros_file) as macros:
        for line in macros:
            match = WIDTH_MACRO.match(line)
            if match:
                type_names[match.group(2)] = match.group(1)
    widths = {}
    with open(widths_file) as defines:
        for line in defines:
            match = WIDTH_DEFINE.match(line.strip())
            if match:
                widths[match.group(1)] = int(match.group(2))
    lines = [f"module {module} ("]
    for index, (name, direction, type_name) in enumerate(ports):
        if type_name == "logic":
            width = 1
        elif type_name.split("::")[-1] in type_names and type_names[type_name.split("::")[-1]] in widths:
            width = widths[type_names[type_name.split("::")[-1]]]
        else:
            raise ValueError(f"port {name} has type {type_name}, which has no width in {widths_file}")
        separator = "," if index < len(ports) - 1 else ""
        lines.append(f"    {direction} wire [{width - 1}:0] {name}{separator}")
    lines.append(");")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Compare a top's ports with the ports a testbench connects.")
    source = parser.add_mutually_exclusive_group(required=True)
    source.add_argument("--netlist", help="netlist written by Yosys")
    source.add_argument("--slang-json", help="slang --ast-json dump scoped to the top instance")
    parser.add_argument("--module", required=True, help="module name in the netlist or the dump")
    parser.add_argument("--bench", required=True)
    parser.add_argument("--instance-of", required=True, help="module the bench instantiates")
    parser.add_argument("--stub", help="write a module without body that has the compared ports")
    parser.add_argument("--widths", help="port width defines for --stub")
    parser.add_argument("--macros", help="wz_gl_ports.sv, which names the width define of each type")
    args = parser.parse_args()

    try:
        if args.netlist:
            ports = [(name, direction, None) for name, direction in netlist_ports(args.netlist, args.module)]
        else:
            ports = slang_ports(args.slang_json, args.module)
        connected = bench_connections(args.bench, args.instance_of)
    except (OSError, ValueError, KeyError, json.JSONDecodeError) as error:
        print(f"FAIL: port check: {error}")
        return 1

    top_names = [name for name, _, _ in ports]
    errors = 0
    for name, direction, _ in ports:
        if name not in connected:
            print(f"FAIL: {direction} {name} of {args.module} is not connected by {args.bench}")
            errors += 1
    for name in connected:
        if name not in top_names:
            print(f"FAIL: {args.bench} connects {name}, which {args.module} does not have")
            errors += 1
    for name in sorted({name for name in connected if connected.count(name) > 1}):
        print(f"FAIL: {args.bench} connects {name} more than once")
        errors += 1
    if errors:
        return 1
    print(f"{len(ports)} ports of {args.module} connected by {args.bench}")

    if args.stub:
        if not (args.widths and args.macros and args.slang_json):
            print("FAIL: --stub takes --slang-json, --widths and --macros")
            return 1
        try:
            text = stub(args.instance_of, ports, args.widths, args.macros)
        except (OSError, ValueError) as error:
            print(f"FAIL: stub: {error}")
            return 1
        with open(args.stub, "w") as out:
            out.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
