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

# folders that Verilator gives no point, reported as not measured rather than
# as a pass or a missing row
UNMEASURED = {
    "pkg": "types, constants and eight functions (seg_carriers, seg_data_carriers, fft_log2, "
           "coherent_group_mixed, layer_word, word_layer, strobe_merge, strobe_mask); Verilator "
           "placed no counter in these files, at most a return arm without one, so the functions "
           "are exercised only through the lines that call them and have no figure of their own",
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

# benches whose name is not their unit's folder
BENCH_UNITS = {
    "zk_cg": "common",
    "zk_spram": "common",
    "zk_spram_tiled": "common",
    "zk_demod": "top",
    "zk_demod_small": "top",
    "zk_demod_wiring": "top",
    "zk_demod_wiring_small": "top",
}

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

LINE = re.compile(r"C '(.*)' (\d+)")

# counter set-up and increments in the C++ of a coverage build
INSERT = re.compile(r'__vlCoverInsert\((vlSelf|vlSymsp)->__Vcoverage \+ (\d+), first, (?:true|false), '
                    r'"([^"]*)", (\d+), (\d+), "[^"]*", "v_(\w+)/[^"]*", "([^"]*)", "([^"]*)"')
INCREMENT = re.compile(r'(vlSelf|vlSymsp)->__Vcoverage\[(\d+)\]')
SELF_CLASS = re.compile(r'\((V\w+)\* vlSelf\b')
RETURN = re.compile(r'\breturn\b')

RETURN_ARM = ("return arm, its counter follows the return and was removed from the model, "
              "so its reach is not known")
NO_COUNTER = "no counter in any model, Verilator removed the code as unreachable in every build"
AFTER_RETURN = ("after a return arm in the same function, counted by the function's own counter "
                "on every call, so its reach is not known")


def fields(key):
    return dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)


def parse(path, user_only=False):
    """Points of one coverage file, keyed by type, file, line, column, comment,
    line list, hierarchy and bin."""
    points = collections.Counter()
    text = path.read_text(errors="replace").splitlines()
    for line in text[1:]:
        if user_only and "\x01t\x02user" not in line and "\x01t\x02covergroup" not in line:
            continue
        match = LINE.fullmatch(line)
        if not match:
            raise SystemExit(f"{path}: cannot parse line: {line[:120]}")
        record = fields(match.group(1))
        key = tuple(record.get(name, "") for name in ("t", "f", "l", "n", "o", "S", "h", "bin"))
        points[key] += int(match.group(2))
    return points


def placement(bench_dir):
    """Points of one build, keyed by type, file, line, column, comment and line list
    as in parse, each true when the model increments at least one of its counters. Verilator adds an arm's increment after the arm's
    statements, so after a return it is dead code and is removed, and the point stays
    in the data at 0."""
    files = sorted((bench_dir / "obj").glob("*.cpp"))
    placed = {}
    copies = collections.defaultdict(list)
    local = set()
    shared = set()
    for cpp in files:
        owner = None
        pending = None
        for text in cpp.read_text(errors="replace").splitlines():
            found = SELF_CLASS.findall(text)
            if found:
                owner = found[-1]
            if "__vlCoverInsert(" in text:
                match = INSERT.search(text)
                if not match:
                    if "__Vcoverage +" in text:
                        raise SystemExit(f"{cpp}: cannot parse counter set-up: {text.strip()[:120]}")
                    continue
                array, index, path, line, column, kind, comment, spec = match.groups()
                key = (kind, path, line, column, comment, spec)
                # a module's point has a local counter and a shared one, a class's the
                # shared one only
                if array == "vlSelf":
                    pending = (owner, int(index), key)
                elif pending is not None and pending[2] == key:
                    copies[key].append((pending[0], pending[1], int(index)))
                    pending = None
                else:
                    copies[key].append((None, None, int(index)))
                continue
            for array, index in INCREMENT.findall(text):
                if array == "vlSymsp":
                    shared.add(int(index))
                elif owner is None:
                    raise SystemExit(f"{cpp}: counter increment outside a model function: {text.strip()[:120]}")
                else:
                    local.add((owner, int(index)))
    for key, entries in copies.items():
        placed[key] = any((owner, index) in local or counter in shared
                          for owner, index, counter in entries)
    return placed


def source_lines(path):
    return (ROOT / path).read_text().splitlines()


def has_return(path, first, last):
    text = source_lines(path)
    return any(RETURN.search(line.split("//")[0]) for line in text[first - 1:last])


def opens_routine(path, line):
    return re.search(r"\b(function|task)\b", source_lines(path)[line - 1].split("//")[0]) is not None


def excluded_else(path, line):
    text = (ROOT / path).read_text().splitlines()[line - 1].strip()
    return (path.as_posix(), text) in EXCLUDED_ELSE


def unit_of(path):
    parts = pathlib.PurePosixPath(path).parts
    if len(parts) < 2 or parts[0] != "rtl":
        return None
    return parts[1] if len(parts) > 2 else "top"


def bench_unit(bench):
    if bench in BENCH_UNITS:
        return BENCH_UNITS[bench]
    name = bench.removeprefix("zk_").removesuffix("_small")
    return name if (ROOT / "rtl" / name).is_dir() else None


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


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "   - "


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
    points = parse(merged)

    # a point counts only where the model of some build with data increments it
    placed = {}
    for bench_dir in sorted({data.parent.parent for data in found}):
        build_placed = placement(bench_dir)
        if not build_placed:
            print(f"coverage: no counters found in the model of {bench_dir.name}")
            return 1
        for key, state in build_placed.items():
            placed[key] = placed.get(key, False) or state

    # rtl points, summed over instances and tests
    rtl_points = collections.Counter()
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
        rtl_points[(kind, path.as_posix(), line, column, comment, spec)] += count

    # points without a counter in any model, and those of them that hold a return
    no_counter = set()
    returns = set()
    for key, count in rtl_points.items():
        kind, path, line, column, comment, spec = key
        if key not in placed:
            print(f"coverage: point {path}:{line}:{column} {comment} is in no model")
            return 1
        if placed[key]:
            continue
        if count:
            print(f"coverage: point {path}:{line}:{column} {comment} counted {count} without a counter")
            return 1
        no_counter.add(key)
        if comment in ARMS and has_return(path, int(line), max(lines_of(spec, line))):
            returns.add(key)
    return_lines = collections.defaultdict(list)
    for kind, path, line, column, comment, spec in returns:
        return_lines[path].append(int(line))

    # a case arm that ends in a return ran when a counter on a later line of its body
    # counted, such as that of a ?: or an if before the return; an if arm's condition
    # can hold counters of its own, so its arms are not read this way
    inside = collections.defaultdict(list)
    for (kind, path, line, column, comment, spec), count in rtl_points.items():
        if count:
            inside[path].append((int(line), count))
    reached = {}
    for key in returns:
        kind, path, line, column, comment, spec = key
        if comment != "case":
            continue
        first, last = int(line), max(lines_of(spec, line))
        counts = [count for number, count in inside[path] if first < number <= last]
        if counts:
            reached[key] = max(counts)

    # a routine's counter follows its return label, so it counts every call and says
    # nothing of its lines after an early return
    lines = collections.defaultdict(collections.Counter)
    arms = collections.defaultdict(collections.Counter)
    measured = set()
    counted = set()
    dead = set()
    unknown = {}
    for key, count in rtl_points.items():
        kind, path, line, column, comment, spec = key
        unit = unit_of(path)
        numbers = lines_of(spec, line)
        cut = None
        if key in reached or (kind == "line" and comment == "block" and opens_routine(path, int(line))):
            later = [arm for arm in return_lines[path] if int(line) < arm <= max(numbers)]
            cut = min(later) if later else None
        if key in reached:
            count = reached[key]
        if kind == "line":
            for number in numbers:
                lines[unit][(path, number)] += 0
                if key in returns and key not in reached:
                    unknown.setdefault((path, number), RETURN_ARM)
                elif cut is not None and number > cut:
                    unknown.setdefault((path, number), AFTER_RETURN)
                else:
                    lines[unit][(path, number)] += count
                    measured.add((path, number))
        if comment in ARMS:
            if comment == "else" and kind == "branch" and excluded_else(pathlib.Path(path), int(line)):
                continue
            arm = (path, int(line), int(column), comment)
            arms[unit][arm] += count
            if key in returns and key not in reached:
                unknown.setdefault(arm, RETURN_ARM)
            else:
                measured.add(arm)
        target = [(path, number) for number in numbers] if kind == "line" else []
        if comment in ARMS:
            target.append((path, int(line), int(column), comment))
        for item in target:
            if key in no_counter and key not in returns:
                dead.add(item)
            elif key not in no_counter:
                counted.add(item)
    for item in measured:
        unknown.pop(item, None)
    for item in dead - counted - set(unknown):
        unknown[item] = NO_COUNTER

    # cover properties and bins per unit, from the tests of the unit's own benches; the
    # large and small benches of a unit share their testbench, so a point counts once
    # over both
    unit_user = collections.defaultdict(collections.Counter)
    for data in found:
        unit = bench_unit(data.parent.parent.name)
        if unit is None:
            continue
        for key, count in parse(data, user_only=True).items():
            unit_user[unit][key[6]] += count

    failed = bool(missing)
    not_measured = []
    holes = out / "uncovered.txt"
    units = {unit_of(path.relative_to(ROOT).as_posix()) for path in (ROOT / "rtl").rglob("*.sv")}
    units -= set(EXCLUDED)
    with holes.open("w") as fh:
        print(f"{'unit':8s} {'lines':>19s} {'branches':>19s} {'cover points':>13s}")
        for unit in sorted(units):
            covered = unit_user[unit]
            cover_hit = sum(1 for count in covered.values() if count)
            cover = f"{cover_hit:6d}/{len(covered):<6d}"
            open_lines = [key for key in lines[unit] if unknown.get(key) in (RETURN_ARM, AFTER_RETURN)]
            open_arms = [key for key in arms[unit] if unknown.get(key) == RETURN_ARM]
            if len(open_lines) == len(lines[unit]) and len(open_arms) == len(arms[unit]):
                if unit in UNMEASURED:
                    not_measured.append(unit)
                    print(f"{unit:8s} {'not measured':>19s} {'not measured':>19s} {cover}")
                else:
                    failed = True
                    print(f"{unit:8s} {'no data':>19s} {'no data':>19s} {cover}")
                continue
            line_hit = sum(1 for count in lines[unit].values() if count)
            arm_hit = sum(1 for count in arms[unit].values() if count)
            line_total = len(lines[unit])
            arm_total = len(arms[unit])
            low = (100.0 * line_hit < TARGET * line_total) or (100.0 * arm_hit < TARGET * arm_total)
            failed |= low or cover_hit < len(covered)
            note = "  below 90%" if low else ""
            if open_lines or open_arms:
                note += f"  not measured {len(open_lines)} lines {len(open_arms)} branches"
            print(f"{unit:8s} {line_hit:6d}/{line_total:<6d} {percent(line_hit, line_total)} "
                  f"{arm_hit:6d}/{arm_total:<6d} {percent(arm_hit, arm_total)} {cover}{note}")
            for key in sorted(key for key, count in lines[unit].items() if not count):
                path, number = key
                note = f", {unknown[key]}" if key in unknown else ""
                fh.write(f"{unit} {path}:{number} line{note}\n")
            for key in sorted(key for key, count in arms[unit].items() if not count):
                path, number, column, comment = key
                note = f", {unknown[key]}" if key in unknown else ""
                fh.write(f"{unit} {path}:{number}:{column} {comment}{note}\n")
            for name in sorted(key for key, count in covered.items() if not count):
                fh.write(f"{unit} cover {name}\n")
    for name, reason in EXCLUDED.items():
        print(f"excluded rtl/{name}: {reason}")
    for name, reason in UNMEASURED.items():
        state = "not measured" if name in not_measured else "measured"
        print(f"{state} rtl/{name}: {reason}")
    print(f"not measured, counted as not hit: {RETURN_ARM}; lines {AFTER_RETURN}")
    for (path, text), reason in EXCLUDED_ELSE.items():
        print(f"excluded else of {path} '{text}': {reason}")
    print(f"uncovered lines, branches and cover points: "
          f"{holes.relative_to(ROOT) if holes.is_relative_to(ROOT) else holes}")

    # a cover property counts in every testbench that has it, a bin once over all
    print("cover points of the test plan")
    for point, names in COVER_POINTS:
        state = "hit"
        missed = []
        for name in names:
            matched = {key: count for key, count in user.items()
                       if (name.endswith(".") and key.startswith(name)) or key.endswith("." + name)}
            if not matched:
                state = "missing"
                missed.append(name)
                continue
            missed += [key for key, count in matched.items() if not count]
        if missed and state == "hit":
            state = "not hit"
        failed |= state != "hit"
        print(f"  {state:8s} {point}")
        for key in sorted(missed):
            print(f"           {key}")

    for data in missing:
        print(f"no coverage data: {data.relative_to(out)}")
    if failed:
        print("coverage: FAIL")
    elif not_measured:
        print(f"coverage: PASS on the measured units, not measured: {', '.join(not_measured)}")
    else:
        print("coverage: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
