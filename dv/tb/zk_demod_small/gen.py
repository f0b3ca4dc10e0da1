#!/usr/bin/env python3
"""Inputs and expected outputs of the zk_demod_small tests. Tests on a
partial-reception case are written here, the rest by the zk_demod generator."""

import argparse
import json
import pathlib
import runpy
import sys

import gen_acquire

SHARED = pathlib.Path(__file__).resolve().parent.parent / "zk_demod" / "gen.py"

# case, first symbol, symbols; the model lists only frames received whole, so
# the samples run past the frame that a test compares in part
PARTIAL_TESTS = {
    "small_main_mode1": ("small_mode1_partial", 160, 510),
    "small_main_mode2": ("small_mode2_partial", 160, 510),
    "small_main_mode3": ("small_mode3_partial", 160, 500),
    "small_acquire_mode1": ("small_mode1_offset_m20", 140, 1300),
    "small_bank_first_switch": ("small_mode1_gi32_bank", 140, 530),
    "small_bank_first_switch_unready": ("small_mode1_gi32_bank", 140, 530),
    "small_bank_countdown_restart": ("small_mode1_gi32_switch_a", 140, 1545),
}

# tests on a case with a countdown switch, which compare the first multiplex
# frame sent with the new set and the frame after it
SWITCH_TESTS = {"small_bank_countdown_restart"}

# tests that align on the first decoded packet in any expected frame
ALIGN_ANY = {"small_acquire_mode1"}

NULL_PACKET = [0x47, 0x1F, 0xFF, 0x10] + [0xFF] * 184


def small_ts(rows):
    """The one-layer build sends layer A's packets and a null in every other
    slot, since firmware loads the other layers' slots as null slots."""
    out = []
    for start in range(0, len(rows), 188):
        packet = [row.split() for row in rows[start:start + 188]]
        if int(packet[0][1], 16) == 0:
            out += rows[start:start + 188]
        else:
            out += [f"{b:02x} 3 {int(k == 187)}" for k, b in enumerate(NULL_PACKET)]
    return out


def layer_word(layer):
    """FORCE_LAYER and TMCC_CURRENT layout of doc/interface.rst."""
    from zkmodel import params as P
    return (P.MOD_CODE[layer["modulation"]] | P.RATE_CODE[layer["rate"]] << 4
            | layer.get("interleave", 0) << 8 | layer["segments"] << 12)


def write_acquire(case, out, decimation):
    """Expected NCO word and current set of an acquisition test."""
    from zkmodel import params as P
    size = P.fft_size(case["mode"]) // decimation
    rate = P.SAMPLE_RATE_HZ / decimation
    cfo = round(case["channel"].get("cfo_hz", 0.0) / rate * 2 ** 24)
    words = [layer_word(layer) for layer in case["layers"]]
    words += [0x77] * (3 - len(words))
    (out / "acquire.txt").write_text(f"{cfo} {2 ** 24 // size} "
                                     + " ".join(f"{w:08x}" for w in words) + "\n")


def switch_files(case, frames, rows, per_frame, new_map, out):
    """Bank 1's map, the frame numbers and sets of the switch, and the expected
    TS of the first frame of the new set and the next one."""
    from zkmodel import params as P
    switch = case["switch"]
    lag = max(P.ti_frames(case["mode"], layer.get("interleave", 0))
              for layer in switch["layers"])
    first_new = switch["frame"] - 1 - lag
    if first_new not in frames or first_new + 1 not in frames:
        raise SystemExit(f"the model expects frames {frames}, {first_new} and {first_new + 1} "
                         "wanted")
    (out / "slotmap_new.txt").write_text("".join(f"{v}\n" for v in new_map))
    words = []
    for layers in (case["layers"], switch["layers"]):
        words += [layer_word(layer) for layer in layers] + [0x77] * (3 - len(layers))
    (out / "switch.txt").write_text(f"{first_new} {switch['frame']} "
                                    + " ".join(f"{w:04x}" for w in words) + "\n")
    start = frames.index(first_new) * per_frame
    return rows[start:start + 2 * per_frame]


def partial_test(test, name, first, symbols, out, shared):
    from zkmodel import params as P

    case = json.loads((shared["CASES"] / f"{name}.json").read_text())
    assert case.get("partial") and case["layers"][0]["segments"] == 1
    case["first_symbol"] = first
    case["symbols"] = symbols
    case_path = out / f"{name}.json"
    case_path.write_text(json.dumps(case, indent=1))
    shared["run"]([shared["MODEL"] / "make_case.py", "--case", case_path, "--out", out])
    shared["run"]([shared["MODEL"] / "write_tables.py", "--out", out / "tables_model.txt",
                   "--case", case_path])
    summary = json.loads((out / "case.json").read_text())
    shared["small_samples"](out / "samples.txt")

    # the slots of layers B and C become null slots
    window = shared["SLOT_MAP_WINDOW"]
    load = shared["strip_load_file"](out / "tables_model.txt", out / "tables_full.apb")
    slots = summary["slots_per_frame"]
    maps = [[3] * slots, [3] * slots]
    for table, index, data in shared["table_entries"](load):
        if table == window and index % 8192 < slots:
            maps[index // 8192][index % 8192] = 0 if data == 0 else 3
    slot_map = maps[0]
    load = [line for line in load if not line.startswith((f"{window:04x}", f"{window + 4:04x}"))]
    load += shared["slot_map_writes"](slot_map)
    (out / "tables.apb").write_text("\n".join(load) + "\n")
    (out / "slotmap.txt").write_text("".join(f"{v}\n" for v in slot_map))
    with open(out / "readback.txt", "w") as f:
        for table, index, data in shared["readback_sample"](shared["table_entries"](load), 96):
            f.write(f"{table:04x} {index:04x} {data:08x}\n")

    # with forced timing decoding starts at the first frame boundary and zk_rs
    # delivers from the second, which is the first whole frame the model expects
    frames = summary["expected_frames"]
    if not frames:
        raise SystemExit(f"{name}: the model expects no whole frame from symbols {first} "
                         f"to {first + symbols}")
    rows = small_ts((out / "expected.ts").read_text().splitlines())
    per_frame = slots * 188
    check = rows if test in ALIGN_ANY else rows[:per_frame]
    if test in SWITCH_TESTS:
        check = switch_files(case, frames, rows, per_frame, maps[1], out)
    (out / "check.ts").write_text("\n".join(check) + "\n")
    (out / "known.ts").write_text("\n".join(rows) + "\n")
    if test in ALIGN_ANY:
        write_acquire(case, out, shared["SMALL_DECIMATION"])

    mode, gi = case["mode"], case["gi"]
    symbol_samples = P.symbol_samples(mode, gi) // shared["SMALL_DECIMATION"]
    meta = json.loads((out / "samples.txt.json").read_text())
    values = [first, symbol_samples, meta["samples"], mode, gi, slots, len(check) // 188,
              len(rows) // 188]
    (out / "stim.txt").write_text(" ".join(str(v) for v in values) + "\n")
    layer_a = sum(1 for v in slot_map if v == 0)
    print(f"{name}: symbols {first} to {first + symbols}, {meta['samples']} samples, "
          f"expected frames {frames}, {layer_a} of {slots} slots for layer A, "
          f"model receiver {summary['model_receiver']}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--out", required=True)
    args, _ = parser.parse_known_args()
    if args.test not in PARTIAL_TESTS and args.test not in gen_acquire.TESTS:
        runpy.run_path(str(SHARED), run_name="__main__")
        return
    shared = runpy.run_path(str(SHARED))
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    if args.test in gen_acquire.TESTS:
        return gen_acquire.generate(args.test, out, shared, globals())
    partial_test(args.test, *PARTIAL_TESTS[args.test], out, shared)


if __name__ == "__main__":
    sys.exit(main())
