#!/usr/bin/env python3
"""Merge the coverage.dat files of a coverage run and report lines, branches
and cover points per RTL unit."""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
BENCHES = ROOT / "dv" / "tb"
TARGET = 90.0

# folders of rtl/ left out of the figures
EXCLUDED = {
    "sim": "simulation models of the ASAP7 fakeram macros, replaced by the macros in layout",
}

# implicit else arms left out, by file and the text of the if line
EXCLUDED_ELSE = {
    ("rtl/common/zk_spram.sv", "if (access && i_we) begin"):
        "the write clock is gated by this condition, so it holds at every write-clock edge",
    ("rtl/common/zk_spram.sv", "if (access && !i_we) begin"):
        "the read clock is gated by this condition, so it holds at every read-clock edge",
}

# decision arms, whichever of Verilator's line or branch types holds them
ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}

# the test plan's cover points: a point is hit when every listed cover
# property (by label) and covergroup bin (by hierarchy prefix) was hit
COVER_POINTS = [
    ("every mode and GI", ["cg_mode_gi.mode_gi."]),
    ("each code rate with erasures, zk_vit", ["cg_rate_erased.rate_erased."]),
    ("each code rate with erasures, zk_demap", ["cg_demap_rate_erased.rate_erased."]),
    ("0 to 8 and 9 or more RS symbol errors", ["cg_rs_errors.errors."]),
    ("each interleaving length per mode", ["cg_tdi_length.mode_length."]),
    ("a stall past the absorbed length", ["c_stall_drop"]),
    ("DP reset with the sink stalled mid-packet", ["c_dp_reset_stalled_mid_packet"]),
    ("each slot-map bank outcome", ["cg_bank_outcome.outcome."]),
    ("each reset alone in mid-traffic and an access in the first cycle after it",
     ["c_rst_mid_traffic_access", "c_dp_rst_mid_traffic_access"]),
]


def fields(key):
    return dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)


def read_points(merged):
    points = collections.Counter()
    text = merged.read_text(errors="replace").splitlines()
    for line in text[1:]:
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise SystemExit(f"{merged}: cannot parse line: {line[:120]}")
        record = fields(match.group(1))
        key = tuple(record.get(name, "") for name in ("t", "f", "l", "n", "o", "S", "h", "bin"))
        points[key] += int(match.group(2))
    return points


def excluded_else(path, line):
    text = (ROOT / path).read_text().splitlines()[line - 1].strip()
    return (path.as_posix(), text) in EXCLUDED_ELSE


def unit_of(path):
    parts = pathlib.PurePosixPath(path).parts
    if len(parts) < 2 or parts[0] != "rtl":
        return None
    return parts[1] if len(parts) > 2 else "top"


def lines_of(spec, line):
    if not spec:
        return [int(line)]
    numbers = []
    for item in spec.split(","):
        first, _, last = item.partition("-")
        numbers += range(int(first), int(last or first) + 1)
    return numbers


def expected_data(out):
    """Every test of every bench that the run built, and its coverage.dat."""
    missing = []
    found = []
    for bench_dir in sorted(p for p in out.iterdir() if (p / "build.log").exists()):
        tests = BENCHES / bench_dir.name / "tests"
        for line in tests.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            data = bench_dir / line.split()[0] / "coverage.dat"
            (found if data.exists() else missing).append(data)
    return found, missing


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=pathlib.Path, help="the coverage run's build directory")
    args = parser.parse_args()
    out = args.out.resolve()

    found, missing = expected_data(out)
    if not found:
        print(f"coverage: no coverage.dat under {out}")
        return 1
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, found)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotate"), "--annotate-min", "1",
                    str(merged)], check=True, stdout=subprocess.DEVNULL)
    points = read_points(merged)

    # rtl points, summed over instances and tests
    lines = collections.defaultdict(collections.Counter)
    arms = collections.defaultdict(collections.Counter)
    user = collections.Counter()
    for (kind, path, line, column, comment, spec, hier, bin_name), count in points.items():
        if kind in ("user", "covergroup"):
            user[hier] += count
            continue
        path = pathlib.Path(path)
        if path.is_absolute():
            try:
                path = path.relative_to(ROOT)
            except ValueError:
                continue
        unit = unit_of(path.as_posix())
        if unit is None or unit in EXCLUDED:
            continue
        if kind == "line":
            for number in lines_of(spec, line):
                lines[unit][(path.as_posix(), number)] += count
        if comment in ARMS:
            if comment == "else" and kind == "branch" and excluded_else(path, int(line)):
                continue
            arms[unit][(path.as_posix(), int(line), int(column), comment)] += count

    failed = bool(missing)
    holes = out / "uncovered.txt"
    with holes.open("w") as fh:
        print(f"{'unit':8s} {'lines':>18s} {'branches':>18s}")
        units = {unit_of(path.relative_to(ROOT).as_posix()) for path in (ROOT / "rtl").rglob("*.sv")}
        for unit in sorted(units - set(EXCLUDED) - set(lines) - set(arms)):
            failed = True
            print(f"{unit:8s} no coverage data")
        for unit in sorted(set(lines) | set(arms)):
            line_hit = sum(1 for count in lines[unit].values() if count)
            arm_hit = sum(1 for count in arms[unit].values() if count)
            line_pct = 100.0 * line_hit / max(1, len(lines[unit]))
            arm_pct = 100.0 * arm_hit / max(1, len(arms[unit]))
            low = line_pct < TARGET or arm_pct < TARGET
            failed |= low
            print(f"{unit:8s} {line_hit:6d}/{len(lines[unit]):<6d} {line_pct:5.1f}% "
                  f"{arm_hit:6d}/{len(arms[unit]):<6d} {arm_pct:5.1f}%{'  below 90%' if low else ''}")
            for path, number in sorted(key for key, count in lines[unit].items() if not count):
                fh.write(f"{path}:{number} line\n")
            for path, number, column, comment in sorted(key for key, count in arms[unit].items()
                                                        if not count):
                fh.write(f"{path}:{number}:{column} {comment}\n")
    for name, reason in EXCLUDED.items():
        print(f"excluded rtl/{name}: {reason}")
    for (path, text), reason in EXCLUDED_ELSE.items():
        print(f"excluded else of {path} '{text}': {reason}")
    print(f"uncovered lines and branches: {holes.relative_to(ROOT) if holes.is_relative_to(ROOT) else holes}")

    # a cover property counts in every bench that has it, a bin once over all
    print("cover points")
    for point, names in COVER_POINTS:
        state = "hit"
        holes = []
        for name in names:
            matched = {key: count for key, count in user.items()
                       if (name.endswith(".") and key.startswith(name)) or key.endswith("." + name)}
            if not matched:
                state = "missing"
                holes.append(name)
                continue
            holes += [key for key, count in matched.items() if not count]
        if holes and state == "hit":
            state = "not hit"
        failed |= state != "hit"
        print(f"  {state:8s} {point}")
        for key in sorted(holes):
            print(f"           {key}")

    for data in missing:
        print(f"no coverage data: {data.relative_to(out)}")
    print("coverage: FAIL" if failed else "coverage: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
