#!/usr/bin/env python3
import argparse
import gzip
import re
import sys
from typing import NamedTuple

TOKEN = re.compile(r'[ \t\r]*(?:(\n)|(\()|(\))|(\{)|(\})|(;)|(:)|(,)|("(?:[^"\\]|\\.)*")|([^\s(){};:,"]+))')


def read_text(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return text.replace("\\\n", " ")


def tokens(text):
    position = 0
    length = len(text)
    while position < length:
        match = TOKEN.match(text, position)
        if not match:
            if text[position:].strip() == "":
                return
            raise ValueError(f"cannot tokenize near {text[position:position + 40]!r}")
        position = match.end()
        yield match.group(match.lastindex)


class Group:
    def __init__(self, kind, args):
        self.kind = kind
        self.args = args
        self.attrs = {}
        self.groups = []


def parse(text):
    # A simple attribute ends at its semicolon or, where the file leaves that
    # out (the INVBUF library does), at the end of the line.
    stream = []
    line_ends = set()
    for word in tokens(text):
        if word == "\n":
            line_ends.add(len(stream) - 1)
        else:
            stream.append(word)
    index = 0

    def parse_body(group):
        nonlocal index
        while index < len(stream):
            word = stream[index]
            if word == "}":
                index += 1
                return
            if word == ";":
                index += 1
                continue
            following = stream[index + 1]
            if following == ":":
                value = []
                index += 2
                while stream[index] not in (";", "}"):
                    value.append(stream[index])
                    index += 1
                    if index - 1 in line_ends:
                        break
                if stream[index] == ";":
                    index += 1
                group.attrs[word] = " ".join(value).strip('"')
                continue
            if following == "(":
                index += 2
                args = []
                while stream[index] != ")":
                    if stream[index] != ",":
                        args.append(stream[index].strip('"'))
                    index += 1
                index += 1
                if index < len(stream) and stream[index] == "{":
                    index += 1
                    child = Group(word, args)
                    group.groups.append(child)
                    parse_body(child)
                elif index < len(stream) and stream[index] == ";":
                    index += 1
                continue
            raise ValueError(f"unexpected token {word!r} before {following!r}")

    root = Group("root", [])
    parse_body(root)
    return root


# EXPRESSIONS
class Expression:
    def __init__(self, text, pins):
        self.items = re.findall(r"[A-Za-z_][A-Za-z0-9_]*|[01]|[!'()*&+|^]", text)
        if "".join(self.items) != re.sub(r"\s+", "", text):
            raise ValueError(f"unknown characters in {text!r}")
        self.pins = pins
        self.index = 0

    def peek(self):
        return self.items[self.index] if self.index < len(self.items) else None

    def take(self):
        item = self.peek()
        self.index += 1
        return item

    def convert(self):
        result = self.parse_or()
        if self.peek() is not None:
            raise ValueError(f"trailing {self.peek()!r}")
        return result

    def parse_or(self):
        terms = [self.parse_xor()]
        while self.peek() in ("+", "|"):
            self.take()
            terms.append(self.parse_xor())
        return terms[0] if len(terms) == 1 else "(" + " | ".join(terms) + ")"

    def parse_xor(self):
        terms = [self.parse_and()]
        while self.peek() == "^":
            self.take()
            terms.append(self.parse_and())
        return terms[0] if len(terms) == 1 else "(" + " ^ ".join(terms) + ")"

    def parse_and(self):
        terms = [self.parse_unary()]
        while self.peek() is not None and self.peek() not in ("+", "|", "^", ")"):
            if self.peek() in ("*", "&"):
                self.take()
            terms.append(self.parse_unary())
        return terms[0] if len(terms) == 1 else "(" + " & ".join(terms) + ")"

    def parse_unary(self):
        if self.peek() == "!":
            self.take()
            result = "~" + self.parse_unary()
        else:
            result = self.parse_primary()
        while self.peek() == "'":
            self.take()
            result = "~" + result
        return result

    def parse_primary(self):
        item = self.take()
        if item == "(":
            inner = self.parse_or()
            if self.take() != ")":
                raise ValueError("unbalanced parentheses")
            return inner
        if item in ("0", "1"):
            return "1'b" + item
        if item is None or item not in self.pins:
            raise ValueError(f"unknown operand {item!r}")
        return item


def convert(text, pins):
    return Expression(text, pins).convert()


def edge(text, pins, what):
    match = re.fullmatch(r"\s*(!?)\s*\(?\s*([A-Za-z_][A-Za-z0-9_]*)\s*\)?\s*", text)
    if not match or match.group(2) not in pins:
        raise ValueError(f"{what} {text!r} is not a single pin")
    inverted, pin = match.groups()
    return ("negedge " if inverted else "posedge ") + pin, convert(text, pins)


PRESET_VALUES = {"L": "1'b0", "H": "1'b1"}


def state_model(group, pins):
    state, state_bar = group.args
    operator = "<=" if group.kind == "ff" else "="

    def load(first, second):
        return f"{{{state}, {state_bar}}} {operator} {{{first}, {second}}};"

    events = []
    if group.kind == "ff":
        events.append(edge(group.attrs["clocked_on"], pins, "clocked_on")[0])
    controls = []
    for attribute in ("clear", "preset"):
        text = group.attrs.get(attribute)
        if text is None:
            controls.append(None)
        elif group.kind == "ff":
            event, active = edge(text, pins, attribute)
            events.append(event)
            controls.append(active)
        else:
            controls.append(convert(text, pins))
    clear, preset = controls

    branches = []
    if clear and preset:
        both = [PRESET_VALUES.get(group.attrs.get(f"clear_preset_var{index}"), "1'bx") for index in (1, 2)]
        branches.append(f"if ({clear} & {preset}) {load(*both)}")
    if clear:
        branches.append(f"if ({clear}) " + load("1'b0", "1'b1"))
    if preset:
        branches.append(f"if ({preset}) " + load("1'b1", "1'b0"))
    if group.kind == "ff":
        next_state = convert(group.attrs["next_state"], pins)
        update = load(next_state, f"~({next_state})")
        header = f"  always @({' or '.join(events)})"
    else:
        data = convert(group.attrs["data_in"], pins)
        update = f"if ({convert(group.attrs['enable'], pins)}) " + load(data, f"~({data})")
        header = "  always @*"
    lines = [f"  reg {state}, {state_bar};", header, "    " + "\n    else ".join(branches + [update])]

    # Releasing one of clear and preset while the other is held must apply
    # the other, which the edges above do not see.
    if group.kind == "ff" and clear and preset:
        releases = [event.replace("negedge", "release").replace("posedge", "negedge").replace("release", "posedge")
                    for event in events[1:]]
        lines += [f"  always @({' or '.join(releases)})", "    " + "\n    else ".join(branches)]
    return lines


# CELLS
class Cell(NamedTuple):
    text: str
    inputs: list
    outputs: list
    clocks: list
    controls: list
    states: list
    lines: list  # module body, in terms of the pin and state names


def read_cells(paths, suffix=""):
    models = {}
    skipped = []
    for path in paths:
        for library in parse(read_text(path)).groups:
            for cell in library.groups:
                if cell.kind != "cell" or cell.args[0] in models:
                    continue
                try:
                    models[cell.args[0]] = cell_model(cell, suffix)
                except (ValueError, KeyError) as problem:
                    skipped.append(f"{cell.args[0]}: {problem}")
    return models, skipped


def cell_model(cell, suffix=""):
    inputs = []
    outputs = {}
    for group in cell.groups:
        if group.kind != "pin":
            continue
        name = group.args[0]
        direction = group.attrs.get("direction")
        if direction == "input":
            inputs.append(name)
        elif direction == "output":
            if "function" not in group.attrs:
                raise ValueError(f"output {name} has no function")
            if "three_state" in group.attrs:
                raise ValueError(f"output {name} is three-state")
            outputs[name] = group.attrs["function"]
        else:
            raise ValueError(f"pin {name} has direction {direction}")

    # A cell that cannot be translated is left out, so a netlist using it
    # fails to elaborate instead of simulating wrongly.
    if any(group.kind in ("statetable", "bus", "bundle") for group in cell.groups):
        raise ValueError("statetable, bus or bundle")

    lines = []
    states = []
    clocks = []
    controls = []
    for group in cell.groups:
        if group.kind in ("ff", "latch"):
            states += group.args
            lines += state_model(group, set(inputs))
            timing = group.attrs.get("clocked_on") or group.attrs.get("enable")
            clocks += [pin for pin in inputs if re.search(rf"\b{pin}\b", timing)]
            for attribute in ("clear", "preset"):
                text = group.attrs.get(attribute, "")
                controls += [pin for pin in inputs if re.search(rf"\b{pin}\b", text)]

    known = set(inputs) | set(states)
    for name, function in outputs.items():
        lines.append(f"  assign {name} = {convert(function, known)};")

    ports = list(outputs) + inputs
    head = [f"module {cell.args[0]}{suffix} ({', '.join(ports)});"]
    if outputs:
        head.append(f"  output {', '.join(outputs)};")
    if inputs:
        head.append(f"  input {', '.join(inputs)};")
    text = "\n".join(head + lines + ["endmodule", ""])
    return Cell(text, inputs, list(outputs), clocks, controls, states, lines)


# CELL CHECK
def bench(cells, suffix, steps):
    # Each step toggles the clock, flips one clear or preset pin or draws the
    # other inputs, never two of these, because the PDK's tables resolve
    # simultaneous changes by event order. A step is compared only when the
    # PDK's output is known, and a cell compared in under a quarter of the
    # steps fails.
    lines = ["module tb_gl_cells;", "  integer failures = 0;", "  integer reports = 0;", ""]
    for index, (name, cell) in enumerate(sorted(cells.items())):
        inputs, outputs, clocks, controls = cell.inputs, cell.outputs, cell.clocks, cell.controls
        lines.append(f"  // {name}")
        width = max(len(inputs), 1)
        lines.append(f"  reg [{width - 1}:0] in_{index} = 'x;")
        lines.append(f"  integer compared_{index} = 0;")
        lines.append(f"  integer errors_{index} = 0;")
        for side in ("ref", "fn"):
            lines.append(f"  wire [{len(outputs) - 1}:0] {side}_{index};")
        for side, module in (("ref", name), ("fn", name + suffix)):
            connections = [f".{pin}(in_{index}[{bit}])" for bit, pin in enumerate(inputs)]
            connections += [f".{pin}({side}_{index}[{bit}])" for bit, pin in enumerate(outputs)]
            lines.append(f"  {module} u_{side}_{index} ({', '.join(connections)});")
        clock_mask = sum(1 << inputs.index(pin) for pin in clocks)
        control_bits = [inputs.index(pin) for pin in controls]
        held = clock_mask | sum(1 << bit for bit in control_bits)
        choices = ["      case ($urandom % 3)"]
        if clock_mask:
            choices.append(f"        0: in_{index} = in_{index} ^ {width}'d{clock_mask};")
        if control_bits:
            flips = " : ".join(f"($urandom % {len(control_bits) - position} == 0) ? {width}'d{1 << bit}"
                              for position, bit in enumerate(control_bits[:-1]))
            last = f"{width}'d{1 << control_bits[-1]}"
            choices.append(f"        1: in_{index} = in_{index} ^ ({flips + ' : ' if flips else ''}{last});")
        choices += [f"        default: in_{index} = (in_{index} & {width}'d{held}) | ($urandom & ~{width}'d{held});", "      endcase"]
        lines += [
            "  initial begin",
            "    #1;",
            f"    in_{index} = $urandom;",
            f"    repeat ({steps}) begin",
            *choices,
            "      #1;",
            f"      if (^ref_{index} !== 1'bx) begin",
            f"        compared_{index} = compared_{index} + 1;",
            f"        if (ref_{index} !== fn_{index}) begin",
            f"          errors_{index} = errors_{index} + 1;",
            "          reports = reports + 1;",
            f"          if (reports < 40) $display(\"MISMATCH {name} inputs %b reference %b model %b\", in_{index}, ref_{index}, fn_{index});",
            "        end",
            "      end",
            "    end",
            f"    if (compared_{index} < {steps // 4})",
            f"      $display(\"FAIL {name} compared only %0d of {steps} steps\", compared_{index});",
            f"    else if (errors_{index} != 0)",
            f"      $display(\"FAIL {name} differs in %0d of %0d steps\", errors_{index}, compared_{index});",
            f"    if (compared_{index} < {steps // 4} || errors_{index} != 0) failures = failures + 1;",
            "  end",
            "",
        ]
    lines += [
        "  initial begin",
        f"    #{steps + 10};",
        f"    $display(\"%0d passed, %0d failed\", {len(cells)} - failures, failures);",
        "    $finish;",
        "  end",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description="Write functional cell models from Liberty files.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--suffix", default="", help="appended to every module name")
    parser.add_argument("--bench", help="also write a testbench against the PDK's models")
    parser.add_argument("--steps", type=int, default=2000)
    parser.add_argument("libs", nargs="+")
    options = parser.parse_args()

    models, skipped = read_cells(options.libs, options.suffix)

    with open(options.out, "w") as handle:
        handle.write("// Functional cell models written by dv/gl/cells.py from the Liberty files.\n")
        handle.write("\n".join(models[name].text for name in sorted(models)))
    if options.bench:
        with open(options.bench, "w") as handle:
            handle.write(bench(models, options.suffix, options.steps))
    for line in skipped:
        print(f"left out {line}", file=sys.stderr)
    print(f"{len(models)} cell models, {len(skipped)} left out")


if __name__ == "__main__":
    main()
