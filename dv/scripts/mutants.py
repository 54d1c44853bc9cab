#!/usr/bin/env python3
"""Draw one-line RTL faults into a table, and run each against its test on a copy."""
import argparse
import concurrent.futures as cf
import csv
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
HEADER = ("# Deliberate test bugs. Each row is a one-line fault that is applied to a copy\n"
          "# of the tree and run against its test. It is never a switch in the product.\n")


def read_list(path):
    """Lines of 'ID text' in a list file, comments skipped."""
    entries = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, _, text = line.partition(" ")
                entries[ident] = text
    return entries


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
        code = stripped.split("//")[0]
        for name, pattern, _ in OPERATORS:
            if re.search(pattern, code):
                out.append((number, text))
                break
    return out


def mutate(text, skip=0):
    code, sep, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS[skip:]:
        match = re.search(pattern, code)
        if match:
            new_code = code[:match.start()] + replacement + code[match.end():]
            return name, new_code + sep + comment
    return None, None


def draw(args):
    table = ROOT / args.table
    rows = read_table(table) if table.exists() else []
    taken = {(r["file"], r["line"]) for r in rows}
    units = [u.split("=", 1) for u in args.units]
    pools = {"control": [], "data": []}
    for unit, test in units:
        for path in sorted((ROOT / "rtl").glob(f"{unit}*.v")):
            if unit == "hk_lf" and path.name.startswith(("hk_lf_cset", "hk_lf_engine", "hk_lf_eng_")):
                continue
            rel = str(path.relative_to(ROOT))
            for number, text in candidate_lines(path):
                if (rel, str(number)) in taken:
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                pools[kind].append(f"{unit}\t{test}\t{rel}\t{number}")
    next_id = len(rows) + 1
    for kind, count in (("control", args.count // 2), ("data", args.count - args.count // 2)):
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
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {args.table}")
    return 0


def run_one(row, build):
    work = build / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in ("rtl", "dv", "Makefile", "scripts"):
        src = ROOT / item
        if src.is_dir():
            shutil.copytree(src, work / item)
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
    proc = subprocess.run(["slang", "-Irtl/include", "--top", "hk_tx4", "-f", "rtl/hk_tx4.f",
                           "-q"], cwd=work, capture_output=True, text=True)
    if proc.returncode != 0:
        return row, "no-build", proc.stdout[-400:] + proc.stderr[-400:]
    build_cmd = ["make", "-s", "--no-print-directory", f"BUILD={work}/build",
                 f"build-{row['test']}"]
    proc = subprocess.run(build_cmd, cwd=work, capture_output=True, text=True)
    if proc.returncode != 0:
        return row, "no-build", proc.stdout[-400:] + proc.stderr[-400:]
    proc = subprocess.run(["make", "-s", "--no-print-directory", f"BUILD={work}/build",
                           f"run-{row['test']}"], cwd=work, capture_output=True, text=True,
                          timeout=1200)
    status = "killed" if proc.returncode != 0 else "survived"
    return row, status, proc.stdout[-400:]


def run(args):
    rows = read_table(ROOT / args.table)
    waived = read_list(ROOT / "dv" / "mutants_waived.txt")
    proved = read_list(ROOT / "dv" / "mutants_equivalent.txt")
    known_open = read_list(ROOT / "dv" / "mutants_open.txt")
    if args.units:
        rows = [r for r in rows if r["unit"] in args.units]
    proved_rows = [r for r in rows if r["id"] in proved]
    for row in proved_rows:
        print(f"{row['id']} {row['unit']:8} {row['file']}:{row['line']} {row['operator']:15} "
              f"proved equivalent")
    rows = [r for r in rows if r["id"] not in proved]
    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)
    results = []
    with cf.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, status, tail in pool.map(lambda r: run_one(r, build), rows):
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
    if other:
        print("rows that did not build or whose line is gone leave the table: "
              + ", ".join(i for i, _ in other))
    return 1 if unwaived else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--table", required=True)
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", default="hakodate")
    p_draw.add_argument("units", nargs="+", help="unit=test pairs")
    p_run = sub.add_parser("run")
    p_run.add_argument("--table", required=True)
    p_run.add_argument("--build", required=True)
    p_run.add_argument("--jobs", type=int, default=4)
    p_run.add_argument("--units", nargs="*")
    args = parser.parse_args()
    return draw(args) if args.cmd == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
