#!/usr/bin/env python3
"""Check that every Verilog and SystemVerilog file in the tree is formatted by Verible."""
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
PATTERNS = ("*.v", "*.vh", "*.sv")


def main():
    tool = shutil.which("verible-verilog-format")
    if tool is None:
        print("format: verible-verilog-format not found")
        return 1

    listing = subprocess.run(["git", "ls-files", *PATTERNS], cwd=ROOT, capture_output=True,
                             text=True, check=True)
    files = listing.stdout.split()
    if not files:
        print("format: no Verilog files found")
        return 1

    unformatted = []
    for name in files:
        proc = subprocess.run([tool, "--verify", name], cwd=ROOT, capture_output=True, text=True)
        if proc.returncode != 0:
            unformatted.append(name)

    print(f"verible-verilog-format --verify: {len(files)} files, {len(unformatted)} not formatted")
    for name in unformatted:
        print("  " + name)
    return 1 if unformatted else 0


if __name__ == "__main__":
    sys.exit(main())
