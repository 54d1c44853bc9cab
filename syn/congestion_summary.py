#!/usr/bin/env python3
"""Where the global route overflows: a summary of the router's congestion report."""

import argparse
import re
import sys
from collections import Counter
from pathlib import Path

TYPE = re.compile(r"^violation type:\s*(.*)$")
SOURCES = re.compile(r"^srcs:\s*(.*)$")
INFO = re.compile(r"^(?:comment|congestion information):\s*(.*)$")
BOX = re.compile(
    r"^bbox\s*=\s*\(\s*(-?[0-9.]+),\s*(-?[0-9.]+)\s*\)\s*-\s*\(\s*(-?[0-9.]+),\s*(-?[0-9.]+)\s*\)"
    r"\s*on\s+Layer\s+(\S+)$"
)
NUMBERS = re.compile(r"(capacity|usage|overflow)\s*:\s*(-?\d+)")


def parse(path):
    entries = []
    entry = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line:
            continue
        match = TYPE.match(line)
        if match:
            entry = {"type": match.group(1), "nets": [], "info": {}}
            entries.append(entry)
            continue
        if entry is None:
            raise ValueError(f"{path.name}:{number}: text before the first violation")
        match = SOURCES.match(line)
        if match:
            entry["nets"] = [word[4:] if word.startswith("net:") else word for word in match.group(1).split()]
            continue
        match = INFO.match(line)
        if match:
            entry["info"].update({key: int(value) for key, value in NUMBERS.findall(match.group(1))})
            continue
        match = BOX.match(line)
        if match:
            x1, y1, x2, y2 = (float(value) for value in match.groups()[:4])
            entry["box"] = (x1, y1, x2, y2)
            entry["layer"] = match.group(5)
            continue
        raise ValueError(f"{path.name}:{number}: cannot parse '{raw}'")
    for entry in entries:
        if "box" not in entry:
            raise ValueError(f"{path.name}: a violation of type {entry['type']} has no bbox")
    return entries


def instances_inside(path, entries):
    # Bin the congested cells on a grid of their own size for a quick lookup
    size = max(max(e["box"][2] - e["box"][0], e["box"][3] - e["box"][1]) for e in entries)
    bins = {}
    for entry in entries:
        x1, y1, x2, y2 = entry["box"]
        bins.setdefault((int(x1 // size), int(y1 // size)), []).append(entry["box"])
    masters = Counter()
    groups = Counter()
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 4:
            raise ValueError(f"{path.name}:{number}: cannot parse '{line}'")
        name, master = words[0], words[1]
        x, y = float(words[2]), float(words[3])
        key = (int(x // size), int(y // size))
        found = False
        for dx in (-1, 0):
            for dy in (-1, 0):
                for x1, y1, x2, y2 in bins.get((key[0] + dx, key[1] + dy), []):
                    if x1 <= x <= x2 and y1 <= y <= y2:
                        found = True
        if not found:
            continue
        masters[re.sub(r"_ASAP7.*$", "", master)] += 1
        if not re.match(r"^(_\d+_|hold\d+|place\d+|input\d+|output\d+|rebuffer\d+|split\d+|wire\d+|load_slew\d+|max_length\d+|TAP_|PHY_|FILLER|clkbuf|clkload)", name):
            groups[re.sub(r"\\?\[\d+\\?\]", "", re.sub(r"\$_[A-Z0-9_]+_$", "", name))] += 1
    return masters, groups


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("report", type=Path)
    parser.add_argument("--grid", type=int, default=8, help="map cells per side")
    parser.add_argument("--nets", type=Path, help="write the most named nets here, one per line")
    parser.add_argument("--top", type=int, default=40)
    parser.add_argument("--instances", type=Path, help="instance positions from congestion_nets.tcl")
    args = parser.parse_args()

    try:
        entries = parse(args.report)
    except (OSError, ValueError) as error:
        print(f"error: {error}")
        return 1
    if not entries:
        print("error: the report lists no congestion")
        return 1

    print(f"{len(entries)} congested cells of the routing grid")
    layers = Counter()
    overflow = Counter()
    for entry in entries:
        layers[(entry["layer"], entry["type"])] += 1
        overflow[(entry["layer"], entry["type"])] += entry["info"].get("overflow", 0)
    print("\nlayer  direction                 cells  overflow")
    for key in sorted(layers):
        print(f"{key[0]:<6} {key[1]:<24} {layers[key]:>6} {overflow[key]:>9}")

    xs = [value for entry in entries for value in (entry["box"][0], entry["box"][2])]
    ys = [value for entry in entries for value in (entry["box"][1], entry["box"][3])]
    x0, x1, y0, y1 = min(xs), max(xs), min(ys), max(ys)
    print(f"\ncongested region ({x0:.1f}, {y0:.1f}) to ({x1:.1f}, {y1:.1f}) um")
    grid = [[0] * args.grid for _ in range(args.grid)]
    for entry in entries:
        bx = (entry["box"][0] + entry["box"][2]) / 2
        by = (entry["box"][1] + entry["box"][3]) / 2
        column = min(args.grid - 1, int((bx - x0) / max(x1 - x0, 1e-9) * args.grid))
        row = min(args.grid - 1, int((by - y0) / max(y1 - y0, 1e-9) * args.grid))
        grid[row][column] += entry["info"].get("overflow", 1)
    print("overflow by region, top row is the top of that region")
    for row in reversed(grid):
        print(" ".join(f"{value:>6}" for value in row))

    nets = Counter(net for entry in entries for net in entry["nets"])
    print(f"\n{len(nets)} nets pass the congested cells, most named first")
    for net, count in nets.most_common(args.top):
        print(f"{count:>6}  {net}")
    if args.instances:
        try:
            inside = instances_inside(args.instances, entries)
        except (OSError, ValueError) as error:
            print(f"error: {error}")
            return 1
        masters, groups = inside
        print(f"\n{sum(masters.values())} instances sit in congested cells, by cell type")
        for master, count in masters.most_common(args.top):
            print(f"{count:>6}  {master}")
        print("\nnamed instances in congested cells, by name with bit indices left out")
        for group, count in groups.most_common(args.top):
            print(f"{count:>6}  {group}")
    if args.nets:
        args.nets.write_text("".join(f"{net}\n" for net, _ in nets.most_common(args.top * 10)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
