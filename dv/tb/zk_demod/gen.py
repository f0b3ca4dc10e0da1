#!/usr/bin/env python3
"""Inputs and expected outputs of the zk_demod and zk_demod_small tests."""

import argparse
import json
import pathlib
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
MODEL = ROOT / "dv" / "model"
CASES = ROOT / "dv" / "tests" / "cases"
sys.path.insert(0, str(MODEL))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from zkmodel import files  # noqa: E402
import gen_mod  # noqa: E402
import gen_path  # noqa: E402
import gen_hier  # noqa: E402
import gen_power  # noqa: E402
import gen_layers  # noqa: E402
import gen_mix  # noqa: E402
import gen_sp  # noqa: E402

SLOT_MAP_WINDOW = 0x280
SMALL_DECIMATION = 8

# case, first symbol, symbols; None for tests without a signal
TESTS = {
    "apb_regs": None,
    "apb_irq": ("mode1_qpsk12_awgn", 180, 60),
    "tables": ("mode1_qpsk12_awgn", 180, 60),
    "rst_traffic": ("mode1_qpsk12_awgn", 180, 110),
    "dp_reset_traffic": ("mode1_qpsk12_awgn", 180, 110),
    "dp_reset_ts_stall": ("mode1_qpsk12_awgn", 180, 90),
    "ts_backpressure": ("mode1_qpsk12_awgn", 180, 90),
    "dp_reset_ts_stall_decoded": ("mode1_qpsk12_awgn", 180, 460),
    "main_qpsk12_first": ("mode1_qpsk12_awgn", 180, 250),
    "main_qpsk12": ("mode1_qpsk12_awgn", 180, 460),
    "main_qpsk12_first_test_mode": ("mode1_qpsk12_awgn", 180, 250),
    "main_qpsk23_offsets": ("mode1_qpsk23_offsets", 180, 460),
    "commit_under_reset": None,
    "small_apb_regs": None,
    "small_commit_under_reset": None,
    "small_rst_traffic": ("mode1_qpsk12_awgn", 180, 110),
    **gen_mod.MOD_TESTS,
}

# the multiplex frame that a chain test compares, 1 unless listed
CHECK_FRAME = {"main_qpsk12_first": 0, "main_qpsk12_first_test_mode": 0}

import gen_topa  # noqa: E402

TESTS.update(gen_topa.TESTS)
CHECK_FRAME.update(gen_topa.CHECK_FRAME)

import gen_level  # noqa: E402

TESTS.update(gen_level.TESTS)


def run(cmd):
    subprocess.run([sys.executable, *map(str, cmd)], cwd=ROOT, check=True)


def strip_load_file(src, dst):
    """Address and data of every write, comments dropped."""
    lines = []
    for line in pathlib.Path(src).read_text().splitlines():
        line = line.split("#", 1)[0].split()
        if len(line) == 2:
            lines.append(f"{line[0]} {line[1]}")
    pathlib.Path(dst).write_text("\n".join(lines) + "\n")
    return lines


def table_entries(load_lines):
    """(window, index, data) of every table data write in a load file."""
    index = {}
    out = []
    for line in load_lines:
        addr, data = (int(v, 16) for v in line.split())
        window = addr & ~0xF
        if addr & 0xF == 0:
            index[window] = data & 0xFFFF
        elif addr & 0xF == 4:
            out.append((window, index[window], data))
            index[window] = (index[window] + 1) & 0xFFFF
    return out


def readback_sample(entries, count):
    """First and last entry of every table and an even spread of the rest."""
    picked = {}
    by_window = {}
    for entry in entries:
        by_window.setdefault(entry[0], []).append(entry)
    for rows in by_window.values():
        picked[rows[0][:2]] = rows[0]
        picked[rows[-1][:2]] = rows[-1]
    step = max(1, len(entries) // count)
    for entry in entries[::step]:
        picked[entry[:2]] = entry
    return sorted(picked.values())


def small_samples(path):
    """The center of the full band at one eighth of the rate, as a tuner set
    for one-segment reception would deliver it."""
    from scipy import signal
    x = files.read_samples(path)
    y = signal.resample_poly(x, 1, SMALL_DECIMATION, window=("kaiser", 8.0))
    power = float(np.mean(np.abs(y) ** 2))
    meta = json.loads(pathlib.Path(str(path) + ".json").read_text())
    meta["decimation"] = SMALL_DECIMATION
    return files.write_samples(path, y, meta, reference_power=power)


def slot_map_writes(slot_map):
    lines = [f"{SLOT_MAP_WINDOW:04x} 00000000"]
    lines += [f"{SLOT_MAP_WINDOW + 4:04x} {int(v):08x}" for v in slot_map]
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    gen_level.prepare(args.test, out)
    if args.test in gen_path.TESTS:
        return gen_path.generate(args.test, out, sys.modules[__name__])
    if args.test in gen_sp.TESTS:
        return gen_sp.generate(args.test, out, sys.modules[__name__])
    if args.test in gen_layers.TESTS:
        return gen_layers.generate(args.test, out, sys.modules[__name__])
    if args.test in gen_mix.TESTS:
        return gen_mix.generate(args.test, out, sys.modules[__name__])
    if args.test in gen_hier.TESTS:
        return gen_hier.generate(args.test, out, sys.modules[__name__])
    if args.test in gen_power.TESTS:
        return gen_power.generate(args.test, out, sys.modules[__name__])
    if args.test not in TESTS:
        raise SystemExit(f"unknown test {args.test}")
    small = args.test.startswith("small_")

    spec = TESTS[args.test]
    if spec is None:
        (out / "stim.txt").write_text("0 0 0 0 0 0 0 0\n")
        return
    name, first, symbols = spec
    case = json.loads((CASES / f"{name}.json").read_text())
    case["first_symbol"] = first
    case["symbols"] = symbols
    case_path = out / f"{name}.json"
    case_path.write_text(json.dumps(case, indent=1))
    run([MODEL / "make_case.py", "--case", case_path, "--out", out, *gen_topa.case_flags(args.test)])
    gen_mod.prepare(out, case_path)
    run([MODEL / "write_tables.py", "--out", out / "tables_model.txt", "--case", case_path])
    summary = json.loads((out / "case.json").read_text())
    load = strip_load_file(out / "tables_model.txt", out / "tables.apb")

    slot_map = [int(line.split()[2], 16) for line in (out / "tables.txt").read_text().splitlines()
                if line.startswith("TABLE_SLOT_MAP") and int(line.split()[1], 16) < 8192]
    slots = summary["slots_per_frame"]
    assert len(slot_map) == slots

    size = 1024 << case["mode"]
    symbol_samples = size + (size >> (2 + case["gi"]))
    if small:
        # layer A keeps the center segment only, every other slot carries a null
        small_samples(out / "samples.txt")
        symbol_samples //= SMALL_DECIMATION
        partial = dict(case, layers=[
            {"modulation": "qpsk", "rate": "1/2", "interleave": 0, "segments": 1},
            {"modulation": "qpsk", "rate": "1/2", "interleave": 0, "segments": 12}],
            partial=True)
        partial_path = out / "partial.json"
        partial_path.write_text(json.dumps(partial, indent=1))
        run([MODEL / "write_tables.py", "--out", out / "tables_partial.txt",
             "--case", partial_path])
        entries = table_entries(strip_load_file(out / "tables_partial.txt",
                                                out / "tables_partial.apb"))
        slot_map = [0] * slots
        for window, index, data in entries:
            if window == SLOT_MAP_WINDOW and index < slots:
                slot_map[index] = data if data == 0 else 3
        load = [line for line in load if not line.startswith(f"{SLOT_MAP_WINDOW:04x}")
                and not line.startswith(f"{SLOT_MAP_WINDOW + 4:04x}")]
        load += slot_map_writes(slot_map)
        (out / "tables.apb").write_text("\n".join(load) + "\n")

    (out / "slotmap.txt").write_text("".join(f"{v}\n" for v in slot_map))
    entries = table_entries(load)
    with open(out / "readback.txt", "w") as f:
        for window, index, data in readback_sample(entries, 96):
            f.write(f"{window:04x} {index:04x} {data:08x}\n")

    # whole expected frames, and the frame compared in order
    frames = summary["expected_frames"]
    check_packets = 0
    known_packets = 0
    check_frame = CHECK_FRAME.get(args.test, 1)
    if (out / "expected.ts").exists() and check_frame in frames and not small:
        rows = (out / "expected.ts").read_text().splitlines()
        per_frame = slots * 188
        start = frames.index(check_frame) * per_frame
        (out / "check.ts").write_text("\n".join(rows[start:start + per_frame]) + "\n")
        (out / "known.ts").write_text("\n".join(rows) + "\n")
        check_packets = slots
        known_packets = len(rows) // 188

    meta = json.loads((out / "samples.txt.json").read_text())
    values = [first, symbol_samples, meta["samples"], case["mode"], case["gi"], slots,
              check_packets, known_packets]
    (out / "stim.txt").write_text(" ".join(str(v) for v in values) + "\n")
    gen_topa.extra(args.test, out, case_path)
    gen_mod.finish(args.test, out)
    print(f"{args.test}: {name}, symbols {first} to {first + symbols}, "
          f"{meta['samples']} samples, expected frames {frames}, "
          f"{check_packets} packets compared, {len(load)} table writes")


if __name__ == "__main__":
    main()
