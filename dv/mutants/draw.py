#!/usr/bin/env python3
"""Draw mutant lines for one unit with shuf and append them to the mutant table.

The rows are deliberate test bugs. Each is applied to a copy of the tree by
run.py, never to the product.
"""

import argparse
from collections import Counter
import csv
import hashlib
import pathlib
import random
import re
import subprocess
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test", "waiver"]

# fixed operator list, tried in this order of preference
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge-gt", r"(?<=\s)>=(?=\s)", ">"),
    ("plus-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-plus", r"(?<=\s)-(?=\s)", "+"),
    ("true-false", r"1'b1", "1'b0"),
    ("false-true", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("drop-inv", r"~(?=[\w(])", ""),
    ("xor-and", r"(?<=\s)\^(?=\s)", "&"),
    ("bitand-bitor", r"(?<=\s)&(?=\s)", "|"),
]

CONTROL = re.compile(
    r"\b(if|case|state|valid|ready|ack|req|start|last|busy|full|empty|lock|count|"
    r"ptr|pointer|enable|en|done|stall|flush|restart|sel|select|bank|wr|rd)\w*",
    re.IGNORECASE)
SKIP = re.compile(
    r"^\s*(//|`|module\b|endmodule|import\b|localparam\b|parameter\b|input\b|output\b|"
    r"logic\b|typedef\b|genvar\b|end\b|begin\b|else\s*begin\s*$|default\b|assign\s+\w+\s*=\s*'0;)")


def line_ranges(scopes):
    """FILE or FILE:FIRST-LAST items as {file: [(first, last)]}."""
    ranges = {}
    for scope in scopes:
        name, _, span = scope.partition(":")
        first, _, last = span.partition("-")
        ranges.setdefault(name, []).append((int(first or 1), int(last or 1 << 30)))
    return ranges


def candidates(unit_dir, scopes=None):
    rows = []
    ranges = line_ranges(scopes or [])
    for path in sorted((ROOT / unit_dir).glob("*.sv")):
        name = path.relative_to(ROOT).as_posix()
        if ranges and name not in ranges:
            continue
        in_assert = False
        texts = path.read_text().splitlines()
        counts = Counter(text.split("//")[0].strip() for text in texts)
        for number, text in enumerate(texts, start=1):
            if "ifndef SYNTHESIS" in text:
                in_assert = True
            if in_assert:
                if "`endif" in text:
                    in_assert = False
                continue
            if not text.strip() or SKIP.match(text):
                continue
            if re.search(r"\b(assert|assume|cover|property)\b", text):
                continue
            if ranges and not any(first <= number <= last for first, last in ranges[name]):
                continue
            code = text.split("//")[0]
            # line numbers move as the RTL changes, so a scoped draw takes only
            # lines that run.py can find again by their text
            if ranges and counts[code.strip()] > 1:
                continue
            if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                continue
            rows.append((path.relative_to(ROOT).as_posix(), number, code))
    return rows


def mutate(code, rng):
    usable = [(name, pattern, new) for name, pattern, new in OPERATORS if re.search(pattern, code)]
    name, pattern, new = usable[rng.randrange(len(usable))]
    return re.sub(pattern, new, code, count=1), name


def shuffled(lines, seed):
    with tempfile.NamedTemporaryFile("w", delete=False) as listing, \
            tempfile.NamedTemporaryFile("wb", delete=False) as source:
        listing.write("\n".join(str(i) for i in range(len(lines))) + "\n")
        source.write(hashlib.shake_256(seed.encode()).digest(1 << 16))
    out = subprocess.run(["shuf", f"--random-source={source.name}", listing.name],
                         check=True, capture_output=True, text=True).stdout.split()
    return [lines[int(i)] for i in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("unit_dir")
    parser.add_argument("count", type=int)
    parser.add_argument("test", help="bench:test that the rows are run against")
    parser.add_argument("--refill", action="store_true",
                        help="add rows for a unit whose rows left the table because their lines are gone")
    parser.add_argument("--more", action="store_true",
                        help="a later draw over logic added since the unit's first draw")
    parser.add_argument("--lines", nargs="+", metavar="FILE[:FIRST-LAST]",
                        help="draw only from these files or line ranges of the unit")
    args = parser.parse_args()

    rows = list(csv.DictReader(TABLE.open(), delimiter="\t")) if TABLE.exists() else []
    seed = args.unit
    if any(row["unit"] == args.unit for row in rows):
        if not (args.refill or args.more):
            raise SystemExit(f"{args.unit} already has rows: later draws only add rows")
        seed = f"{args.unit}/{len(rows)}"

    used = {(row["file"], row["old"]) for row in rows}
    lines = [line for line in candidates(args.unit_dir, args.lines) if (line[0], line[2].strip()) not in used]
    order = shuffled(lines, seed)
    control = [line for line in order if CONTROL.search(line[2])]
    data = [line for line in order if not CONTROL.search(line[2])]
    want_control = (args.count + 1) // 2
    picked = control[:want_control] + data[:args.count - want_control]
    if len(picked) < args.count:
        picked += [line for line in order if line not in picked][:args.count - len(picked)]

    rng = random.Random(seed)
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for path, number, code in picked:
        new, _ = mutate(code, rng)
        rows.append({
            "id": f"M{next_id:02d}", "unit": args.unit, "file": path, "line": str(number),
            "class": "control" if CONTROL.search(code) else "data",
            "old": code.strip(), "new": new.strip(), "test": args.test, "waiver": "",
        })
        next_id += 1

    with TABLE.open("w", newline="") as fh:
        writer = csv.DictWriter(fh, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
