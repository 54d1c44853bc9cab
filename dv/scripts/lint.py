#!/usr/bin/env python3
"""Lint a build with Verilator -Wall and slang; any diagnostic fails."""
import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]


def run(cmd, log):
    proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    log.write_text(proc.stdout + proc.stderr)
    return proc.returncode, proc.stdout + proc.stderr


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--include", required=True)
    parser.add_argument("--build", required=True)
    args = parser.parse_args()
    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)
    failures = 0

    waivers = ROOT / "rtl" / "lint_waivers.vlt"
    cmd = ["verilator", "--lint-only", "-Wall", f"-I{args.include}", "--top-module", args.top]
    if waivers.exists():
        cmd.append(str(waivers.relative_to(ROOT)))
    cmd += ["-f", args.filelist]
    rc, out = run(cmd, build / "verilator.log")
    diags = [l for l in out.splitlines() if re.match(r"%(Warning|Error)", l)]
    print(f"verilator -Wall: exit {rc}, {len(diags)} diagnostics")
    for line in diags[:40]:
        print("  " + line)
    if rc != 0 or diags:
        failures += 1

    cmd = ["slang", f"-I{args.include}", "--top", args.top, "-f", args.filelist,
           "-Wextra", "--color-diagnostics=false"]
    rc, out = run(cmd, build / "slang.log")
    diags = [l for l in out.splitlines() if re.search(r": (warning|error):", l)]
    print(f"slang: exit {rc}, {len(diags)} diagnostics")
    for line in diags[:40]:
        print("  " + line)
    if rc != 0 or diags:
        failures += 1

    print("lint " + ("FAILED" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
