#!/usr/bin/env python3
"""Build the test images, run the named tests in parallel and print one summary line."""
import argparse
import pathlib
import subprocess
import sys
import threading
import time

from id_list import read_id_list
from run_group import run_group

ROOT = pathlib.Path(__file__).resolve().parents[2]
MAKE = ["make", "-s", "--no-print-directory"]

# An image build runs its C++ compiler on two cores (--build-jobs 2)
BUILD_WEIGHT = 2
DEFAULT_SECONDS = 60.0


def run_command(cmd, timeout):
    start = time.time()
    code, out = run_group(cmd, ROOT, timeout)
    if code is None:
        out = f"{out}\nwall-clock timeout after {timeout} s"
    return code == 0, out, time.time() - start


def test_command(name):
    if name.startswith("py:"):
        return [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", name[3:]]
    return MAKE + [f"run-{name}"]


def image_map(tests):
    """Image of every Verilator test, as the Makefile names it, and its count of sources."""
    names = [t for t in tests if not t.startswith("py:")]
    if not names:
        return {}
    proc = subprocess.run(MAKE + ["test-images", f"TESTS={' '.join(names)}"], cwd=ROOT,
                          capture_output=True, text=True, check=True)
    rows = [line.split() for line in proc.stdout.splitlines()]
    return {row[0]: (row[1], int(row[2])) for row in rows if len(row) == 3}


def read_times(path):
    times = {}
    if path and path.exists():
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) == 3 and not line.startswith("#"):
                times[(fields[0], fields[1])] = float(fields[2])
    return times


def write_times(path, times):
    rows = sorted(times.items(), key=lambda item: (item[0][0], -item[1], item[0][1]))
    with path.open("w") as handle:
        handle.write("# Measured seconds of image builds and test runs, written by make test "
                     "TEST_TIMES_RECORD=1 and read by run_tests.py to start the longest work first\n")
        for (kind, name), secs in rows:
            handle.write(f"{kind}\t{name}\t{secs:.0f}\n")


def image_top(image):
    return image.rsplit("-", 1)[0]


class Scheduler:
    """Longest path first over image builds and the tests that wait for them."""

    def __init__(self, tests, images, times, jobs, timeout, build_timeout):
        self.images = {test: image for test, (image, _) in images.items()}
        self.timeout = timeout
        self.build_timeout = build_timeout
        self.lock = threading.Condition()
        self.free = jobs
        self.measured = {}
        self.results = []

        # Work not measured yet is ranked by the number of sources of its image,
        # which puts the top-level and loop images and their tests first
        sources = {image: count for image, count in images.values()}
        measured_runs = {}
        for test, image in self.images.items():
            if ("test", test) in times:
                measured_runs.setdefault(image, []).append(times[("test", test)])

        def run_estimate(test):
            if ("test", test) in times:
                return times[("test", test)]
            image = self.images.get(test)
            if image is None:
                return DEFAULT_SECONDS
            return max(measured_runs.get(image, [sources[image]]))

        def build_estimate(image):
            if ("image", image) in times:
                return times[("image", image)]
            same_top = [secs for (kind, name), secs in times.items()
                        if kind == "image" and image_top(name) == image_top(image)]
            return max(same_top) if same_top else sources[image]

        self.run_estimate = {t: run_estimate(t) for t in tests}
        self.waiting = {}
        for test in tests:
            if test in self.images:
                self.waiting.setdefault(self.images[test], []).append(test)
        self.ready = [(self.run_estimate[t], "test", t) for t in tests if t not in self.images]
        for image, members in self.waiting.items():
            longest = max(self.run_estimate[t] for t in members)
            self.ready.append((build_estimate(image) + longest, "image", image))
        self.pending = len(self.ready) + sum(len(m) for m in self.waiting.values())

    def take(self):
        """Highest priority item, once a slot is free. An image may take its second
        slot on credit, so it is never held back behind single-slot tests."""
        with self.lock:
            while True:
                if self.pending == 0:
                    return None
                if self.ready and self.free > 0:
                    self.ready.sort(key=lambda item: -item[0])
                    _, kind, name = self.ready.pop(0)
                    weight = BUILD_WEIGHT if kind == "image" else 1
                    self.free -= weight
                    return kind, name, weight
                self.lock.wait()

    def done(self, kind, name, weight, ok, out, secs):
        with self.lock:
            self.free += weight
            self.pending -= 1
            if kind == "image":
                members = self.waiting.pop(name)
                self.results.append((f"image:{name}", ok, out, secs))
                if ok:
                    self.measured[("image", name)] = secs
                    for test in members:
                        self.ready.append((self.run_estimate[test], "test", test))
                else:
                    # Tests of an image that did not build fail without a run
                    for test in members:
                        self.results.append((test, False, f"image {name} did not build", 0.0))
                        self.pending -= 1
            else:
                self.measured[("test", name)] = secs
                self.results.append((name, ok, out, secs))
            self.lock.notify_all()

    def worker(self):
        while True:
            item = self.take()
            if item is None:
                return
            kind, name, weight = item
            try:
                if kind == "image":
                    test = next(t for t, i in self.images.items() if i == name)
                    ok, out, secs = run_command(MAKE + [f"build-{test}"], self.build_timeout)
                else:
                    ok, out, secs = run_command(test_command(name), self.timeout)
            except OSError as error:
                ok, out, secs = False, f"could not start: {error}", 0.0
            self.done(kind, name, weight, ok, out, secs)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900, help="seconds for one test run")
    # A build only runs this long when the machine is overloaded, and one
    # image has taken over 13 minutes to build under such load
    parser.add_argument("--build-timeout", type=int, default=1800,
                        help="seconds for one image build")
    parser.add_argument("--times", type=pathlib.Path, help="measured seconds that order the run")
    parser.add_argument("--record", type=pathlib.Path, help="write this run's seconds here")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()
    if not args.tests:
        print("no tests given")
        return 1
    xfail = read_id_list(ROOT / "dv" / "known_failures.txt")
    images = image_map(args.tests)
    unknown = [t for t in args.tests if not t.startswith("py:") and t not in images]
    if unknown:
        print(f"no such test: {', '.join(unknown)}")
        return 1
    times = read_times(args.times)
    scheduler = Scheduler(args.tests, images, times, args.jobs, args.timeout,
                          args.build_timeout)

    passed = failed = expected = 0
    unexpected_pass = []
    printed = 0
    threads = [threading.Thread(target=scheduler.worker, daemon=True) for _ in range(args.jobs)]
    for thread in threads:
        thread.start()

    # Results are printed by this thread as they come in
    while True:
        with scheduler.lock:
            while printed == len(scheduler.results) and any(t.is_alive() for t in threads):
                scheduler.lock.wait(timeout=1.0)
            batch = scheduler.results[printed:]
            printed += len(batch)
        for name, ok, out, secs in batch:
            if name.startswith("image:"):
                if ok:
                    print(f"IMAGE {name[6:]} ({secs:.0f} s)", flush=True)
                    continue
                tag = "FAIL"
            elif ok:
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
        if not batch and not any(t.is_alive() for t in threads):
            break

    # A test that never reported counts as failed
    reported = {name for name, _, _, _ in scheduler.results}
    for name in args.tests:
        if name not in reported:
            failed += 1
            print(f"FAIL  {name} (no result)")

    if args.record:
        merged = read_times(args.record)
        merged.update(scheduler.measured)
        write_times(args.record, merged)
    for name in unexpected_pass:
        print(f"note: {name} passes but is listed as a known failure")
    print(f"known failures: {expected} ({', '.join(sorted(n for n in xfail if n in args.tests))})")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
