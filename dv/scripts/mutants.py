#!/usr/bin/env python3
"""Draw one-line RTL faults into a table, and run each against its test on a copy."""
import argparse
import concurrent.futures as cf
import csv
import os
import pathlib
import re
import shutil
import subprocess
import sys

from id_list import read_id_list
from run_group import run_group
from run_tests import image_map, read_times

ROOT = pathlib.Path(__file__).resolve().parents[2]
CACHE_ENV = dict(os.environ)
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
HEADER = ("# Deliberate test bugs. Each row is a one-line fault that is applied to a copy\n"
          "# of the tree and run against its test. It is never a switch in the product.\n")


LAST_ID = re.compile(r"^# last drawn id: M(\d+)$", re.MULTILINE)


def last_drawn(path):
    """Highest id ever drawn, kept in the table header so that a retired id is never reused."""
    match = LAST_ID.search(path.read_text()) if path.exists() else None
    return int(match.group(1)) if match else 0


def read_table(path):
    lines = [l for l in path.read_text().splitlines() if not l.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("add-to-sub", r"(?<=\w|\))\s\+\s", " - "),
    ("sub-to-add", r"(?<=\w|\))\s-\s", " + "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("xor-to-and", r"\^", "&"),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|en|enable|busy|done|pending|full|empty|restart|flush|"
    r"ptr|count|cnt|level|lane|push|pop|arm|mute|swap|err|error|flag|stb|last)\w*",
    re.IGNORECASE)

# Binary operators of the list. A draw places a fault only on one of these, with a
# signal on both sides, because a fault in a width, replication count, bit select,
# loop bound or literal was proved equivalent every time it was drawn.
BETWEEN_SIGNALS = {"eq-to-ne", "ne-to-eq", "and-to-or", "or-to-and", "lt-to-le", "ge-to-gt",
                   "add-to-sub", "sub-to-add", "xor-to-and", "bitand-to-bitor"}

TOKEN = re.compile(r"\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+|\$?[A-Za-z_][\w$]*")
KEYWORDS = {"begin", "end", "if", "else", "case", "casez", "endcase", "default", "assign",
            "always", "posedge", "negedge", "or", "and", "for", "function", "endfunction"}
OPENERS = {")": "(", "]": "[", "}": "{"}
CLOSERS = {"(": ")", "[": "]", "{": "}"}


def has_signal(text):
    """Lower-case names are signals, upper-case names are parameters."""
    for token in TOKEN.findall(text):
        if token[0].islower() and token not in KEYWORDS:
            return True
    return False


def balanced_back(code, end):
    """Start of the bracketed group that closes at code[end]."""
    depth = 0
    for k in range(end, -1, -1):
        if code[k] in OPENERS:
            depth += 1
        elif code[k] in CLOSERS:
            depth -= 1
            if depth == 0:
                return k
    return 0


def balanced_forward(code, start):
    depth = 0
    for k in range(start, len(code)):
        if code[k] in CLOSERS:
            depth += 1
        elif code[k] in OPENERS:
            depth -= 1
            if depth == 0:
                return k + 1
    return len(code)


def left_operand(code, end):
    k = end
    while k > 0 and code[k - 1] == " ":
        k -= 1
    stop = k
    while k > 0:
        if code[k - 1] in OPENERS:
            k = balanced_back(code, k - 1)
        elif re.match(r"[\w$']", code[k - 1]):
            k -= 1
        else:
            break
    return code[k:stop]


def right_operand(code, start):
    k = start
    while k < len(code) and code[k] in " ~!-":
        k += 1
    first = k
    while k < len(code):
        if code[k] in CLOSERS:
            k = balanced_forward(code, k)
        elif re.match(r"[\w$']", code[k]):
            k += 1
        else:
            break
    return code[first:k]


def constant_spans(code):
    """Index ranges of bit selects, replication counts and for-loop headers."""
    spans = []
    for match in re.finditer(r"\[", code):
        spans.append((match.start(), balanced_forward(code, match.start())))
    for match in re.finditer(r"\{", code):
        depth = 0
        for k in range(match.end(), len(code)):
            if code[k] in "([":
                depth += 1
            elif code[k] in ")]":
                depth -= 1
            elif depth == 0 and code[k] == "{":
                spans.append((match.start(), k))
                break
            elif depth == 0 and code[k] in ",}":
                break
    for match in re.finditer(r"\bfor\s*\(", code):
        spans.append((match.start(), balanced_forward(code, match.end() - 1)))
    return spans


def signal_sites(code):
    """(operator, match) of every binary operator with a signal on both sides."""
    spans = constant_spans(code)
    sites = []
    for name, pattern, replacement in OPERATORS:
        if name not in BETWEEN_SIGNALS:
            continue
        for match in re.finditer(pattern, code):
            if any(a <= match.start() < b for a, b in spans):
                continue
            if has_signal(left_operand(code, match.start())) and \
                    has_signal(right_operand(code, match.end())):
                sites.append((name, replacement, match))
    return sites


def candidate_lines(path):
    lines = path.read_text().splitlines()
    out = []
    in_block_comment = False
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if in_block_comment:
            if "*/" in stripped:
                in_block_comment = False
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        if not stripped or stripped.startswith("//") or stripped.startswith("`"):
            continue
        if re.match(r"(input|output|wire|reg|localparam|parameter|module|endmodule|integer|genvar)\b",
                    stripped):
            continue
        if signal_sites(stripped.split("//")[0]):
            out.append((number, text))
    return out


def mutate(text):
    """First operator of the list that sits between two signals, and the mutated line."""
    code, sep, comment = text.partition("//")
    sites = signal_sites(code)
    if not sites:
        return None, None
    name, replacement, match = sites[0]
    return name, code[:match.start()] + replacement + code[match.end():] + sep + comment


# Files of a unit: those named after it, less those of a longer unit name, and
# the files listed for it under another prefix
OWN_FILES = {"hk_lf_eng_slot": ("hk_lf_eng_rows.v",)}
NOT_OWN = {"hk_lf": ("hk_lf_cset", "hk_lf_engine", "hk_lf_eng_", "hk_lf_slot"),
           "hk_lf_eng": ("hk_lf_eng_slot", "hk_lf_eng_rows")}


def unit_files(unit):
    paths = [p for p in (ROOT / "rtl").glob(f"{unit}*.v")
             if not p.name.startswith(NOT_OWN.get(unit, ()))]
    paths += [ROOT / "rtl" / name for name in OWN_FILES.get(unit, ())]
    return sorted(paths)


def added_lines(rel, since):
    """Line numbers that the work tree adds to a file since a commit."""
    proc = subprocess.run(["git", "diff", "-U0", since, "--", rel], cwd=ROOT,
                          capture_output=True, text=True, check=True)
    added = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", proc.stdout, re.MULTILINE):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        added.update(range(first, first + count))
    return added


def draw(args):
    table = ROOT / args.table
    rows = read_table(table) if table.exists() else []
    taken = {(r["file"], r["line"]) for r in rows}
    units = [u.split("=", 1) for u in args.units]
    pools = {"control": [], "data": []}
    for unit, test in units:
        for path in unit_files(unit):
            rel = str(path.relative_to(ROOT))
            # With --since only the lines written after that commit are drawn
            fresh = added_lines(rel, args.since) if args.since else None
            for number, text in candidate_lines(path):
                if (rel, str(number)) in taken:
                    continue
                if fresh is not None and number not in fresh:
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                pools[kind].append(f"{unit}\t{test}\t{rel}\t{number}")
    # Rows that left the table keep their ids retired
    next_id = max([last_drawn(table)] + [int(r["id"][1:]) for r in rows]) + 1
    for kind, count in (("control", args.count // 2), ("data", args.count - args.count // 2)):
        if count and not pools[kind]:
            print(f"no free {kind} line in these units, {count} not drawn")
            continue
        listing = "\n".join(pools[kind]) + "\n"
        proc = subprocess.run(
            ["bash", "-c", f"shuf -n {count} --random-source=<(yes {args.seed})"],
            input=listing, capture_output=True, text=True, check=True)
        for entry in proc.stdout.splitlines():
            unit, test, rel, number = entry.split("\t")
            text = (ROOT / rel).read_text().splitlines()[int(number) - 1]
            operator, new = mutate(text)
            rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": rel, "line": number,
                         "kind": kind, "operator": operator, "old": text.strip(),
                         "new": new.strip(), "test": test})
            next_id += 1
    with table.open("w", newline="") as handle:
        handle.write(HEADER)
        handle.write(f"# last drawn id: M{next_id - 1:02d}\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {args.table}")
    return 0


# A mutated file is built by slang in every build whose file list names it. The
# one-lane loop and engine sit in a generate branch that only hk_osc1 takes, and
# the band sum only in hk_tx4d, so a file in several lists must pass each build.
BUILDS = [("rtl/hk_tx4.f", "hk_tx4"), ("rtl/hk_osc1.f", "hk_osc1"), ("rtl/hk_tx4d.f", "hk_tx4d")]


def file_list(name):
    return [line.strip() for line in (ROOT / name).read_text().splitlines()
            if line.strip() and not line.startswith("#")]


def run_one(row, build, keep=False):
    """Run one row in its own copy of the tree. The copy with its image is
    removed once the row is decided, unless keep is set, and the row's status
    and output tail stay in <build>/<id>.log."""
    try:
        result = try_row(row, build)
    except OSError as err:
        # A copy or build that the machine cannot hold (a full disk) is no result
        result = (row, "error", f"{type(err).__name__}: {str(err)[:400]}")
    _, status, tail = result
    (build / f"{row['id']}.log").write_text(f"{row['id']} {status}\n{tail}\n")
    if not keep:
        shutil.rmtree(build / row["id"], ignore_errors=True)
    return result


def try_row(row, build):
    work = build / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    # Byte code is left out because tests running beside us rewrite it
    for item in ("rtl", "dv", "Makefile", "scripts"):
        src = ROOT / item
        if src.is_dir():
            shutil.copytree(src, work / item,
                            ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
        elif src.exists():
            shutil.copy2(src, work / item)
    path = work / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # A line that moved is followed by its text, if the text is unique
        matches = [k for k, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line-gone", ""
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    # The build of the product is slang's: a line that slang refuses does not build
    products = [(f, top) for f, top in BUILDS if row["file"] in file_list(f)]
    if not products:
        return row, "no-file-list", f"{row['file']} is in none of {[f for f, _ in BUILDS]}"
    for listing, top in products:
        proc = subprocess.run(["slang", "-Irtl/include", "--top", top, "-f", listing, "-q"],
                              cwd=work, capture_output=True, text=True)
        if proc.returncode != 0:
            return row, "no-build", proc.stdout[-400:] + proc.stderr[-400:]
    build_cmd = ["make", "-s", "--no-print-directory", f"BUILD={work}/build",
                 f"build-{row['test']}"]
    proc = subprocess.run(build_cmd, cwd=work, capture_output=True, text=True, env=CACHE_ENV)
    if proc.returncode != 0:
        # Slang took the line, so an image that does not build is a fault of
        # the run (a full disk, say) and not a result
        return row, "build-error", proc.stdout[-400:] + proc.stderr[-400:]
    code, out = run_group(["make", "-s", "--no-print-directory", f"BUILD={work}/build",
                           f"run-{row['test']}"], work, 1200)
    if code is None:
        return row, "timeout", "no result within 1200 s"
    # The simulation writes run.log only after the stimulus step has passed. A
    # stimulus step that fails has not run the mutant, so it is no kill.
    if not (work / "build" / "tests" / row["test"] / "run.log").exists():
        return row, "no-run", out[-800:]
    status = "killed" if code != 0 else "survived"
    return row, status, out[-400:]


def run(args):
    # Every copy compiles through the compiler cache of the tree's own build
    CACHE_ENV.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    rows = read_table(ROOT / args.table)
    waived = read_id_list(ROOT / "dv" / "mutants_waived.txt")
    proved = read_id_list(ROOT / "dv" / "mutants_equivalent.txt")
    known_open = read_id_list(ROOT / "dv" / "mutants_open.txt")
    units = list(args.units or [])
    if args.units_file:
        listed = read_id_list(ROOT / args.units_file)
        if not listed:
            print(f"{args.units_file} names no unit")
            return 1
        units += list(listed)
    if units:
        rows = [r for r in rows if r["unit"] in units]
    proved_rows = [r for r in rows if r["id"] in proved]
    for row in proved_rows:
        print(f"{row['id']} {row['unit']:8} {row['file']}:{row['line']} {row['operator']:15} "
              f"proved equivalent")
    rows = [r for r in rows if r["id"] not in proved]
    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)

    # Image build and test run of an earlier run, zero when not measured
    times = read_times(ROOT / args.times) if args.times else {}
    tests = sorted({r["test"] for r in rows})
    images = image_map(tests) if times else {}
    expected = {t: times.get(("image", images.get(t, ("", 0))[0]), 0.0)
                + times.get(("test", t), 0.0) for t in tests}

    results = []
    with cf.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Longest rows are started first, and results are still printed in table order
        futures = {}
        for row in sorted(rows, key=lambda r: -expected[r["test"]]):
            futures[row["id"]] = pool.submit(run_one, row, build, args.keep)
        for row, status, tail in (futures[r["id"]].result() for r in rows):
            results.append((row, status))
            print(f"{row['id']} {row['unit']:8} {row['file']}:{row['line']} {row['operator']:15} "
                  f"{status}", flush=True)
            if status == "survived" and row["id"] not in waived:
                print("      " + tail.strip().replace("\n", "\n      "))
    killed = sum(1 for _, s in results if s == "killed")
    survived = [r["id"] for r, s in results if s == "survived"]
    unwaived = [i for i in survived if i not in waived and i not in known_open]
    for ident in survived:
        if ident in known_open:
            print(f"{ident} survives and is a known issue: {known_open[ident]}")
    other = [(r["id"], s) for r, s in results if s not in ("killed", "survived")]
    print(f"mutants: {killed} killed, {len(proved_rows)} proved equivalent, {len(survived)} survived "
          f"({sum(1 for i in survived if i in waived)} waived, "
          f"{sum(1 for i in survived if i in known_open)} known open), {len(other)} not run {other}")
    leaving = [i for i, s in other if s in ("no-build", "line-gone")]
    if leaving:
        print("rows that did not build or whose line is gone leave the table: "
              + ", ".join(leaving))
    unbuilt = [i for i, s in other if s == "no-file-list"]
    if unbuilt:
        print("rows whose file is in no build were not run: " + ", ".join(unbuilt))
    unrun = [i for i, s in other if s in ("no-run", "timeout", "error", "build-error")]
    if unrun:
        print("rows whose test did not run or did not end: " + ", ".join(unrun))
    return 1 if unwaived or unbuilt or unrun else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--table", required=True)
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", default="hakodate")
    p_draw.add_argument("--since", help="draw only lines added since this commit")
    p_draw.add_argument("units", nargs="+", help="unit=test pairs")
    p_run = sub.add_parser("run")
    p_run.add_argument("--table", required=True)
    p_run.add_argument("--build", required=True)
    p_run.add_argument("--jobs", type=int, default=4)
    p_run.add_argument("--units", nargs="*")
    p_run.add_argument("--units-file", help="list of units, one a line")
    p_run.add_argument("--times", help="measured seconds that order the run")
    p_run.add_argument("--keep", action="store_true",
                       help="keep each row's copy of the tree and its image")
    args = parser.parse_args()
    return draw(args) if args.cmd == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
