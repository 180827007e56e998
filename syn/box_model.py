#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

# A boxed unit was timed on its own with the SDC's port delays. Its port
# slacks from that run give, per bus, how late an input may arrive and when
# an output is valid, and these become the arcs of the box's cell. A bus with
# no timed path gets no arc.


def sdc_budget(path):
    text = path.read_text()
    period = re.search(r"set clk_period (\d+(?:\.\d+)?)", text)
    input_delay = re.search(r"set_input_delay -max \[expr \{\$clk_period \* ([0-9.]+)\}\]", text)
    output_delay = re.search(r"set_output_delay -max \[expr \{\$clk_period \* ([0-9.]+)\}\]", text)
    if not (period and input_delay and output_delay):
        sys.exit(f"box_model: cannot read the period and port delays from {path}")
    uncertainty = re.search(r"set_clock_uncertainty -setup ([0-9.]+)", text)
    if not uncertainty:
        sys.exit(f"box_model: cannot read the setup uncertainty from {path}")
    period = float(period.group(1))
    return (period, period * float(input_delay.group(1)), period * float(output_delay.group(1)),
            float(uncertainty.group(1)))


def port_slacks(path):
    slacks = {}
    for line in path.read_text().split("\n"):
        if not line.strip():
            continue
        fields = line.split()
        if len(fields) != 3 or fields[1] not in ("input", "output"):
            sys.exit(f"box_model: cannot parse '{line}' in {path}")
        slacks[fields[0]] = None if fields[2] == "none" else float(fields[2])
    return slacks


def module_ports(netlist, name):
    text = netlist.read_text()
    match = re.search(r"^module " + re.escape(name) + r"\(.*?^endmodule", text, re.S | re.M)
    if not match:
        sys.exit(f"box_model: module {name} not found in {netlist}")
    ports = []
    for line in match.group(0).split("\n"):
        port = re.match(r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);", line)
        if port:
            direction, high, low, port_name = port.groups()
            if high is not None and low != "0":
                sys.exit(f"box_model: port {port_name} does not end at bit 0")
            ports.append((direction, int(high) + 1 if high is not None else 1, port_name))
    if not ports:
        sys.exit(f"box_model: no ports found for {name}")
    return ports


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=pathlib.Path)
    parser.add_argument("module")
    parser.add_argument("--sdc", type=pathlib.Path, required=True)
    parser.add_argument("--port-slack", type=pathlib.Path, required=True)
    parser.add_argument("--liberty", type=pathlib.Path, required=True)
    parser.add_argument("--verilog", type=pathlib.Path, required=True)
    parser.add_argument("--clock", default="clk_i")
    parser.add_argument("--reset", default="rst_ni")
    args = parser.parse_args()

    period, input_delay, output_delay, uncertainty = sdc_budget(args.sdc)
    slacks = port_slacks(args.port_slack)
    ports = module_ports(args.netlist, args.module)
    names = {name for _, _, name in ports}
    if args.clock not in names:
        sys.exit(f"box_model: {args.module} has no clock port {args.clock}")
    missing = names - set(slacks)
    if missing:
        sys.exit(f"box_model: no slack for {' '.join(sorted(missing))}")
    widths = sorted({bits for _, bits, _ in ports if bits > 1})
    liberty = [
        f"library ({args.module}_box) {{",
        "  delay_model : table_lookup;",
        "  time_unit : \"1ns\";",
        "  voltage_unit : \"1V\";",
        "  current_unit : \"1uA\";",
        "  capacitive_load_unit (1, pf);",
        "  pulling_resistance_unit : \"1kohm\";",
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
    liberty += [f"  cell ({args.module}) {{", "    dont_touch : true;", "    dont_use : true;"]
    for direction, bits, name in ports:
        head = f"bus ({name})" if bits > 1 else f"pin ({name})"
        liberty.append(f"    {head} {{")
        if bits > 1:
            liberty.append(f"      bus_type : bus{bits};")
        if name == args.clock:
            liberty += ["      direction : input;", "      clock : true;", "      capacitance : 0.005;"]
        elif name == args.reset:
            liberty += ["      direction : input;", "      capacitance : 0.005;"]
        elif slacks[name] is None:
            liberty += [f"      direction : {direction};", "      capacitance : 0.005;"]
        elif direction == "input":
            setup_ns = (period - uncertainty - input_delay - slacks[name]) / 1000.0
            liberty += [
                "      direction : input;",
                "      capacitance : 0.005;",
                "      timing () {",
                f"        related_pin : \"{args.clock}\";",
                "        timing_type : setup_rising;",
                f"        rise_constraint (scalar) {{ values (\"{setup_ns:.4f}\"); }}",
                f"        fall_constraint (scalar) {{ values (\"{setup_ns:.4f}\"); }}",
                "      }",
            ]
        else:
            output_ns = (period - uncertainty - output_delay - slacks[name]) / 1000.0
            liberty += [
                "      direction : output;",
                "      max_capacitance : 0.500;",
                "      timing () {",
                f"        related_pin : \"{args.clock}\";",
                "        timing_type : rising_edge;",
                f"        cell_rise (scalar) {{ values (\"{output_ns:.4f}\"); }}",
                f"        cell_fall (scalar) {{ values (\"{output_ns:.4f}\"); }}",
                "        rise_transition (scalar) { values (\"0.020\"); }",
                "        fall_transition (scalar) { values (\"0.020\"); }",
                "      }",
            ]
        liberty.append("    }")
    liberty += ["  }", "}"]

    verilog = ["(* blackbox *)", f"module {args.module} ("]
    declarations = []
    for direction, bits, name in ports:
        vector = f"[{bits - 1}:0] " if bits > 1 else ""
        declarations.append(f"    {direction} {vector}{name}")
    verilog += [",\n".join(declarations), ");", "endmodule", ""]

    args.liberty.write_text("\n".join(liberty) + "\n")
    args.verilog.write_text("\n".join(verilog))


if __name__ == "__main__":
    main()
