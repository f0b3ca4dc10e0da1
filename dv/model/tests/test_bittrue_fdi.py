#!/usr/bin/env python3
import math
import re
import subprocess
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from common import Checker  # noqa: E402
from zkmodel import interleave  # noqa: E402
from zkmodel import params as P  # noqa: E402
from zkmodel import tables  # noqa: E402
from zkmodel.bittrue import fdi  # noqa: E402

ROOT = Path(__file__).resolve().parents[3]
BENCH_GEN = ROOT / "dv" / "tb" / "zk_fdi" / "gen.py"
CROSS_TESTS = [("switch", 13), ("missing", 13), ("layers3", 13), ("random", 13), ("small_random", 1)]
MOD_NAME = {0: "dqpsk", 1: "qpsk", 2: "16qam", 3: "64qam"}

# (partial, [(modulation, segments)])
SHAPES = [
    (1, [(1, 1), (0, 5), (3, 7)]),
    (0, [(3, 3), (0, 4), (1, 6)]),
    (0, [(0, 4), (0, 9)]),
    (0, [(2, 13)]),
    (1, [(0, 1), (0, 12)]),
    (0, [(1, 2), (0, 3), (2, 8)]),
    (1, [(3, 1), (1, 4)]),
]


def pset_of(partial, shape):
    layers = [fdi.LayerParam(m, 0, 1, n) for m, n in shape]
    layers += [fdi.LayerParam(7, 7, 0, 15)] * (3 - len(layers))
    return fdi.ParamSet(partial, layers)


def loaded_table():
    table = [None] * (3 * fdi.TABLE_MODE_STRIDE)
    for index, data in tables.table_contents()["TABLE_CARRIER_RAND"]:
        table[index] = data
    return table


def interleave_rule(cells, pset, mode, rand):
    """The chapter's three transmit steps, cells indexed s * nc + position."""
    nc = fdi.NC[mode]
    owner = fdi.segment_layers(pset)
    seg = {s: list(cells[s * nc:(s + 1) * nc]) for s in range(13)}
    done = set()
    for s, group in fdi.groups(pset).items():
        if id(group) in done or len(group) < 2:
            continue
        done.add(id(group))
        n = len(group)
        flat = [seg[g][i] for g in group for i in range(nc)]
        after = [flat[(q % n) * nc + q // n] for q in range(n * nc)]
        for k, g in enumerate(group):
            seg[g] = after[k * nc:(k + 1) * nc]
    out = []
    for s in range(13):
        rotated = [seg[s][(i + s) % nc] for i in range(nc)]
        placed = [None] * nc
        for i in range(nc):
            placed[rand[i]] = rotated[i]
        out += placed
    return out, owner


def symbol_rule(ck, table):
    agree = inverse = 0
    for mode in range(3):
        nc = fdi.NC[mode]
        rand = table[mode * 512:mode * 512 + nc]
        ck.check(sorted(rand) == list(range(nc)), f"mode code {mode}: R is not a permutation")
        for partial, shape in SHAPES:
            pset = pset_of(partial, shape)
            cells = list(range(13 * nc))
            sent, owner = interleave_rule(cells, pset, mode, rand)
            half = fdi.Half(mode, pset, 5, 0, 0, cells={c: v for c, v in enumerate(sent)},
                            received=set(range(13)))
            out = fdi.deinterleave(half, rand)
            used = [s for s in range(13) if owner[s] is not None]
            mixed = fdi.coherent_group_mixed(shape, partial)
            want = []
            for s in used:
                mod = pset.layers[owner[s]].modulation
                factor = fdi.SCALE.get(mod) if mixed and not (partial and s == 0) else None
                want += [s * nc + j if factor is None else fdi.rescale_cell(s * nc + j, factor)
                         for j in range(nc)]
            inverse += [d for d, _ in out] != want
            # the reference model's interleaver gives the same received symbol, for full sets
            if sum(n for _, n in shape) != 13:
                continue
            cfg = P.Config(mode=mode + 1, gi=1, partial=bool(partial),
                           layers=[P.Layer(modulation=MOD_NAME[m], rate="1/2", interleave=1, segments=n)
                                   for m, n in shape])
            agree += list(interleave.frequency_interleave(np.array(cells), cfg)) != sent
            ck.check([t["carrier"] for _, t in out] == [s * nc + j for s in used for j in range(nc)],
                     "carrier tag differs from the cell index")
    ck.check(inverse == 0, f"deinterleaving does not invert the chapter's rule in {inverse} shapes")
    ck.check(agree == 0, f"the chapter's rule and the reference model differ in {agree} shapes")

    # the chapter's own example of groups
    member = fdi.groups(pset_of(1, [(1, 1), (0, 5), (3, 7)]))
    ck.check(member[0] == [0] and member[3] == [1, 2, 3, 4, 5] and member[9] == list(range(6, 13)),
             "groups of the example with partial reception")
    member = fdi.groups(pset_of(0, [(1, 2), (0, 3), (2, 8)]))
    ck.check(member[0] == [0, 1] + list(range(5, 13)), "coherent group split by a differential layer")


def stream(ck, table):
    model = fdi.Fdi()
    model.table = list(table)
    pset = pset_of(0, [(1, 13)])
    model.published = [pset, pset_of(1, [(1, 1), (0, 12)])]
    model.mode = 0
    nc = 96
    ck.check(model.cell(1, 0, 0, 3, 5, 0, 0, 1) == [], "stray cell before a symbol start")
    ck.check(model.filling is None, "a stray cell opened a half")

    # a symbol without segments 4 and 12 closes at the next symbol start
    out = []
    for c in range(13 * nc):
        if c // nc not in (4, 12):
            out += model.cell(c + 7, int(c == 0), 1, 0, c, 0, 0, 1)
    ck.check(out == [], "a symbol without its segment 12 closed early")
    out = model.cell(0, 1, 0, 1, 0, 0, 1, 1)
    ck.check(len(out) == 11 * nc, f"{len(out)} cells from a symbol of 11 segments")
    missing = [t for d, t in out if not t["valid"]]
    ck.check(len(missing) > 0 and all(d == 0 for d, t in out if not t["valid"]),
             "cells of a missing source segment are not invalid with data 0")
    ck.check(all(t["segment"] not in (4, 12) for _, t in out), "a segment output though not received")
    ck.check(out[0][1]["frame_start"] == 1 and out[0][1]["symbol_start"] == 1, "first cell tags")
    ck.check(all(t["impulse"] == 0 and t["epoch"] == 0 for _, t in out), "impulse or epoch")

    # a frame start with an unchanged epoch and mode keeps the loaded set
    model.published[0] = pset_of(1, [(0, 1), (3, 12)])
    model.cell(0, 0, 0, 1, 13 * nc - 1, 0, 0, 1)
    for c in range(13 * nc):
        out = model.cell(c, int(c == 0), int(c == 0), 0, c, 0, int(c == 50), int(c != 70))
    ck.check(len(out) == 13 * nc and all(t["layer"] == 0 for _, t in out), "the loaded set was replaced")
    ck.check(all(t["impulse"] == 1 and t["valid"] == 0 for _, t in out), "impulse OR and valid AND")

    # a new epoch loads the published set of its low bit
    for c in range(13 * nc):
        out = model.cell(c, int(c == 0), int(c == 0), 0, c, 1, 0, 1)
    ck.check([t["layer"] for _, t in out[::nc]] == [0] + [1] * 12, "set of epoch 1 not loaded")

    # table requests
    ck.check(model.table_request(1, 5, 3) == (1, None), "write to the mode in use accepted")
    ck.check(model.table_request(0, 5, 0) == (0, table[5]), "read of the mode in use")
    ck.check(model.table_request(1, 1024 + 7, 0xFFF0) == (0, None), "write to a mode not in use refused")
    ck.check(model.table_request(0, 1024 + 7, 0) == (0, 0x1F0), "write data above bit 8 kept")
    for index in (96, 512 + 192, 1536, 2048 + 3):
        ck.check(model.table_request(0, index, 0)[0] == 1, f"index {index:#x} accepted")
    model.dp_reset()
    ck.check(model.table_request(1, 5, table[5]) == (0, None), "mode still in use after a datapath reset")


def layer_starts(ck, table):
    """Frame start on the first output cell of every layer, symbol start on the first only."""
    rand = table[:96]
    pset = pset_of(1, [(1, 1), (0, 5), (3, 7)])
    cells = {c: c for c in range(13 * 96)}
    for received, want in ((set(range(13)), [0, 1, 6]),
                           (set(range(13)) - {0, 1}, [2, 6]),
                           (set(range(13)) - {6, 7}, [0, 1, 8])):
        out = fdi.deinterleave(fdi.Half(0, pset, 0, 1, 0, cells=dict(cells), received=received), rand)
        starts = [(t["segment"], t["carrier"] % 96, t["layer"]) for _, t in out if t["frame_start"]]
        ck.check(starts == [(s, 0, fdi.segment_layers(pset)[s]) for s in want],
                 f"frame starts {starts} with segments {sorted(set(range(13)) - received)} missing")
        ck.check([n for n, (_, t) in enumerate(out) if t["symbol_start"]] == [0], "symbol start not only on cell 0")
        out = fdi.deinterleave(fdi.Half(0, pset, 1, 0, 0, cells=dict(cells), received=received), rand)
        ck.check(not any(t["frame_start"] for _, t in out), "frame start in a symbol without one")


def cross_check(ck, name, segments):
    folder = ck.out / "bench" / name
    run = subprocess.run([sys.executable, str(BENCH_GEN), "--test", name, "--out", str(folder)],
                         capture_output=True, text=True, timeout=120)
    if not ck.check(run.returncode == 0, f"{name}: zk_fdi gen.py failed: {run.stdout[-800:]} {run.stderr[-500:]}"):
        return
    in_lines = (folder / "in.txt").read_text().splitlines()
    exp_lines = (folder / "exp.txt").read_text().splitlines()
    problems = fdi.compare_bench(in_lines, exp_lines, segments)
    ck.check(not problems, f"{name}: {len(problems)} differences, first {problems[:3]}")
    phases, _ = fdi.replay_bench(in_lines, segments)
    open_data = sum(1 for ph in phases for d, _ in ph if d is None)
    ck.check(open_data == 0, f"{name}: {open_data} cells left undecided by the model")
    # the comparison must notice a single changed cell
    at = next(k for k, line in enumerate(exp_lines) if line.startswith("O ") and line.split()[-1] == "1")
    fields = exp_lines[at].split()
    fields[1] = f"{int(fields[1], 16) ^ 1:x}"
    changed = exp_lines[:at] + [" ".join(fields)] + exp_lines[at + 1:]
    ck.check(len(fdi.compare_bench(in_lines, changed, segments)) == 1, f"{name}: a changed cell went unnoticed")
    print(f"{name}: {sum(len(p) for p in phases)} cells compared, {len(problems)} differ")


def scale_and_mer(ck):
    # the scale factors are KQ ratios of doc/chest.rst, the MER constants those of the mean grid power
    ck.check(fdi.SCALE == {1: round(1024 * 7723 / 17697), 2: round(1024 * 17270 / 17697)},
             f"scale factors {fdi.SCALE}")
    ck.check(fdi.MER_C == {1: 7936, 2: 8530, 3: 8548}, f"MER C {fdi.MER_C}")
    ck.check(fdi.rescale_value(73, 447) == 32 and fdi.rescale_value(-73, 447) == -32,
             "a QPSK point on the 64QAM scale")
    ck.check(fdi.fine_value(73, 447) == 510 and fdi.fine_value(-73, 447) == -510,
             "a QPSK point on the 64QAM scale, in sixteenths")
    ck.check(fdi.mer_register(0, 1) == 65535, "MER of a zero error sum")
    for mod in (1, 2, 3):
        for mer_db in (12.0, 20.5, 31.0):
            # the error sum is in 1/256 of the grid unit squared
            pref = fdi.GRID[mod][2] * 256
            total = int(round(4096 * pref / 10 ** (mer_db / 10)))
            got = fdi.mer_register(total, mod) / 256
            exact = 10 * math.log10(4096 * pref / total)
            ck.check(abs(got - exact) < 0.03, f"MER register {got:.3f} dB, exact {exact:.3f} dB")
    # the RTL's log2 mantissa table against the chapter's formula
    text = (ROOT / "rtl" / "fdi" / "zk_fdi_pkg.sv").read_text()
    body = text[text.index("MER_LOG_MANTISSA[64]"):]
    body = body[:body.index("};")]
    values = [int(v) for v in re.findall(r"8'd(\d+)", body)]
    ck.check(values == fdi.LOG_MANT, f"MER_LOG_MANTISSA in zk_fdi_pkg.sv differs: {values}")


def main():
    ck = Checker("test_bittrue_fdi")
    table = loaded_table()
    scale_and_mer(ck)
    symbol_rule(ck, table)
    stream(ck, table)
    layer_starts(ck, table)
    for name, segments in CROSS_TESTS:
        cross_check(ck, name, segments)
    ck.finish()


if __name__ == "__main__":
    main()
