#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original with eqy."""
import argparse
import pathlib
import re
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import mutants  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]


def module_of(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE)
    return match.group(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--build", default="build/eqy")
    parser.add_argument("--depth", type=int, default=4)
    parser.add_argument("--nomatch", default="",
                        help="comma-separated signals that eqy must not match, so that the "
                             "logic around them is proved as one partition")
    parser.add_argument("ids", nargs="+")
    args = parser.parse_args()
    rows = {r["id"]: r for r in mutants.read_table(ROOT / args.table)}
    failures = 0
    for ident in args.ids:
        row = rows[ident]
        work = ROOT / args.build / ident
        work.mkdir(parents=True, exist_ok=True)
        source = ROOT / row["file"]
        lines = source.read_text().splitlines(keepends=True)
        index = int(row["line"]) - 1
        if lines[index].strip() != row["old"]:
            print(f"{ident}: line gone")
            failures += 1
            continue
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        (work / "gate.v").write_text("".join(lines))
        top = module_of(source)
        others = [str(p) for p in sorted((ROOT / "rtl").glob("*.v"))
                  if p != source and p.name != "hk_tx4.v"]
        include = ROOT / "rtl" / "include"

        def design(main_file):
            return (f"read_slang -I {include} {main_file} {' '.join(others)} --top {top}\n"
                    f"prep -top {top}\nmemory_map\nopt_clean\n")

        nomatch = ""
        if args.nomatch:
            names = args.nomatch.split(",")
            nomatch = (f"\n[match {top}]\n" + "".join(f"gold-nomatch {n}\n" for n in names)
                       + "".join(f"gate-nomatch {n}\n" for n in names))
        (work / "check.eqy").write_text(
            "[gold]\n" + design(source) + "\n[gate]\n" + design(work / "gate.v") + nomatch +
            f"\n[strategy sby]\nuse sby\ndepth {args.depth}\nengine smtbmc yices\n")
        proc = subprocess.run(["eqy", "-f", "check.eqy"], cwd=work, capture_output=True,
                              text=True)
        (work / "eqy.log").write_text(proc.stdout + proc.stderr)
        proved = proc.returncode == 0 and "Successfully proved designs equivalent" in proc.stdout
        print(f"{ident} {row['file']}:{row['line']} {'proved equivalent' if proved else 'NOT proved'}")
        failures += 0 if proved else 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
