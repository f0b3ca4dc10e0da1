#!/usr/bin/env python3
"""Sum verilator_coverage's merged data of a coverage run into line, branch and
cover-point figures per RTL unit."""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
BENCHES = ROOT / "dv" / "tb"
BUILDS = [ROOT / "rtl" / "zk_demod_large.f", ROOT / "rtl" / "zk_demod_small.f"]
TARGET = 90.0

# folders of rtl/ left out of the figures
EXCLUDED_UNITS = {
    "sim": "simulation models of the ASAP7 fakeram macros, replaced by the macros in layout",
}

# arms left out, by file, line and arm, with the text the line must still hold
EXCLUDED_ARMS = {
    ("rtl/common/zk_spram.sv", 53, "else"): (
        "if (access && i_we) begin",
        "the write clock is gated by this condition, so it holds at every write-clock edge"),
    ("rtl/common/zk_spram.sv", 84, "else"): (
        "if (access && !i_we) begin",
        "the read clock is gated by this condition, so it holds at every read-clock edge"),
}

# a package file need not be in the data, and is counted where it has points
PACKAGES = ("packages, because Verilator places points in the functions of some packages only, "
            "and the others are counted only through the lines that call them")

# decision arms, whichever of Verilator's line or branch types holds them
ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}

# the test plan's cover points: hit when every cover property (by label) and
# covergroup bin (by hierarchy prefix) that matches is hit, and one matches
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

POINT = re.compile(r"C '(.*)' (\d+)")
INFO = re.compile(r"TN:.*|SF:(.+)|DA:(\d+),(\d+)|BRDA:\d+,\d+,\w*,\d+|BR[FH]:\d+|(end_of_record)")


def unit_of(path):
    parts = pathlib.PurePosixPath(path).parts
    if len(parts) < 2 or parts[0] != "rtl":
        return None
    return parts[1] if len(parts) > 2 and parts[1] != "top" else "top"


def read_points(path):
    """(fields, count) of every point of a coverage data file."""
    text = path.read_text(errors="replace").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        raise SystemExit(f"coverage: {path} has no coverage data header")
    points = []
    for line in text[1:]:
        match = POINT.fullmatch(line)
        if not match:
            raise SystemExit(f"coverage: {path}: cannot parse line: {line[:120]}")
        record = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        if not {"t", "f", "l", "h"} <= record.keys():
            raise SystemExit(f"coverage: {path}: point without type, file, line or hierarchy: {line[:120]}")
        points.append((record, int(match.group(2))))
    return points


def read_lines(path):
    """Count of every source line of every file record of an lcov info file."""
    files, current = {}, None
    for line in path.read_text().splitlines():
        match = INFO.fullmatch(line)
        source, number, count, end = match.groups() if match else (None,) * 4
        if not match or (source and current is not None) or ((end or number) and current is None):
            raise SystemExit(f"coverage: {path}: cannot parse line or record: {line[:120]}")
        if source:
            current = files.setdefault(source, {})
        elif end:
            current = None
        elif number:
            current[int(number)] = int(count)
    if current is not None:
        raise SystemExit(f"coverage: {path}: last record has no end_of_record")
    return files


def test_data(out):
    """Every CI test of every bench that the run built, and its coverage data."""
    found, missing = [], []
    for bench_dir in sorted(p for p in out.iterdir() if (p / "build.log").exists()):
        for line in (BENCHES / bench_dir.name / "tests").read_text().splitlines():
            if line.strip() and not line.strip().startswith("#"):
                data = bench_dir / line.split()[0] / "coverage.dat"
                (found if data.exists() else missing).append(data)
    return found, missing


def rtl_files():
    """RTL files of either build, each with its kind: package, process (a module
    with an always block or a function) or wiring."""
    files = {}
    for build in BUILDS:
        for name in build.read_text().split():
            if name.startswith("rtl/") and unit_of(name) not in EXCLUDED_UNITS:
                text = (ROOT / name).read_text()
                files[name] = ("package" if re.search(r"^package\b", text, re.M) else
                               "process" if re.search(r"\b(always\w*|function)\b", text) else "wiring")
    return files


def percent(hit, total):
    return f"{hit:6d}/{total:<6d} {100.0 * hit / total:5.1f}%" if total else f"{'none':>19s}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=pathlib.Path, help="the coverage run's build directory")
    out = parser.parse_args().out.resolve()

    found, missing = test_data(out)
    if not found:
        print(f"coverage: no coverage.dat under {out}")
        return 1
    # verilator_coverage passes over a line it cannot read, so every input is parsed first
    for data in found:
        read_points(data)
    merged, info = out / "merged.dat", out / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, found)], cwd=ROOT, check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], cwd=ROOT, check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotate"), "--annotate-min", "1",
                    str(merged)], cwd=ROOT, check=True, stdout=subprocess.DEVNULL)

    # lines per file as the lcov info gives them, arms and cover points summed over instances
    lines = collections.defaultdict(dict)
    for path, counts in read_lines(info).items():
        if unit_of(path) not in (None, *EXCLUDED_UNITS):
            lines[unit_of(path)].update({(path, number): count for number, count in counts.items()})
    arms = collections.defaultdict(collections.Counter)
    covers = collections.Counter()
    excluded = set()
    for record, count in read_points(merged):
        arm = (record["f"], int(record["l"]), record.get("o"))
        if record["t"] in ("user", "covergroup"):
            covers[record["h"]] += count
        elif arm in EXCLUDED_ARMS:
            excluded.add(arm)
        elif unit_of(record["f"]) not in (None, *EXCLUDED_UNITS) and record.get("o") in ARMS:
            arms[unit_of(record["f"])][(*arm[:2], int(record.get("n", 0)), arm[2])] += count

    files = rtl_files()
    units = sorted({unit_of(name) for name in files})
    processes = {name for name, kind in files.items() if kind == "process"}
    absent = sorted(processes - {path for unit in lines.values() for path, _ in unit})
    failed = bool(missing or absent)
    holes = out / "uncovered.txt"
    print(f"{'unit':8s} {'lines':>19s} {'branches':>19s}")
    with holes.open("w") as fh:
        for unit in units:
            line_hit = sum(1 for count in lines[unit].values() if count)
            arm_hit = sum(1 for count in arms[unit].values() if count)
            low = (100.0 * line_hit < TARGET * len(lines[unit]) or
                   100.0 * arm_hit < TARGET * len(arms[unit]))
            if not lines[unit]:
                only_packages = all(files[name] == "package" for name in files if unit_of(name) == unit)
                failed |= not only_packages
                print(f"{unit:8s} {'no points' if only_packages else 'no data':>19s}")
                continue
            failed |= low
            print(f"{unit:8s} {percent(line_hit, len(lines[unit]))} {percent(arm_hit, len(arms[unit]))}"
                  f"{'  below 90%' if low else ''}")
            fh.writelines(f"{path}:{number} line\n" for (path, number), count in sorted(lines[unit].items())
                          if not count)
            fh.writelines(f"{path}:{number}:{column} {arm}\n"
                          for (path, number, column, arm), count in sorted(arms[unit].items()) if not count)
        fh.writelines(f"cover {name}\n" for name, count in sorted(covers.items()) if not count)
    cover_hit = sum(1 for count in covers.values() if count)
    failed |= cover_hit < len(covers)
    print(f"cover properties and covergroup bins hit: {cover_hit} of {len(covers)}")

    for name, reason in EXCLUDED_UNITS.items():
        print(f"excluded rtl/{name}: {reason}")
    print(f"not required in the data: {PACKAGES}")
    for (path, number, arm), (text, reason) in EXCLUDED_ARMS.items():
        stale = (ROOT / path).read_text().splitlines()[number - 1].strip() != text
        failed |= stale
        state = ", no longer there" if stale else "" if (path, number, arm) in excluded else ", not in the data"
        print(f"excluded {arm} of {path}:{number} '{text}'{state}: {reason}")
    print(f"uncovered lines, branches and cover points: {holes}")

    print("cover points of the test plan")
    for point, names in COVER_POINTS:
        missed = []
        state = "hit"
        for name in names:
            matched = [key for key in covers if key.endswith(f".{name}") or (
                name.endswith(".") and (key.startswith(name) or f".{name}" in key))]
            if not matched:
                state = "missing"
                missed.append(name)
            missed += [key for key in matched if not covers[key]]
        if missed and state == "hit":
            state = "not hit"
        failed |= state != "hit"
        print(f"  {state:8s} {point}")
        for key in sorted(missed):
            print(f"           {key}")

    for path in absent:
        print(f"no coverage data for file: {path}")
    for data in missing:
        print(f"no coverage data for test: {data.relative_to(out).parent}")
    print("coverage: FAIL" if failed else "coverage: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
