#!/usr/bin/env python3
import argparse
import math
import pathlib
import re
import sys

# MACRO CHOICE
# (kind, deepest word count, macro); the first row whose depth covers the
# wrapper is used, and wide words are tiled from several macros side by side.
MACROS = [
    ("1r1w", 32, "fakeregfile_32x46"),
    ("1r1w", 64, "fakeregfile_64x64"),
    ("1r1w", 128, "fakeregfile_128x64"),
    ("1rw", 64, "fakeram7_64x256"),
    ("1rw", 128, "fakeram7_128x64"),
    ("1rw", 256, "fakeram7_256x256"),
    ("1rw", 2048, "fakeram7_2048x39"),
]
# A one-read one-write wrapper deeper than the deepest register file has no
# macro, so it is timed as a register-to-register bound with the arcs of
# fakeregfile_128x64.
BOUND_MACRO = {"1r1w": "fakeregfile_128x64", "1rw": "fakeram7_2048x39"}

PORTS = {
    "1r1w": [
        ("clk_i", "clock", 1),
        ("rd_en_i", "input", 1),
        ("rd_addr_i", "input", "addr"),
        ("rd_data_o", "output", "width"),
        ("wr_en_i", "input", 1),
        ("wr_addr_i", "input", "addr"),
        ("wr_data_i", "input", "width"),
    ],
    "1rw": [
        ("clk_i", "clock", 1),
        ("en_i", "input", 1),
        ("we_i", "input", 1),
        ("addr_i", "input", "addr"),
        ("wr_data_i", "input", "width"),
        ("rd_data_o", "output", "width"),
    ],
}


def macro_for(kind, depth):
    for macro_kind, macro_depth, macro in MACROS:
        if macro_kind == kind and depth <= macro_depth:
            return macro, False
    return BOUND_MACRO[kind], True


def first_value(text, timing_type, path):
    match = re.search(
        r"timing_type\s*:\s*" + timing_type + r"\s*;.*?values\s*\(\s*\\?\s*\"\s*([0-9.]+)",
        text,
        re.S,
    )
    if not match:
        sys.exit(f"ram_model: no {timing_type} arc in {path}")
    return float(match.group(1))


def macro_timing(lib_dir, macro):
    path = lib_dir / f"{macro}.lib"
    text = path.read_text()
    if not re.search(r'time_unit\s*:\s*"1ns"', text):
        sys.exit(f"ram_model: {path} is not in nanoseconds")
    return {
        "clock_to_output": first_value(text, "rising_edge", path),
        "setup": first_value(text, "setup_rising", path),
        "hold": first_value(text, "hold_rising", path),
    }


def port_width(spec, width, depth):
    if spec == "width":
        return width
    if spec == "addr":
        return max(1, math.ceil(math.log2(depth))) if depth > 1 else 1
    return spec


def liberty_cell(name, kind, width, depth, timing):
    lines = [f"  cell ({name}) {{", "    dont_touch : true;", "    dont_use : true;"]
    for port, role, spec in PORTS[kind]:
        bits = port_width(spec, width, depth)
        head = f"bus ({port})" if bits > 1 else f"pin ({port})"
        lines.append(f"    {head} {{")
        if bits > 1:
            lines.append(f"      bus_type : bus{bits};")
        if role == "clock":
            lines += ["      direction : input;", "      clock : true;", "      capacitance : 0.025;"]
        elif role == "input":
            lines += ["      direction : input;", "      capacitance : 0.005;"]
            for arc, value in (("setup_rising", timing["setup"]), ("hold_rising", timing["hold"])):
                lines += [
                    "      timing () {",
                    "        related_pin : \"clk_i\";",
                    f"        timing_type : {arc};",
                    f"        rise_constraint (scalar) {{ values (\"{value:.3f}\"); }}",
                    f"        fall_constraint (scalar) {{ values (\"{value:.3f}\"); }}",
                    "      }",
                ]
        else:
            delay = timing["clock_to_output"]
            lines += [
                "      direction : output;",
                "      max_capacitance : 0.500;",
                "      timing () {",
                "        related_pin : \"clk_i\";",
                "        timing_type : rising_edge;",
                f"        cell_rise (scalar) {{ values (\"{delay:.3f}\"); }}",
                f"        cell_fall (scalar) {{ values (\"{delay:.3f}\"); }}",
                "        rise_transition (scalar) { values (\"0.020\"); }",
                "        fall_transition (scalar) { values (\"0.020\"); }",
                "      }",
            ]
        lines.append("    }")
    lines.append("  }")
    return lines


def verilog_stub(name, kind, width, depth):
    ports = []
    for port, role, spec in PORTS[kind]:
        bits = port_width(spec, width, depth)
        direction = "output" if role == "output" else "input"
        vector = f"[{bits - 1}:0] " if bits > 1 else ""
        ports.append(f"    {direction} {vector}{port}")
    return ["(* blackbox *)", f"module {name} ("] + [",\n".join(ports)] + [");", "endmodule", ""]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("shapes", type=pathlib.Path, help="lines of kind width depth")
    parser.add_argument("--lib-dir", type=pathlib.Path, required=True)
    parser.add_argument("--liberty", type=pathlib.Path, required=True)
    parser.add_argument("--verilog", type=pathlib.Path, required=True)
    parser.add_argument("--table", type=pathlib.Path, required=True)
    args = parser.parse_args()

    shapes = []
    for line in args.shapes.read_text().split("\n"):
        if not line.strip():
            continue
        fields = line.split()
        if len(fields) != 3 or fields[0] not in PORTS:
            sys.exit(f"ram_model: cannot parse shape line '{line}'")
        shapes.append((fields[0], int(fields[1]), int(fields[2])))
    shapes = sorted(set(shapes))

    widths = sorted({w for kind, width, depth in shapes for spec in ("width", "addr")
                     for w in [port_width(spec, width, depth)] if w > 1})
    liberty = [
        "library (wz_ram_models) {",
        "  delay_model : table_lookup;",
        "  time_unit : \"1ns\";",
        "  voltage_unit : \"1V\";",
        "  current_unit : \"1uA\";",
        "  capacitive_load_unit (1, pf);",
        "  pulling_resistance_unit : \"1kohm\";",
        "  nom_process : 1;",
        "  nom_temperature : 100;",
        "  nom_voltage : 0.63;",
        "  input_threshold_pct_rise : 50;",
        "  input_threshold_pct_fall : 50;",
        "  output_threshold_pct_rise : 50;",
        "  output_threshold_pct_fall : 50;",
        "  slew_lower_threshold_pct_rise : 20;",
        "  slew_lower_threshold_pct_fall : 20;",
        "  slew_upper_threshold_pct_rise : 80;",
        "  slew_upper_threshold_pct_fall : 80;",
    ]
    for bits in widths:
        liberty += [
            f"  type (bus{bits}) {{",
            "    base_type : array;",
            "    data_type : bit;",
            f"    bit_width : {bits};",
            f"    bit_from : {bits - 1};",
            "    bit_to : 0;",
            "    downto : true;",
            "  }",
        ]
    verilog = []
    table = ["shape\tmacro\ttiles\tbound"]
    for kind, width, depth in shapes:
        name = f"wz_ram_{kind}_w{width}_d{depth}"
        macro, bound = macro_for(kind, depth)
        macro_width = int(macro.split("x")[-1])
        tiles = math.ceil(width / macro_width)
        timing = macro_timing(args.lib_dir, macro)
        liberty += liberty_cell(name, kind, width, depth, timing)
        verilog += verilog_stub(name, kind, width, depth)
        table.append(f"{name}\t{macro}\t{tiles}\t{'yes' if bound else 'no'}")
    liberty.append("}")
    args.liberty.write_text("\n".join(liberty) + "\n")
    args.verilog.write_text("\n".join(verilog))
    args.table.write_text("\n".join(table) + "\n")


if __name__ == "__main__":
    main()
