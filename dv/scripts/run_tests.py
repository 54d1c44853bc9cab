#!/usr/bin/env python3
"""Run the named tests in parallel and print one summary line."""
import argparse
import concurrent.futures as cf
import pathlib
import subprocess
import sys
import time

from id_list import read_id_list

ROOT = pathlib.Path(__file__).resolve().parents[2]


def run_one(name, timeout):
    start = time.time()
    if name.startswith("py:"):
        cmd = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", name[3:]]
    else:
        cmd = ["make", "-s", "--no-print-directory", f"run-{name}"]
    try:
        proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        ok = proc.returncode == 0
        out = proc.stdout + proc.stderr
    except subprocess.TimeoutExpired:
        ok = False
        out = f"wall-clock timeout after {timeout} s"
    return name, ok, out, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()
    if not args.tests:
        print("no tests given")
        return 1
    xfail = read_id_list(ROOT / "dv" / "known_failures.txt")
    passed = failed = expected = 0
    unexpected_pass = []
    with cf.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, args.timeout) for t in args.tests]
        for fut in cf.as_completed(futures):
            name, ok, out, secs = fut.result()
            if ok:
                passed += 1
                tag = "PASS"
                if name in xfail:
                    unexpected_pass.append(name)
            elif name in xfail:
                expected += 1
                tag = "KNOWN"
            else:
                failed += 1
                tag = "FAIL"
            print(f"{tag:5} {name} ({secs:.0f} s)", flush=True)
            if not ok:
                for line in out.strip().splitlines()[-15:]:
                    print(f"      {line}")
    for name in unexpected_pass:
        print(f"note: {name} passes but is listed as a known failure")
    print(f"known failures: {expected} ({', '.join(sorted(n for n in xfail if n in args.tests))})")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
