"""Inputs of the small-build acquisition tests with nothing forced, on a
partial-reception signal whose pilot positions and TMCC codes may be drawn
apart from the model's tables."""

import json
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import make_case  # noqa: E402
from zkmodel import apb, tables  # noqa: E402
from zkmodel import params as P  # noqa: E402
from zkmodel import tmcc as T  # noqa: E402

# case, first symbol, symbols, TS_START_DELAY
TESTS = {
    "small_acquire_drawn_mode1": ("small_mode1_drawn_pilots", 140, 1150, 40),
    "small_acquire_model_mode1": ("small_mode1_qpsk_center", 140, 1150, 40),
    "small_acquire_drawn_mode2": ("small_mode2_gi32_drawn_pilots", 140, 1150, 28),
    "small_acquire_redrawn_mode2": ("small_mode2_gi32_redrawn_pilots", 140, 1150, 28),
}

# the margin of the small build's pruned range (doc/interface.rst)
MARGIN = 32

# valid TMCC codes of each field, in the order of TMCC_CODES fields
VALID_CODES = {"modulation": list(range(4)), "rate": list(range(5)),
               "interleave": list(range(4)), "segments": list(range(1, 14))}


def draw_layout(mode, seed):
    """Pilot positions of both layouts for every segment, off the SP grid,
    with the standard's counts per 108-carrier block. Segments 1 and 2 keep
    one block's share in the carriers next to the center segment, so those
    pilots sit inside the small build's range."""
    rng = np.random.default_rng(seed)
    blocks = 1 << (mode - 1)
    size = P.seg_carriers(mode)
    layout = {}
    for segment in range(P.SEGMENTS):
        near = set()
        if segment == 1:
            near = set(range(size - MARGIN, size))
        elif segment == 2:
            near = set(range(MARGIN))
        off_grid = [k for k in range(size) if k % 3]
        near_pool = [k for k in off_grid if k in near] if near else off_grid
        far_pool = [k for k in off_grid if k not in near]

        def take(count, pools, taken):
            """count positions, one block's share from the near pool first"""
            out = []
            for pool, share in pools:
                free = [k for k in pool if k not in taken and k not in out]
                out += [int(k) for k in rng.choice(free, min(share, count - len(out)),
                                                   replace=False)]
            assert len(out) == count
            return out

        def pools(per_block):
            if not near:
                return [(off_grid, per_block * blocks)]
            return [(near_pool, per_block), (far_pool, per_block * (blocks - 1))]

        tmcc = take(blocks, pools(1), set())
        ac1 = take(2 * blocks, pools(2), set(tmcc))
        dif_tmcc = take(5 * blocks, pools(5), set(ac1))
        ac2_pools = pools(4)
        ac2_pools[-1] = (ac2_pools[-1][0], ac2_pools[-1][1] + blocks - 1)
        ac2 = take(5 * blocks - 1, ac2_pools, set(ac1) | set(dif_tmcc))
        layout[segment, True] = {"tmcc": sorted(tmcc), "ac1": sorted(ac1), "ac2": [], "cp": []}
        layout[segment, False] = {"tmcc": sorted(dif_tmcc), "ac1": sorted(ac1),
                                  "ac2": sorted(ac2), "cp": [0]}
    return layout


def draw_codes(seed):
    """value -> code per field, every valid code of a field moved to another
    valid code"""
    rng = np.random.default_rng(seed)
    codes = {}
    for name, valid in VALID_CODES.items():
        while True:
            order = [int(v) for v in rng.permutation(valid)]
            if all(a != b for a, b in zip(order, valid)):
                break
        codes[name] = dict(zip(order, valid))
    return codes


def code_entries(codes):
    """TABLE_TMCC_CODES in the zk_tmcc format: valid bit 7, value in 3:0."""
    out = []
    for field, (name, count) in enumerate(apb.TMCC_FIELDS):
        value_of = {code: value for value, code in codes[name].items()}
        for code in range(count):
            data = 0x80 | value_of[code] if code in value_of else 0
            out.append((64 * field + code, data))
    return out


def use_layout(layout, mode):
    """The drawn positions replace the model's tables for the transmitter,
    the model receiver and the load file alike."""
    model = tables.pilot_positions

    def positions(layout_mode, segment, coherent):
        if layout_mode != mode:
            return model(layout_mode, segment, coherent)
        return {kind: list(v) for kind, v in layout[segment, bool(coherent)].items()}

    tables.pilot_positions = positions


def use_codes(codes):
    def layer_field(layer):
        if layer is None:
            return [int(c) for c in T.UNUSED_LAYER]
        return (T._bits(codes["modulation"][P.MOD_CODE[layer.modulation]], 3)
                + T._bits(codes["rate"][P.RATE_CODE[layer.rate]], 3)
                + T._bits(codes["interleave"][layer.interleave], 3)
                + T._bits(codes["segments"][layer.segments], 4))

    T.layer_field = layer_field


def raw_words(bits):
    """TMCC_RAW_0..6 of a frame: Bn in bit n mod 32 of word n / 32."""
    words = [0] * 7
    for n, b in enumerate(bits):
        words[n // 32] |= int(b) << (n % 32)
    return words


def readback(load, mode, shared):
    """The whole TMCC_CODES table, the pilot positions of segments 0 to 2 in
    the case's mode, and the shared sample of the rest."""
    entries = shared["table_entries"](load)
    pos_window = apb.window("TABLE_PILOT_POS")
    codes_window = apb.window("TABLE_TMCC_CODES")
    picked = {e[:2]: e for e in shared["readback_sample"](entries, 96)}
    for window, index, data in entries:
        if window == codes_window or (window == pos_window and index // 4096 == mode - 1
                                      and index % 2048 // 128 <= 2):
            picked[window, index] = (window, index, data)
    return sorted(picked.values())


def generate(test, out, shared, small):
    name, first, symbols, delay = TESTS[test]
    case = json.loads((shared["CASES"] / f"{name}.json").read_text())
    assert case.get("partial") and case["layers"][0]["segments"] == 1
    mode, gi = case["mode"], case["gi"]
    case["first_symbol"] = first
    case["symbols"] = symbols
    case_path = out / f"{name}.json"
    case_path.write_text(json.dumps(case, indent=1))

    codes = None
    if "pilot_layout_seed" in case:
        use_layout(draw_layout(mode, case["pilot_layout_seed"]), mode)
    if "tmcc_code_seed" in case:
        codes = draw_codes(case["tmcc_code_seed"])
        use_codes(codes)
    argv = sys.argv
    sys.argv = ["make_case.py", "--case", str(case_path), "--out", str(out)]
    try:
        make_case.main()
    finally:
        sys.argv = argv
    summary = json.loads((out / "case.json").read_text())
    shared["small_samples"](out / "samples.txt")

    # tables: the slots of B and C become null slots
    cfg = make_case.make_config(case, mode, gi)
    contents = apb.all_tables(cfg)
    if codes is not None:
        contents["TABLE_TMCC_CODES"] = code_entries(codes)
    slot_map = [0 if v == 0 else 3 for v in tables.slot_map(cfg)]
    contents["TABLE_SLOT_MAP"] = list(enumerate(slot_map))
    apb.write_load_file(out / "tables_model.txt", contents, f"tables of {name}")
    load = shared["strip_load_file"](out / "tables_model.txt", out / "tables.apb")
    (out / "slotmap.txt").write_text("".join(f"{v}\n" for v in slot_map))
    with open(out / "readback.txt", "w") as f:
        for window, index, data in readback(load, mode, shared):
            f.write(f"{window:04x} {index:04x} {data:08x}\n")

    # expected TS: every whole frame, B's packets as nulls
    frames = summary["expected_frames"]
    slots = summary["slots_per_frame"]
    if len(frames) < 4 or frames != list(range(frames[0], frames[-1] + 1)):
        raise SystemExit(f"{name}: expected frames {frames}, four or more in a row wanted")
    rows = small["small_ts"]((out / "expected.ts").read_text().splitlines())
    (out / "check.ts").write_text("\n".join(rows[:slots * 188]) + "\n")
    (out / "known.ts").write_text("\n".join(rows) + "\n")

    # acquired set, the slot of layer A's packet 11, and the raw frames
    words = [small["layer_word"](layer) for layer in case["layers"]]
    words += [0x77] * (3 - len(words))
    first_slot = [s for s, v in enumerate(slot_map) if v == 0][11]
    raw = [raw_words(T.frame_bits(cfg, parity, True)) for parity in (0, 1)]
    (out / "acquire_small.txt").write_text(
        " ".join(f"{w:08x}" for w in words)
        + f" {frames[0]} {len(frames)} {first_slot} {delay}\n"
        + "".join(" ".join(f"{w:08x}" for w in r) + "\n" for r in raw))

    symbol_samples = P.symbol_samples(mode, gi) // shared["SMALL_DECIMATION"]
    meta = json.loads((out / "samples.txt.json").read_text())
    values = [first, symbol_samples, meta["samples"], mode, gi, slots, slots, len(rows) // 188]
    (out / "stim.txt").write_text(" ".join(str(v) for v in values) + "\n")
    print(f"{test}: {name}, symbols {first} to {first + symbols}, {meta['samples']} samples, "
          f"expected frames {frames}, layer A's packet 11 in slot {first_slot}, "
          f"words {' '.join(f'{w:04x}' for w in words)}, model receiver "
          f"{summary['model_receiver']}")

