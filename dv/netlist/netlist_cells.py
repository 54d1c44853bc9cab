#!/usr/bin/env python3
"""Write a Yosys netlist with every standard cell as the Verilog of its Liberty function.

Verilator inlines cell instances in a time that grows with the square of the
cells in a module, so a netlist of a million instances does not finish. Plain
assignments and flip-flops build in about linear time.
"""
import argparse
import gzip
import re
import sys

GROUP = re.compile(r"^\s*(\w+)\s*\(([^)]*)\)\s*\{")
ATTRIBUTE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;')
INSTANCE = re.compile(r"^\s+(\S+)\s+(\S+|\\\S+ )\s*\($")
CONNECTION = re.compile(r"^\s+\.(\w+)\((.*)\),?$")
TOKEN = re.compile(r"\s*([A-Za-z_]\w*|[01]|[!*+()])")
OPERATORS = {"!": "~", "*": " & ", "+": " | ", "(": "(", ")": ")"}
LONG_LINE = 10000


def read_liberty(path):
    """Cells with their pin directions and functions and their ff groups."""
    cells = {}
    stack = []
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as lib:
        for line in lib:
            group = GROUP.match(line)
            if group:
                kind, name = group.group(1), group.group(2).strip().strip('"')
                parent = stack[-1][0] if stack else ""
                if kind == "cell":
                    cells[name] = {"pins": {}, "ff": None, "other": False}
                elif parent == "cell":
                    cell = cells[stack[-1][1]]
                    if kind == "pin":
                        cell["pins"][name] = {}
                    elif kind == "ff":
                        cell["ff"] = {"vars": [v.strip() for v in name.split(",")]}
                    elif kind in ("latch", "statetable", "bus"):
                        cell["other"] = True
                stack.append((kind, name))
                if line.count("}") >= line.count("{"):
                    stack.pop()
                continue

            attribute = ATTRIBUTE.match(line)
            if attribute and len(stack) >= 2 and stack[-2][0] == "cell":
                cell = cells[stack[-2][1]]
                kind, name = stack[-1]
                if kind == "pin":
                    cell["pins"][name][attribute.group(1)] = attribute.group(2).strip()
                elif kind == "ff":
                    cell["ff"][attribute.group(1)] = attribute.group(2).strip()
            opened = line.count("{") - line.count("}")
            if opened > 0:
                stack.extend([("", "")] * opened)
            for _ in range(-opened):
                stack.pop()
    return cells


def expression(function, nets, cell):
    """The Liberty function in Verilog, with each pin replaced by its net."""
    text = []
    position = 0
    previous = None
    while position < len(function):
        token = TOKEN.match(function, position)
        if not token:
            sys.exit(f"{cell}: cannot read the function {function!r}")
        value = token.group(1)
        position = token.end()
        operand = value not in OPERATORS
        if operand and previous is not None and previous not in ("!", "*", "+", "("):
            sys.exit(f"{cell}: implicit operator in the function {function!r}")
        if value in nets:
            text.append(f"({nets[value]})")
        elif value in ("0", "1"):
            text.append(f"1'b{value}")
        elif not operand:
            text.append(OPERATORS[value])
        else:
            sys.exit(f"{cell}: unknown name {value} in the function {function!r}")
        previous = value
    return "".join(text)


def edge(function, cell):
    """Sensitivity and condition of an asynchronous pin such as !RESETN."""
    match = re.fullmatch(r"\s*(!?)\s*(\w+)\s*", function)
    if not match:
        sys.exit(f"{cell}: cannot read the asynchronous term {function!r}")
    low = match.group(1) == "!"
    return ("negedge" if low else "posedge"), match.group(2), low


def flop(cell, spec, nets, state):
    """An always block for the ff group, and the output pins from its state."""
    ff = spec["ff"]
    clock = ff["clocked_on"].replace(" ", "")
    clock_edge = "negedge" if clock.startswith("!") else "posedge"
    triggers = [f"{clock_edge} {nets[clock.lstrip('!')]}"]
    branches = []
    controls = [("clear", "1'b0"), ("preset", "1'b1")]
    if ff.get("clear_preset_var1", "L") == "H":
        controls.reverse()
    for name, value in controls:
        if name not in ff:
            continue
        sense, pin, low = edge(ff[name], cell)
        if pin not in nets:
            sys.exit(f"{cell}: {pin} is not connected")
        triggers.append(f"{sense} {nets[pin]}")
        branches.append((f"{'!' if low else ''}({nets[pin]})", value))
    lines = [f"  reg {state};", f"  always @({' or '.join(triggers)})"]
    keyword = "if"
    for condition, value in branches:
        lines.append(f"    {keyword} ({condition}) {state} <= {value};")
        keyword = "else if"
    next_state = expression(ff["next_state"], nets, cell)
    lines.append(f"    {'else ' if branches else ''}{state} <= {next_state};")
    state_true, state_false = ff["vars"]
    for pin, attributes in spec["pins"].items():
        if attributes.get("direction") != "output" or not nets.get(pin):
            continue
        function = attributes.get("function", "").strip()
        if function == state_true:
            lines.append(f"  assign {nets[pin]} = {state};")
        elif function == state_false:
            lines.append(f"  assign {nets[pin]} = ~{state};")
        else:
            sys.exit(f"{cell}: output {pin} has the function {function!r}")
    return lines


def convert(cell, name, nets, library):
    spec = library[cell]
    if spec["other"]:
        sys.exit(f"{cell} ({name}): latches and clock gates are not modelled")
    if spec["ff"]:
        return flop(cell, spec, nets, name.rstrip() + "$state ")
    lines = []
    for pin, attributes in spec["pins"].items():
        if attributes.get("direction") != "output" or not nets.get(pin):
            continue
        if "function" not in attributes:
            sys.exit(f"{cell}: output {pin} has no function")
        lines.append(f"  assign {nets[pin]} = {expression(attributes['function'], nets, cell)};")
    return lines


def split_long(line):
    """Break a long concatenation after its commas, since Verilator reads at most 40,000 tokens a line."""
    if len(line) <= LONG_LINE:
        return line
    return line.replace(" , ", " ,\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("liberty", nargs="+")
    args = parser.parse_args()

    library = {}
    for path in args.liberty:
        library.update(read_liberty(path))

    converted = 0
    kept = {}
    with open(args.netlist) as source, open(args.out, "w") as out:
        lines = iter(source)
        for line in lines:
            instance = INSTANCE.match(line)
            if not instance or instance.group(1) not in library:
                if instance and instance.group(1).endswith("_ASAP7_75t_R"):
                    sys.exit(f"{instance.group(1)}: not in the Liberty files")
                if instance and not instance.group(1).startswith("\\"):
                    kept[instance.group(1)] = kept.get(instance.group(1), 0) + 1
                out.write(split_long(line))
                continue

            # One connection per line, up to the closing bracket
            cell, name = instance.group(1), instance.group(2)
            nets = {}
            for body in lines:
                if body.strip() == ");":
                    break
                connection = CONNECTION.match(body)
                if not connection:
                    sys.exit(f"{name}: cannot read the connection {body.strip()!r}")
                nets[connection.group(1)] = connection.group(2).strip()
            # An escaped name needs the space that ends it
            nets = {pin: f"{net} " if net.startswith("\\") else net for pin, net in nets.items()}
            for text in convert(cell, name, nets, library):
                out.write(text + "\n")
            converted += 1

    print(f"{converted} cells written as assignments and flip-flops")
    for cell, count in sorted(kept.items()):
        print(f"{count} instances of {cell} kept")


if __name__ == "__main__":
    main()
