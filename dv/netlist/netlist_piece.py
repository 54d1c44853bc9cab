#!/usr/bin/env python3
"""Swap instances of a hierarchical Yosys netlist for their RTL modules."""
import argparse
import re
import sys

MODULE = re.compile(r"^module\s+\\?(\S+?)\s*\(")
CELL = re.compile(r"^\s+\S+_ASAP7_75t_R\s")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--path", action="append", default=[],
                        help="instance path, for example hk_tx4.u_loop.u_lf, once per instance "
                        "(none copies the whole netlist)")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    # Yosys names a kept module <RTL name>$<instance path>
    def in_subtree(name):
        if "$" not in name:
            return False
        path = name.split("$", 1)[1]
        return any(path == top or path.startswith(top + ".") for top in args.path)

    # An empty pattern would match every kept module, so no paths match nothing
    paths = "|".join(re.escape(path) for path in args.path) or "(?!)"
    instance = re.compile(r"^(\s+)\\(\w+)\$(" + paths + r")(\s)")

    kept_cells = 0
    dropped_cells = 0
    dropped_modules = 0
    swapped = 0
    pending = []
    dropping = False
    with open(args.netlist) as source, open(args.out, "w") as out:
        for line in source:
            if dropping:
                if CELL.match(line):
                    dropped_cells += 1
                if line.startswith("endmodule"):
                    dropping = False
                continue

            # Attributes wait for the line they belong to
            if line.startswith("(*"):
                pending.append(line)
                continue
            match = MODULE.match(line)
            if match and in_subtree(match.group(1)):
                dropping = True
                dropped_modules += 1
                pending = []
                continue
            out.writelines(pending)
            pending = []

            rtl = instance.match(line)
            if rtl:
                line = rtl.group(1) + rtl.group(2) + rtl.group(4) + line[rtl.end():]
                swapped += 1
            elif CELL.match(line):
                kept_cells += 1
            out.write(line)

    if swapped != len(args.path) or dropped_modules < len(args.path):
        sys.exit(f"{' '.join(args.path)}: {swapped} instances and {dropped_modules} modules "
                 "found, expected each instance and its modules")
    print(f"{' '.join(args.path) or 'nothing'} taken from the RTL: {dropped_modules} netlist modules with "
          f"{dropped_cells} cells left out, {kept_cells} cells kept")


if __name__ == "__main__":
    main()
