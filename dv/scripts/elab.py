#!/usr/bin/env python3
"""Elaborate a build in Yosys and fail on latches, loops, undriven or multiply driven nets."""
import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--include", required=True)
    parser.add_argument("--build", required=True)
    args = parser.parse_args()
    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)
    script = build / "elab.ys"
    script.write_text(
        f"read_slang -I {args.include} -f {args.filelist} --top {args.top}\n"
        f"hierarchy -check -top {args.top}\n"
        "proc\n"
        "flatten\n"
        "opt_clean\n"
        "tee -o " + str(build / "latches.txt") + " select -count t:$dlatch t:$adlatch t:$dlatchsr t:$sr\n"
        "tee -o " + str(build / "check.txt") + " check\n"
        "stat\n"
    )
    proc = subprocess.run(["yosys", "-q", "-l", str(build / "yosys.log"), "-s", str(script)],
                          cwd=ROOT, capture_output=True, text=True,
                          env={**__import__("os").environ, "TMPDIR": "/tmp"})
    if proc.returncode != 0:
        print(proc.stdout[-3000:] + proc.stderr[-3000:])
        print("elab FAILED: yosys exited with", proc.returncode)
        return 1
    latches_txt = (build / "latches.txt").read_text()
    match = re.search(r"(\d+) objects", latches_txt)
    if not match:
        print("elab FAILED: latch count not found in the Yosys output")
        return 1
    latches = int(match.group(1))
    check = (build / "check.txt").read_text()
    problems = [l.strip() for l in check.splitlines() if "Warning" in l or "problem" in l.lower()]
    found = re.search(r"[Ff]ound and reported (\d+) problems", check)
    if not found:
        print("elab FAILED: the check summary line is missing")
        return 1
    count = int(found.group(1))
    print(f"latches: {latches}")
    print(f"check problems: {count}")
    for line in problems[:40]:
        print("  " + line)
    ok = latches == 0 and count == 0
    print("elab " + ("passed" if ok else "FAILED"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
