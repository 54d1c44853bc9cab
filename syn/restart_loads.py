#!/usr/bin/env python3
"""Restart copy loads and synchronous clears per unit, from the generic Yosys netlist."""

import argparse
import json
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

TX4_UNITS = [
    "hk_reg", "hk_time", "hk_seq", "hk_ing", "hk_int", "hk_nco", "hk_lf_xterm",
    "hk_lf_core", "hk_lf_seg", "hk_qz", "hk_stab", "hk_out", "hk_obs"
]
OSC1_UNITS = ["hk_lf_slot", "hk_osc"]
SYNC_FLOPS = ("$sdff", "$sdffe", "$sdffce")


def width(cell):
    return int(cell["parameters"].get("WIDTH", "1"), 2)


def input_bits(cell):
    directions = cell.get("port_directions", {})
    for port, bits in cell["connections"].items():
        if directions.get(port) == "input":
            for bit in bits:
                yield port, bit


def copy_outputs(cells):
    copies = {}
    for name, cell in cells.items():
        if cell["type"].startswith("hk_copy_reg"):
            bits = [b for b in cell["connections"].get("copy_q", []) if isinstance(b, int)]
            if not bits:
                raise ValueError(f"copy {name} has no output net")
            copies[name] = set(bits)
    return copies


def count_loads(cells, copies):
    # A mux select counts once per data bit, as a mux per bit does after mapping
    loads = dict.fromkeys(copies, 0)
    for name, cell in cells.items():
        if name in copies:
            continue
        for port, bit in input_bits(cell):
            for copy, bits in copies.items():
                if bit in bits:
                    mux_select = cell["type"] in ("$mux", "$pmux") and port == "S"
                    loads[copy] += width(cell) if mux_select else 1
    return loads


def count_clears(cells, copies):
    drivers = {}
    for name, cell in cells.items():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port) == "output":
                for bit in bits:
                    if isinstance(bit, int):
                        drivers[bit] = cell

    def copy_of(bit):
        for copy, bits in copies.items():
            if bit in bits:
                return copy
        return None

    total = 0
    by_copy = dict.fromkeys(copies, 0)
    for cell in cells.values():
        if cell["type"] not in SYNC_FLOPS:
            continue
        total += width(cell)
        reset = cell["connections"]["SRST"][0]
        copy = copy_of(reset)
        gate = drivers.get(reset)
        if copy is None and gate is not None and gate["type"].startswith("$") and "dff" not in gate["type"]:
            found = [copy_of(bit) for _, bit in input_bits(gate)]
            copy = next((c for c in found if c), None)
        if copy is not None:
            by_copy[copy] += width(cell)
    return total, by_copy


def load_module(path, unit):
    with open(path) as handle:
        modules = json.load(handle)["modules"]
    if unit not in modules:
        raise ValueError(f"{unit} missing from {os.path.basename(path)}")
    return modules[unit]["cells"]


def measure(unit, filelist, build):
    out = os.path.join(build, unit)
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(ROOT, filelist)) as handle:
        files = [line.strip() for line in handle if line.strip() and not line.startswith("#")]
    env = dict(os.environ,
               HK_UNIT=unit,
               HK_OUT=out,
               HK_INC=os.path.join(ROOT, "rtl/include"),
               HK_FILES=" ".join(os.path.join(ROOT, f) for f in files))
    for name in ("loads.json", "stat.json", "clears.json"):
        if os.path.exists(os.path.join(out, name)):
            os.remove(os.path.join(out, name))
    log = os.path.join(out, "yosys.log")
    command = ["yosys", "-m", "slang", "-q", "-l", log, "-c", os.path.join(ROOT, "syn/restart_loads.tcl")]
    result = subprocess.run(command, env=env, cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    if result.returncode != 0:
        with open(log) as handle:
            first = next((line.strip() for line in handle if "error:" in line.lower()), "no message")
        raise RuntimeError(f"yosys failed, {first}, see {log}")

    cells = load_module(os.path.join(out, "loads.json"), unit)
    copies = copy_outputs(cells)
    loads = count_loads(cells, copies)
    del cells

    with open(os.path.join(out, "stat.json")) as handle:
        cell_count = json.load(handle)["design"]["num_cells"]

    cells = load_module(os.path.join(out, "clears.json"), unit)
    clears, cleared = count_clears(cells, copy_outputs(cells))
    if set(cleared) != set(loads):
        raise ValueError("restart copies differ between the two netlists")
    return {"loads": loads, "cleared": cleared, "clears": clears, "cells": cell_count}


def natural_key(name):
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", name)]


def print_unit(unit, filelist, row):
    print(f"\n{unit} ({filelist})")
    print(f"  {'copy':<32} {'loads':>8} {'cleared bits':>13}")
    for copy in sorted(row["loads"], key=natural_key):
        print(f"  {copy:<32} {row['loads'][copy]:>8,} {row['cleared'][copy]:>13,}")
    if not row["loads"]:
        print("  no restart copy")
    by_restart = sum(row["cleared"].values())
    print(f"  flop bits with a synchronous clear: {row['clears']:,}, {by_restart:,} of them by a restart copy")
    print(f"  generic cells after the coarse script: {row['cells']:,}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/restart")
    parser.add_argument("units", nargs="*", help="units to measure, all by default")
    args = parser.parse_args()

    units = [(u, "rtl/hk_tx4.f") for u in TX4_UNITS] + [(u, "rtl/hk_osc1.f") for u in OSC1_UNITS]
    if args.units:
        unknown = set(args.units) - {u for u, _ in units}
        if unknown:
            parser.error(f"unknown units: {' '.join(sorted(unknown))}")
        units = [(u, f) for u, f in units if u in args.units]

    rows = {}
    failed = []
    for unit, filelist in units:
        try:
            rows[unit] = measure(unit, filelist, os.path.abspath(args.build))
        except (OSError, ValueError, KeyError, RuntimeError) as error:
            print(f"\n{unit}: FAILED, {error}")
            failed.append(unit)
            continue
        print_unit(unit, filelist, rows[unit])

    # Summary
    print(f"\n{'unit':<12} {'copies':>6} {'largest':>8} {'loads':>8} {'sync clear':>11} {'by restart':>11} {'cells':>9}")
    for unit, _ in units:
        if unit in failed:
            print(f"{unit:<12} FAILED")
            continue
        row = rows[unit]
        loads = row["loads"].values()
        print(f"{unit:<12} {len(loads):>6} {max(loads, default=0):>8,} {sum(loads):>8,} "
              f"{row['clears']:>11,} {sum(row['cleared'].values()):>11,} {row['cells']:>9,}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
