#!/usr/bin/env python3
"""Results table of the unit layouts, with a nonzero exit on any miss."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"

# Flow metrics of the finished layout
METRICS = {
    "cells": "finish__design__instance__count__stdcell",
    "area": "finish__design__instance__area",
    "util": "finish__design__instance__utilization",
    "drc": "detailedroute__route__drc_errors",
    "setup_ws": "finish__timing__setup__ws",
    "hold_ws": "finish__timing__hold__ws",
}

# Last line of the global router's congestion table
OVERFLOW_LINE = re.compile(r"^Total\s+\d+\s+\d+\s+[0-9.]+%\s+(\d+)\s*/\s*(\d+)\s*/\s*(\d+)\s*$")

# The loop closures measure their port budgets from the clock pin of a
# harness register (-reference_pin)
DELAY_LINE = re.compile(
    r"^set_(input|output)_delay\s+(-?[0-9.]+)\s+-clock\s+\[get_clocks\s+\{(\S+)\}\]"
    r"((?:\s+-(?:min|max|add_delay|rise|fall|reference_pin\s+\[get_pins\s+\{[^}]+\}\]))*)"
    r"\s+\[get_ports\s+\{([^}]+)\}\]$"
)


class Miss(Exception):
    pass


def folders(work, design):
    base = work / design
    tail = Path(PLATFORM) / design / VARIANT
    return base, base / "reports" / tail, base / "results" / tail, base / "logs" / tail


def read_metrics(reports):
    path = reports / "metadata.json"
    if not path.is_file():
        raise Miss(f"no {path.name}")
    metrics = json.loads(path.read_text())
    values = {}
    for name, key in METRICS.items():
        value = metrics.get(key)
        if not isinstance(value, (int, float)) or isinstance(value, bool):
            raise Miss(f"metadata key {key} is missing or not a number ({value!r})")
        values[name] = value
    return values


def read_timing(reports):
    path = reports / "hk_layout_checks.txt"
    if not path.is_file():
        raise Miss(f"no {path.name}")
    timing = {}
    clocks = []
    ports = {"input": [], "output": []}
    ended = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if ended:
            raise Miss(f"{path.name}:{number}: text after the end line")
        if words == ["end"]:
            ended = True
        elif len(words) == 5 and words[0] in ("setup", "hold", "recovery", "removal"):
            check, corner, worst, total, endpoints = words
            try:
                timing[(check, corner)] = (
                    None if worst == "-" else float(worst),
                    float(total),
                    int(endpoints),
                )
            except ValueError:
                raise Miss(f"{path.name}:{number}: cannot parse '{line}'")
        elif len(words) == 2 and words[0] == "async_pins" and words[1].isdigit():
            timing["async_pins"] = int(words[1])
        elif len(words) == 5 and words[0] == "clock" and words[3] == "propagated":
            clocks.append((words[1], words[2], words[4]))
        elif len(words) == 4 and words[0] == "unrouted" and words[2] == "of":
            if not (words[1].isdigit() and words[3].isdigit()):
                raise Miss(f"{path.name}:{number}: cannot parse '{line}'")
            timing["unrouted"] = int(words[1])
            timing["routable"] = int(words[3])
        elif len(words) == 2 and words[0] in ports:
            ports[words[0]].append(words[1])
        else:
            raise Miss(f"{path.name}:{number}: cannot parse '{line}'")
    if not ended:
        raise Miss(f"{path.name} has no end line")
    for key in [
        ("setup", "WC"),
        ("hold", "BC"),
        ("setup", "BC"),
        ("hold", "WC"),
        "async_pins",
        "unrouted",
    ]:
        if key not in timing:
            raise Miss(f"{path.name} has no {key} line")
    if timing["async_pins"] and not {("recovery", "WC"), ("removal", "BC")} <= timing.keys():
        raise Miss(f"{path.name} has no recovery or removal line")
    return timing, clocks, ports


def check_constraints(results, clocks, ports):
    if len(clocks) != 1:
        raise Miss(f"expected one clock, found {len(clocks)}")
    clock, _, propagated = clocks[0]
    if propagated != "1":
        raise Miss(f"clock {clock} is not propagated in the final timing")
    path = results / "6_final.sdc"
    if not path.is_file():
        raise Miss(f"no {path.name}")
    found = {"input": {}, "output": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.startswith(("set_input_delay", "set_output_delay")):
            continue
        match = DELAY_LINE.match(line)
        if not match:
            raise Miss(f"{path.name}:{number}: cannot parse '{line}'")
        direction, _, line_clock, flags, names = match.groups()
        if line_clock != clock:
            raise Miss(f"{path.name}:{number}: delay against clock {line_clock}")
        if "-rise" in flags or "-fall" in flags:
            raise Miss(f"{path.name}:{number}: delay of one edge only")
        kinds = {kind for kind in ("min", "max") if f"-{kind}" in flags} or {"min", "max"}
        for name in names.split():
            found[direction].setdefault(name, set()).update(kinds)
    clock_port = {"input": {clock}, "output": set()}
    for direction in ("input", "output"):
        for name in ports[direction]:
            if name in clock_port[direction]:
                continue
            kinds = found[direction].get(name, set())
            if kinds != {"min", "max"}:
                missing = " and ".join(sorted({"min", "max"} - kinds))
                raise Miss(f"{direction} {name} has no {missing} delay in {path.name}")


def global_overflow(logs):
    path = logs / "5_1_grt.log"
    if not path.is_file():
        raise Miss(f"no {path.name}")
    lines = path.read_text().splitlines()
    if "[INFO GRT-0096] Final congestion report:" not in lines:
        raise Miss(f"{path.name} has no final congestion report")
    start = lines.index("[INFO GRT-0096] Final congestion report:")
    for line in lines[start:]:
        if line.startswith("Total"):
            match = OVERFLOW_LINE.match(line)
            if not match:
                raise Miss(f"{path.name}: cannot parse '{line}'")
            return int(match.group(3))
    raise Miss(f"{path.name} has no total overflow line")


def commit_of(base):
    path = base / "commit.txt"
    if not path.is_file():
        raise Miss("no commit.txt")
    # The first line is the commit, then changed files of rtl and syn, and a
    # last line naming the top module and its parameters
    lines = [line for line in path.read_text().split("\n") if line and not line.startswith("top ")]
    if not lines:
        raise Miss("commit.txt names no commit")
    return lines[0] + ("+" if lines[1:] else "")


def row(work, design):
    base, reports, results, logs = folders(work, design)
    metrics = read_metrics(reports)
    timing, clocks, ports = read_timing(reports)
    check_constraints(results, clocks, ports)
    # Our corner figures must agree with the flow's own worst slack over both corners
    for check in ("setup", "hold"):
        slacks = [timing[(check, corner)][0] for corner in ("WC", "BC")]
        if None in slacks:
            raise Miss(f"no {check} path at one corner")
        ours = min(slacks)
        if abs(ours - metrics[f"{check}_ws"]) > 0.05:
            raise Miss(f"worst {check} slack {ours} differs from the flow's {metrics[check + '_ws']}")
    overflow = global_overflow(logs)
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        raise Miss(f"no {drc_report.name}")
    listed = sum(line.strip().startswith("violation type") for line in drc_report.read_text().splitlines())
    if listed != metrics["drc"]:
        raise Miss(f"{drc_report.name} lists {listed} violations, the metrics {metrics['drc']}")
    unrouted = timing["unrouted"]
    if not timing["routable"]:
        raise Miss("no routable net")
    values = {
        "design": design,
        "commit": commit_of(base),
        "cells": metrics["cells"],
        "area": metrics["area"],
        "util": metrics["util"] * 100,
        "timing": timing,
        "drc": metrics["drc"],
        "unrouted": unrouted,
    }
    misses = []
    # Hold can be tighter at WC than at BC, so every check counts at both corners
    for check, corner in [
        ("setup", "WC"),
        ("hold", "BC"),
        ("setup", "BC"),
        ("hold", "WC"),
        ("recovery", "WC"),
        ("removal", "BC"),
    ]:
        worst = timing.get((check, corner), (None,))[0]
        if worst is not None and worst < 0:
            misses.append(f"{check} at {corner} {worst:.1f} ps")
    if metrics["drc"]:
        misses.append(f"{metrics['drc']} DRC violations")
    if overflow:
        misses.append(f"global route overflow {overflow}")
    if unrouted:
        misses.append(f"{unrouted} unrouted nets")
    return values, misses


def slack(timing, key):
    if key not in timing:
        return "-"
    worst, total, _ = timing[key]
    if worst is None:
        return "no path"
    return f"{worst:.1f} / {total:.1f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default="build/pnr", type=Path)
    parser.add_argument("designs", nargs="+")
    args = parser.parse_args()

    width = max(len(name) for name in ["design", *args.designs])
    header = (
        f"{'design':<{width}} {'commit':<9} {'cells':>7} {'area um2':>9} {'util %':>6}"
        f" {'setup WC':>17} {'hold BC':>15} {'setup BC':>17} {'hold WC':>15}"
        f" {'recovery WC':>15} {'removal BC':>15} {'DRC':>4} {'unrouted':>8}  result"
    )
    print("WNS / TNS in ps")
    print(header)
    failed = 0
    for design in args.designs:
        try:
            values, misses = row(args.work, design)
        except (Miss, OSError, ValueError) as error:
            print(f"{design:<{width}} error: {error}")
            failed += 1
            continue
        timing = values["timing"]
        print(
            f"{design:<{width}} {values['commit']:<9} {values['cells']:>7} {values['area']:>9.1f}"
            f" {values['util']:>6.1f}"
            f" {slack(timing, ('setup', 'WC')):>17} {slack(timing, ('hold', 'BC')):>15}"
            f" {slack(timing, ('setup', 'BC')):>17} {slack(timing, ('hold', 'WC')):>15}"
            f" {slack(timing, ('recovery', 'WC')):>15} {slack(timing, ('removal', 'BC')):>15}"
            f" {values['drc']:>4} {values['unrouted']:>8}  {'; '.join(misses) or 'pass'}"
        )
        failed += bool(misses)
    print(f"{len(args.designs) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
