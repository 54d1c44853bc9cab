#!/usr/bin/env python3
"""Run the SymbiYosys tasks and fail unless every one ends in PASS."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import sys
import time

from run_group import run_group

ROOT = pathlib.Path(__file__).resolve().parents[2]

# Folder, .sby file and task, longest first
TASKS = [
    ("seq", "hk_seq.sby", "prove_lanes4"),
    ("seq", "hk_seq.sby", "prove_lanes1"),
    ("seq", "hk_seq.sby", "prove_band_b"),
    ("seq", "hk_seq.sby", "cover_lanes4"),
    ("seq", "hk_seq.sby", "cover_band_b"),
    ("stab", "hk_stab.sby", "prove_lanes1"),
    ("stab", "hk_stab.sby", "prove_lanes4"),
    ("stab", "hk_stab.sby", "cover_lanes1"),
    ("stab", "hk_stab.sby", "cover_lanes4"),
]
TOOLS = ["sby", "yosys", "yosys-smtbmc", "bitwuzla", "yices-smt2"]

# Yosys must stay under the memory limit of the shared machine
MEMORY_LIMIT = 9_000_000 * 1024


def run_task(folder, sby_file, task, work, time_limit):
    log = work.with_suffix(".log")
    start = time.monotonic()
    code, text = run_group(["sby", "-f", "-d", str(work), sby_file, task],
                           ROOT / "dv" / "formal" / folder, timeout=time_limit, log=log,
                           memory_limit=MEMORY_LIMIT, env={**os.environ, "TMPDIR": "/tmp"})
    seconds = time.monotonic() - start
    done = [line for line in text.splitlines() if " DONE (" in line]
    if code is None:
        verdict = f"TIMEOUT after {time_limit} s"
    elif code != 0 or not done or "DONE (PASS, rc=0)" not in done[-1]:
        verdict = done[-1].split("DONE ")[-1] if done else f"no result, sby exited with {code}"
    else:
        verdict = "PASS"
    # CPU time of the tools, as sby sums it, since the wall time depends on the load
    cpu = re.findall(r"Elapsed process time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", text)
    return verdict, seconds, int(cpu[-1]) if cpu else None, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--time-limit", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("tasks", nargs="*", help="folder:task, all when empty")
    args = parser.parse_args()

    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        print("formal FAILED: missing tool " + ", ".join(missing))
        return 1

    chosen = TASKS
    if args.tasks:
        chosen = [entry for entry in TASKS if f"{entry[0]}:{entry[2]}" in args.tasks]
        unknown = set(args.tasks) - {f"{entry[0]}:{entry[2]}" for entry in TASKS}
        if unknown:
            print("formal FAILED: unknown task " + ", ".join(sorted(unknown)))
            return 1

    build = (ROOT / args.build / "formal").resolve()
    build.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = [pool.submit(run_task, folder, sby_file, task, build / f"{folder}_{task}",
                            args.time_limit) for folder, sby_file, task in chosen]
        results = [run.result() for run in runs]
    failed = 0
    for (folder, _, task), (verdict, seconds, cpu, log) in zip(chosen, results):
        cpu_text = f"{cpu} s" if cpu is not None else "unknown"
        print(f"{folder + ':' + task:20s} {verdict:10s} {seconds:7.0f} s wall, {cpu_text} CPU")
        if verdict != "PASS":
            failed += 1
            print(log.read_text(errors="replace")[-3000:])
    print(f"formal: {len(chosen) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
