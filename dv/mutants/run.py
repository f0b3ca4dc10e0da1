#!/usr/bin/env python3
"""Apply each mutant of the table to its own copy of the tree and run its test.

A mutant is killed only when its test fails or the testbench watchdog fires.
A mutant that does not build, or whose line is gone, kills nothing and is
reported as such.
"""

import argparse
import concurrent.futures
import csv
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
WORK = ROOT / "build" / "mutants"


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip().split("//")[0].strip() != row["old"]:
        matches = [i for i, text in enumerate(lines) if text.split("//")[0].strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run(row, timeout):
    tree = WORK / row["id"]
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for part in ("rtl", "dv"):
        shutil.copytree(ROOT / part, tree / part, ignore=shutil.ignore_patterns("__pycache__"))
    if not apply(row, tree):
        return "line gone"
    try:
        result = subprocess.run([sys.executable, "dv/run_tests.py", row["test"]], cwd=tree,
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "wall-clock time-out"
    bench = row["test"].split(":")[0]
    if (tree / "build" / bench / f"sim_{bench}").exists() is False:
        return "no build"
    summary = re.search(r"^(\d+) passed, (\d+) failed$", result.stdout, re.MULTILINE)
    if not summary:
        return "unparsed"
    passed, failed = int(summary.group(1)), int(summary.group(2))
    if failed:
        return "killed"
    return "survived" if passed else "unparsed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    parser.add_argument("--only", nargs="*", help="row ids to run")
    parser.add_argument("--test", help="run every row against this bench or test instead")
    args = parser.parse_args()
    rows = list(csv.DictReader(args.table.open(), delimiter="\t"))
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if args.test:
        rows = [dict(row, test=args.test) for row in rows]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run(row, args.timeout), rows))
    killed = survived = waived = proved = 0
    for row, outcome in zip(rows, outcomes):
        note = ""
        proof = re.match(r"proved equivalent by (\S+)", row["waiver"])
        if outcome == "survived" and proof:
            if not (ROOT / proof.group(1)).exists():
                outcome = "proof missing"
            else:
                outcome = "equivalent"
                proved += 1
                note = f"  {row['waiver']}"
        elif outcome == "survived" and row["waiver"]:
            waived += 1
            note = f"  waived: {row['waiver']}"
        print(f"{row['id']} {row['unit']:9s} {outcome:20s} {row['file']}:{row['line']}{note}")
        killed += outcome == "killed"
        survived += outcome not in ("killed", "equivalent") and not (outcome == "survived" and row["waiver"])
    print(f"mutants: {killed} killed, {proved} proved equivalent, {survived} not killed, {waived} waived")
    failed = survived > 0 or waived > 2
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
