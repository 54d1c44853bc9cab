#!/usr/bin/env python3
"""Build the test images, run the named tests in parallel and print one summary line."""
import argparse
import pathlib
import re
import subprocess
import sys
import threading
import time

from run_group import run_group

ROOT = pathlib.Path(__file__).resolve().parents[2]
MAKE = ["make", "-s", "--no-print-directory"]

# An image build runs its C++ compiler on two cores (--build-jobs 2)
BUILD_WEIGHT = 2
DEFAULT_SECONDS = 60.0
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"


def run_command(cmd, timeout):
    """Exit status, or None after a time-out, the output and the seconds taken."""
    start = time.time()
    code, out = run_group(cmd, ROOT, timeout)
    if code is None:
        out = f"{out}\nwall-clock timeout after {timeout} s"
    return code, out, time.time() - start


def test_command(name):
    if name.startswith("py:"):
        return [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", name[3:]]
    return MAKE + [f"run-{name}"]


# Known failures

FIELD = re.compile(r"(\w+)=(\S+)")
BOUND = re.compile(r"figure(>=|<=)(-?\d+(?:\.\d+)?)")


class ListError(Exception):
    pass


def read_known_failures(path):
    """Entries by test, each the fields of one check, the bound of its figure and the reason."""
    entries = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        test, words = words[0], words[1:]
        fields = {}
        while words and FIELD.fullmatch(words[0]):
            key, value = FIELD.fullmatch(words.pop(0)).groups()
            fields[key] = value
        bound = BOUND.fullmatch(words.pop(0)) if words else None
        if not fields or not bound or not words:
            raise ListError(f"{path.name} line {number}: expected a test, the fields of one "
                            f"check, figure>=N or figure<=N, and a reason")
        if any(entry["fields"] == fields for entry in entries.get(test, [])):
            raise ListError(f"{path.name} line {number}: the check is listed twice")
        entries.setdefault(test, []).append(
            {"fields": fields, "sense": bound.group(1), "bound": float(bound.group(2)),
             "reason": " ".join(words)})
    return entries


def read_checks(text):
    """Check lines and the completion line of a run log, or an error."""
    checks = []
    complete = None
    for line in text.splitlines():
        words = line.split()
        if words[:2] == ["CHECKS", "COMPLETE"]:
            if complete is not None:
                return None, None, "two completion lines"
            complete = dict(FIELD.fullmatch(word).groups() for word in words[2:]
                            if FIELD.fullmatch(word))
            continue
        if not words or words[0] != "CHECK":
            continue
        if complete is not None:
            return None, None, "a check line after the completion line"
        pairs = [FIELD.fullmatch(word) for word in words[1:-1]]
        if words[-1] not in ("pass", "fail") or not all(pairs):
            return None, None, f"check line does not parse: {line.strip()}"
        fields = dict(pair.groups() for pair in pairs)
        try:
            figure = float(fields.pop("figure"))
            low, high = (float(value) for value in fields.pop("target").split(".."))
        except (KeyError, ValueError):
            return None, None, f"check line without a figure or target: {line.strip()}"

        # A result that its own figure and target contradict is not taken
        if (words[-1] == "pass") != (low <= figure <= high):
            return None, None, f"check line contradicts its target: {line.strip()}"
        if any(check["fields"] == fields for check in checks):
            return None, None, f"check reported twice: {line.strip()}"
        checks.append({"fields": fields, "figure": figure, "low": low, "high": high,
                       "ok": words[-1] == "pass"})
    return checks, complete, None


def within(entry, check):
    """A failing figure inside its entry's bound, on the side of the target it names."""
    if entry["sense"] == ">=":
        return entry["bound"] <= check["figure"] < check["low"]
    return check["high"] < check["figure"] <= entry["bound"]


def describe(fields):
    return " ".join(f"{key}={value}" for key, value in fields.items())


def judge_known(entries, code, log):
    """Tag of a run of a listed test and one line for each finding.

    KNOWN needs a finished run whose checks end with its completion line, every
    failing check listed and inside its bound, and every other check passed.
    A listed check that passes, or that the run does not report, is STALE.
    """
    if code is None:
        return "FAIL", ["the run did not finish (time-out, or it did not start)"]
    if log is None:
        return "FAIL", ["the run left no log, so it stopped before its simulation"]
    checks, complete, error = read_checks(log)
    if error:
        return "FAIL", [error]
    if complete is None:
        return "FAIL", ["the run did not complete its checks (no completion line)"]
    failing = [check for check in checks if not check["ok"]]
    if complete.get("checks") != str(len(checks)) or complete.get("failed") != str(len(failing)):
        return "FAIL", [f"the completion line counts {complete.get('checks')} checks and "
                        f"{complete.get('failed')} failing, the log holds {len(checks)} and "
                        f"{len(failing)}"]
    if code == 0 and failing:
        return "FAIL", [f"the run passed with {len(failing)} failing checks"]
    if code != 0 and not failing:
        return "FAIL", [f"the run failed (exit status {code}) with every check passed"]

    problems, notes, stale = [], [], []
    for check in failing:
        entry = next((e for e in entries if e["fields"] == check["fields"]), None)
        text = f"{describe(check['fields'])} figure={check['figure']:g}"
        if entry is None:
            problems.append(f"{text} fails and is not listed")
        elif not within(entry, check):
            problems.append(f"{text} is beyond its bound figure{entry['sense']}{entry['bound']:g}")
        else:
            notes.append(f"{text} fails inside its bound figure{entry['sense']}{entry['bound']:g}")
    for entry in entries:
        check = next((c for c in checks if c["fields"] == entry["fields"]), None)
        if check is None:
            stale.append(f"{describe(entry['fields'])} is listed but not reported by the run")
        elif check["ok"]:
            stale.append(f"{describe(entry['fields'])} is listed and passes "
                         f"(figure={check['figure']:g})")
    if problems:
        return "FAIL", problems + stale + notes
    if stale:
        return "STALE", stale + notes
    return "KNOWN", notes


def build_folder():
    """The build folder that make resolves for this run, from BUILD on its command
    line, in MAKEFLAGS or in the environment."""
    rule = "hk-build-folder: ; @echo $(abspath $(BUILD))"
    proc = subprocess.run(MAKE + ["--eval", rule, "hk-build-folder"], cwd=ROOT,
                          capture_output=True, text=True, check=True)
    return pathlib.Path(proc.stdout.strip())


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

    def __init__(self, tests, images, times, jobs, timeout, build_timeout, old_logs):
        self.images = {test: image for test, (image, _) in images.items()}
        self.old_logs = old_logs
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

    def done(self, kind, name, weight, code, out, secs):
        with self.lock:
            self.free += weight
            self.pending -= 1
            if kind == "image":
                members = self.waiting.pop(name)
                self.results.append((f"image:{name}", code, out, secs))
                if code == 0:
                    self.measured[("image", name)] = secs
                    for test in members:
                        self.ready.append((self.run_estimate[test], "test", test))
                else:
                    # Tests of an image that did not build fail without a run
                    for test in members:
                        self.results.append((test, None, f"image {name} did not build", 0.0))
                        self.pending -= 1
            else:
                self.measured[("test", name)] = secs
                self.results.append((name, code, out, secs))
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
                    code, out, secs = run_command(MAKE + [f"build-{test}"], self.build_timeout)
                else:
                    # A log left by an earlier run must not stand for this one
                    if name in self.old_logs:
                        self.old_logs[name].unlink(missing_ok=True)
                    code, out, secs = run_command(test_command(name), self.timeout)
            except OSError as error:
                code, out, secs = None, f"could not start: {error}", 0.0
            self.done(kind, name, weight, code, out, secs)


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
    try:
        known = read_known_failures(KNOWN_FAILURES)
    except (ListError, OSError) as error:
        print(f"known failures: {error}")
        return 1
    images = image_map(args.tests)
    unknown = [t for t in args.tests if not t.startswith("py:") and t not in images]
    if unknown:
        print(f"no such test: {', '.join(unknown)}")
        return 1
    listed = [t for t in args.tests if t in known]
    logs = {}
    if listed:
        if any(t.startswith("py:") for t in listed):
            print("known failures: a Python test cannot be listed, it reports no check lines")
            return 1
        tests_folder = build_folder() / "tests"
        logs = {test: tests_folder / test / "run.log" for test in listed}
    times = read_times(args.times)
    scheduler = Scheduler(args.tests, images, times, args.jobs, args.timeout,
                          args.build_timeout, dict(logs))

    passed = failed = expected = 0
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
        for name, code, out, secs in batch:
            findings = []
            if name.startswith("image:"):
                if code == 0:
                    print(f"IMAGE {name[6:]} ({secs:.0f} s)", flush=True)
                    continue
                tag = "FAIL"
            elif name in known:
                log = logs[name].read_text(errors="replace") if logs[name].exists() else None
                tag, findings = judge_known(known[name], code, log)
            else:
                tag = "PASS" if code == 0 else "FAIL"
            if tag == "PASS":
                passed += 1
            elif tag == "KNOWN":
                expected += 1
            elif not name.startswith("image:"):
                failed += 1
            print(f"{tag:5} {name} ({secs:.0f} s)", flush=True)
            for finding in findings:
                print(f"      {finding}")
            if tag == "FAIL":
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
    print(f"known failures: {expected} ({', '.join(sorted(listed))})")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
