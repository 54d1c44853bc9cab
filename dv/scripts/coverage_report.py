#!/usr/bin/env python3
"""Merge the coverage data of the Verilator tests and report lines, branches and cover points."""
import argparse
import pathlib
import re
import subprocess
import sys

from id_list import read_id_list
from run_tests import KNOWN_FAILURES, MAKE, ROOT, image_map, read_known_failures

# Comments of the points --coverage-line writes. Every point is a line point,
# and the arms of a decision are also branch points.
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
BLOCKS = {"block"}
EXCLUDE_ARMS = ARMS | BLOCKS | {"any", "function"}


class ReportError(Exception):
    pass


def shipped_files(filelists):
    files = set()
    for listing in filelists:
        for line in (ROOT / listing).read_text().splitlines():
            line = re.sub(r"(//|#).*", "", line).strip()
            if line and not line.startswith(("-", "+")):
                files.add(line)
    return files


def images_to_build(build, images):
    """Images whose sources are newer than the image, from the recipes make
    would run, which begin with the image folder's mkdir."""
    first = {}
    for test, image in images.items():
        first.setdefault(image, test)
    proc = subprocess.run(MAKE + ["-n", f"BUILD={build}"] + [f"build-{t}" for t in first.values()],
                          cwd=ROOT, capture_output=True, text=True, check=True)
    return set(re.findall(r"^mkdir -p \S*/images/([^/\s]+)$", proc.stdout, re.MULTILINE))


def data_state(build, test, image, xfail, rebuild=frozenset()):
    """None when the test's data is usable, else why not."""
    if image in rebuild:
        return "image out of date"
    folder = build / "tests" / test
    data = folder / "coverage.dat"
    binary = build / "images" / image / f"V{image.rsplit('-', 1)[0]}"
    if not data.exists():
        return "no coverage data"
    if not binary.exists() or data.stat().st_mtime < binary.stat().st_mtime:
        return "coverage data older than the image"
    log = folder / "run.log"
    if test not in xfail and (not log.exists() or "TEST PASSED" not in log.read_text(errors="replace")):
        return "the run did not pass"
    return None


def parse_data(path):
    """Points of a coverage data file as (fields, count, key text)."""
    points = []
    with path.open(errors="strict") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise ReportError(f"{path}:{number}: line does not parse: {line[:120]!r}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, sep, value = item.partition("\x02")
                if not sep:
                    raise ReportError(f"{path}:{number}: field without a value: {item!r}")
                fields[key] = value
            for key in ("f", "l", "t", "o", "h"):
                if key not in fields:
                    raise ReportError(f"{path}:{number}: point without field {key!r}")
            points.append((fields, int(match.group(2)), match.group(1)))
    return points


def read_exclusions(path):
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 4 or not all(f.strip() for f in fields):
            raise ReportError(f"{path}:{number}: expected file, arm, text and reason, tab-separated")
        file, arm, text, reason = (f.strip() for f in fields)
        if arm not in EXCLUDE_ARMS:
            raise ReportError(f"{path}:{number}: arm {arm!r} is none of {sorted(EXCLUDE_ARMS)}")
        rules.append({"where": f"{path.name}:{number}", "file": file, "arm": arm,
                      "text": " ".join(text.split()), "reason": reason, "points": 0, "hit": 0})
    return rules


def source_line(cache, file, number):
    if file not in cache:
        cache[file] = (ROOT / file).read_text().splitlines()
    lines = cache[file]
    return " ".join(lines[number - 1].split()) if 0 < number <= len(lines) else ""


def function_span(cache, file, text):
    """Line ranges of the functions whose first line holds the text."""
    source_line(cache, file, 1)
    lines = cache[file]
    spans = []
    for index, line in enumerate(lines):
        if text in " ".join(line.split()) and "function" in line:
            end = next((k for k in range(index, len(lines)) if "endfunction" in lines[k]), index)
            spans.append((index + 1, end + 1))
    return spans


def cover_name(fields):
    """Checker and label. The checker is named by its file, because Verilator
    adds the parameters to the module name, and it keeps one point for all
    iterations of a generate loop, so a label names one point."""
    return f"{pathlib.PurePath(fields['f']).stem}.{fields['o']}"


def checker_covers():
    """Every cover property of the checkers, by file and label."""
    names = set()
    for path in sorted((ROOT / "dv" / "checkers").glob("*.sv")):
        text = path.read_text()
        for label in re.findall(r"(\w+)\s*:\s*cover\s+property\b", text):
            names.add(f"{path.stem}.{label}")
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=pathlib.Path, default=pathlib.Path("build"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--times", type=pathlib.Path)
    parser.add_argument("--filelist", action="append", required=True)
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--known-misses", type=pathlib.Path, required=True)
    parser.add_argument("--min-line", type=float, required=True)
    parser.add_argument("--min-branch", type=float, required=True)
    parser.add_argument("--list-missed", type=int, default=40,
                        help="uncovered points printed per file")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    build = (ROOT / args.build).resolve()
    errors = []

    # Data of every Verilator test, running the tests whose data is missing or stale
    tests = [t for t in args.tests if not t.startswith("py:")]
    xfail = read_known_failures(KNOWN_FAILURES)
    images = {test: image for test, (image, _) in image_map(tests).items()}
    # A rebuilt image makes the data of its other tests stale, so a second
    # pass runs those
    tried = set()
    rebuild = images_to_build(args.build, images)
    for _ in range(2):
        stale = [t for t in tests
                 if t not in tried and data_state(build, t, images[t], xfail, rebuild)]
        if not stale:
            break
        print(f"running {len(stale)} tests without usable coverage data", flush=True)
        cmd = [sys.executable, str(ROOT / "dv" / "scripts" / "run_tests.py"), "--jobs", str(args.jobs)]
        if args.times:
            cmd += ["--times", str(args.times)]
        subprocess.run(cmd + stale, cwd=ROOT, check=False)
        tried.update(stale)
        rebuild = frozenset()
    for test in tests:
        why = data_state(build, test, images[test], xfail)
        if why:
            errors.append(f"{test}: {why}")
    if errors:
        for error in errors:
            print(f"ERROR {error}")
        print("coverage: FAILED, data missing")
        return 1

    # Merge with verilator_coverage
    out = build / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    files = [str(build / "tests" / t / "coverage.dat") for t in tests]
    proc = subprocess.run(["verilator_coverage", "--write", str(merged)] + files,
                          capture_output=True, text=True)
    if proc.returncode != 0 or not merged.exists():
        print(proc.stdout[-2000:] + proc.stderr[-2000:])
        print("coverage: FAILED, verilator_coverage could not merge the data")
        return 1

    # Every line of every file must parse, and the merged file must hold the
    # sum of the inputs, because verilator_coverage passes over lines it
    # cannot read
    try:
        inputs = {}
        for name in files:
            for _, count, raw in parse_data(pathlib.Path(name)):
                inputs[raw] = inputs.get(raw, 0) + count
        points = parse_data(merged)
        rules = read_exclusions(args.exclusions)
        if {raw: count for _, count, raw in points} != inputs:
            raise ReportError(f"{merged} does not hold the sum of the test data")
    except (ReportError, OSError, UnicodeDecodeError) as error:
        print(f"ERROR {error}")
        print("coverage: FAILED")
        return 1
    known = read_id_list(args.known_misses)
    shipped = shipped_files(args.filelist)

    # Line and branch points of the shipped RTL, summed over instances and tests
    code = {}
    covers = {}
    cache = {}
    for fields, count, _ in points:
        kind = fields["t"]
        if kind == "user":
            if fields["f"].startswith("dv/checkers/"):
                name = cover_name(fields)
                covers[name] = covers.get(name, 0) + count
            continue
        if kind not in ("line", "branch"):
            errors.append(f"point of unknown type {kind!r} at {fields['f']}:{fields['l']}")
            continue
        if fields["f"] not in shipped:
            continue
        if fields["o"] not in ARMS | BLOCKS:
            errors.append(f"point of unknown kind {fields['o']!r} at {fields['f']}:{fields['l']}")
            continue
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["o"])
        code[key] = code.get(key, 0) + count

    # Exclusions, each matched by file, arm and the text of the point's line.
    # A function rule takes every point from the line with its text to the
    # next endfunction.
    for rule in rules:
        if rule["arm"] == "function":
            rule["span"] = function_span(cache, rule["file"], rule["text"])
    excluded = set()
    for key, count in code.items():
        file, line, _, arm = key
        for rule in rules:
            if rule["file"] != file:
                continue
            if rule["arm"] == "function":
                if not any(start <= line <= end for start, end in rule["span"]):
                    continue
            elif rule["arm"] not in ("any", arm) or rule["text"] not in source_line(cache, file, line):
                continue
            excluded.add(key)
            rule["points"] += 1
            rule["hit"] += count > 0
    print("Exclusions")
    for rule in rules:
        print(f"  {rule['where']} {rule['file']} {rule['arm']} \"{rule['text']}\": "
              f"{rule['points']} points ({rule['reason']})")
        if rule["points"] == 0:
            errors.append(f"exclusion {rule['where']} matches no point")
        if rule["hit"]:
            errors.append(f"exclusion {rule['where']} matches {rule['hit']} points that were hit")

    # Figures per file
    per_file = {}
    for key, count in code.items():
        if key in excluded:
            continue
        entry = per_file.setdefault(key[0], {"lines": 0, "lines_hit": 0, "branches": 0,
                                             "branches_hit": 0, "missed": []})
        entry["lines"] += 1
        entry["lines_hit"] += count > 0
        if key[3] in ARMS:
            entry["branches"] += 1
            entry["branches_hit"] += count > 0
        if count == 0:
            entry["missed"].append(key)
    # Files of continuous assignments and instances only have no points
    bare = sorted(shipped - {key[0] for key in code})

    print("\nLine and branch coverage of the shipped RTL")
    print(f"  {'file':28} {'lines':>16} {'branches':>16}")
    totals = [0, 0, 0, 0]
    for file in sorted(per_file):
        entry = per_file[file]
        totals[0] += entry["lines_hit"]
        totals[1] += entry["lines"]
        totals[2] += entry["branches_hit"]
        totals[3] += entry["branches"]
        print(f"  {file:28} {entry['lines_hit']:6}/{entry['lines']:<6} "
              f"{percent(entry['lines_hit'], entry['lines']):6.2f}% "
              f"{entry['branches_hit']:6}/{entry['branches']:<6} "
              f"{percent(entry['branches_hit'], entry['branches']):6.2f}%")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    print(f"  {'total':28} {totals[0]:6}/{totals[1]:<6} {line_pct:6.2f}% "
          f"{totals[2]:6}/{totals[3]:<6} {branch_pct:6.2f}%")
    print(f"  files without points: {' '.join(bare) if bare else 'none'}")

    print("\nPoints not reached")
    for file in sorted(per_file):
        missed = sorted(per_file[file]["missed"])
        for file_, line, _, arm in missed[:args.list_missed]:
            print(f"  {file_}:{line} {arm}: {source_line(cache, file_, line)[:90]}")
        if len(missed) > args.list_missed:
            print(f"  {file}: {len(missed) - args.list_missed} more")

    print("\nCover points")
    for name in sorted(covers):
        state = "hit" if covers[name] else ("missed, known" if name in known else "missed")
        print(f"  {name:52} {covers[name]:10} {state}")
        if not covers[name] and name not in known:
            errors.append(f"cover point {name} missed")
        if covers[name] and name in known:
            errors.append(f"cover point {name} is hit but listed as a known miss")
    for name in sorted(set(known) - set(covers)):
        errors.append(f"known miss {name} is not a cover point in the data")
    for name in sorted(checker_covers() - set(covers)):
        errors.append(f"cover point {name} of the checkers is not in the data")

    if not totals[1] or not totals[3]:
        errors.append("no line or branch point of the shipped RTL in the data")
    if line_pct < args.min_line:
        errors.append(f"line coverage {line_pct:.2f}% is below {args.min_line:.0f}%")
    if branch_pct < args.min_branch:
        errors.append(f"branch coverage {branch_pct:.2f}% is below {args.min_branch:.0f}%")
    print()
    for error in errors:
        print(f"ERROR {error}")
    print(f"coverage: lines {line_pct:.2f}%, branches {branch_pct:.2f}%, "
          f"cover points {sum(1 for c in covers.values() if c)} of {len(covers)} hit, "
          f"{len(tests)} tests, {'FAILED' if errors else 'passed'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
