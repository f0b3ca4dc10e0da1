#!/usr/bin/env python3
import math
import subprocess
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from common import Checker  # noqa: E402
from zkmodel.bittrue import chest  # noqa: E402

ROOT = Path(__file__).resolve().parents[3]
BENCH_GEN = ROOT / "dv" / "tb" / "zk_chest" / "gen.py"
CROSS_TESTS = ["impulse", "dqpsk", "exponent", "pruned_dqpsk"]

SINC_ROWS = {1: [-85, 268, -710, 3366, 1628, -510, 190, -51],
             2: [-51, 190, -510, 1628, 3366, -710, 268, -85]}
SCALE = 4096.0


def tables(ck):
    for p, row in SINC_ROWS.items():
        ck.check(chest.TAPS[(0, p)] == row, f"sinc taps p={p}: {chest.TAPS[(0, p)]}")
    for v in range(4):
        for p in range(3):
            ck.check(sum(chest.TAPS[(v, p)]) == 4096, f"taps v={v} p={p} do not sum to 4096")
    ck.check(chest.TAPS[(1, 1)][3:5] == [2731, 1365], "linear taps p=1")
    ck.check(chest.TAPS[(2, 2)][2:4] == [-2731, 6827], "extrapolation taps p=2")
    ck.check(chest.RECIP[0] == 65281 and chest.RECIP[127] == 32832, "reciprocal ROM ends")
    ck.check(chest.KQ == {1: 15447, 2: 17270, 3: 17697}, f"KQ {chest.KQ}")
    ck.check(chest.MER_C == {1: 6400, 2: 6482, 3: 6500}, f"MER C {chest.MER_C}")
    ck.check(chest.mer_register(0, 1) == 65535, "MER of a zero error sum")
    for mod in (1, 2, 3):
        for mer_db in (12.0, 20.5, 31.0):
            pref = chest.GRID[mod][2]
            total = int(round(4096 * pref / 10 ** (mer_db / 10)))
            got = chest.mer_register(total, mod) / 256
            exact = 10 * math.log10(4096 * pref / total)
            ck.check(abs(got - exact) < 0.03, f"MER register {got:.3f} dB, exact {exact:.3f} dB")


def stimulus(rng, mode, layers, nsym, channel, exps=None, impulse=(), noise=0.0):
    """Carriers per symbol for a frequency-domain channel, a list of dicts per symbol."""
    S, nc, mu = chest.geometry(mode)
    K = 13 * S + 1
    seg_layer, seg_mod = {}, {}
    s = 0
    for index, (mod, count) in enumerate(layers):
        for _ in range(count):
            seg_layer[s], seg_mod[s] = index, mod
            s += 1
    mods = [m for m, _ in layers] + [chest.MOD_NONE] * (3 - len(layers))
    exps = exps if exps is not None else [0] * nsym
    symbols, truth = [], []
    for n in range(nsym):
        carriers, points = [], {}
        for c in range(K):
            seg = chest.SEG_ORDER[min(c // S, 12)]
            mod = seg_mod[seg]
            coherent = mod != chest.MOD_DQPSK
            kind = chest.KIND_DATA
            if c == K - 1:
                kind = chest.KIND_CP
            elif coherent and c % 12 == 3 * (n % 4):
                kind = chest.KIND_SP
            elif coherent and (c % S) in (10, 49, 53):
                kind = 4
            elif not coherent and (c % S) % 9 == 0:
                kind = chest.KIND_CP if (c % S) == 0 else 3
            h = channel(c)
            if kind in (chest.KIND_SP, chest.KIND_CP):
                x = 4 / 3
            elif kind == chest.KIND_DATA and coherent:
                g, lmax, _, norm = chest.GRID[mod]
                li = 2 * int(rng.integers(0, lmax + 1)) - lmax
                lq = 2 * int(rng.integers(0, lmax + 1)) - lmax
                points[c] = (li * g, lq * g)
                x = complex(li, lq) / norm
            elif kind == chest.KIND_DATA:
                x = np.exp(1j * np.pi / 4 * int(rng.integers(8)))
            else:
                x = 4 / 3 * (1 if rng.integers(2) else -1)
            y = h * x + noise * complex(rng.standard_normal(), rng.standard_normal())
            if n in impulse:
                y += 4.0 * complex(rng.standard_normal(), rng.standard_normal())
            v = y * SCALE * 2.0 ** -exps[n]
            carriers.append(dict(c=c, re=int(np.clip(round(v.real), -32768, 32767)),
                                 im=int(np.clip(round(v.imag), -32768, 32767)), kind=kind,
                                 segment=seg, layer=seg_layer[seg], symbol=n % 204,
                                 frame_start=int(n == 0), epoch=0, impulse=int(n in impulse), valid=1))
        symbols.append(carriers)
        truth.append(points)
    return symbols, {0: mods, 1: mods}, exps, truth


def run_model(mode, sets, symbols, exps):
    model = chest.Chest(mode, sets)
    out = []
    for carriers, e in zip(symbols, exps):
        out.append(model.symbol(carriers, e))
    return model, out


def noiseless(ck, rng):
    # flat channel, three layers, changing exponents, one impulse symbol
    layers = [(chest.MOD_64QAM, 5), (chest.MOD_16QAM, 4), (chest.MOD_QPSK, 4)]
    gain = 0.8 * np.exp(0.7j)
    exps = [0, 1, 0, -1, 0, 0, 1, 0, 0, 3, 0, 0, 0, 0]
    symbols, sets, exps, truth = stimulus(rng, 1, layers, 14, lambda c: gain, exps=exps, impulse=(9,))
    model, out = run_model(1, sets, symbols, exps)
    ck.check(all(not o for o in out[:3]), "cells before the fourth symbol")
    worst = 0
    for m, cells in enumerate(out[3:], start=3):
        d = m - 3
        ck.check(len(cells) == 13 * 96, f"symbol {d}: {len(cells)} cells")
        ck.check([c.symbol_start for c in cells].count(1) == 1 and cells[0].symbol_start == 1,
                 f"symbol {d}: symbol_start placement")
        segs = []
        for cell in cells:
            if not segs or segs[-1] != cell.segment:
                segs.append(cell.segment)
        ck.check(segs == chest.SEG_ORDER, f"symbol {d}: segment order {segs}")
        ck.check(all(c.carrier // 96 == c.segment for c in cells), f"symbol {d}: cell index")
        ck.check(all(c.valid == int(d >= 3) for c in cells), f"symbol {d}: valid")
        if d < 3:
            ck.check(all(c.csi == 0 for c in cells), f"symbol {d}: CSI of an invalid symbol")
            continue
        if d == 9:
            ck.check(all(c.csi == 0 for c in cells), "CSI of the impulse symbol")
            continue
        by_index = {}
        for c in symbols[d]:
            if c["kind"] == chest.KIND_DATA:
                seg = c["segment"]
                by_index.setdefault(seg, []).append(c["c"])
        for cell in cells:
            car = by_index[cell.segment][cell.carrier % 96]
            gi, gq = truth[d][car]
            worst = max(worst, abs(cell.i - gi), abs(cell.q - gq))
        ck.check(all(c.csi >= 4 for c in cells), f"symbol {d}: CSI of a flat channel")
    ck.check(worst <= 2, f"noiseless flat channel: worst point error {worst} LSB")
    ck.check(model.mer == [0, 0, 0], f"MER before 4,096 cells of a layer: {model.mer}")


def fades_and_dqpsk(ck, rng):
    # two-path channel with a deep null, differential segments beside coherent ones
    layers = [(chest.MOD_DQPSK, 2), (chest.MOD_QPSK, 11)]

    def channel(c):
        return (1 + 0.999 * np.exp(-2j * np.pi * c * 30 / 2048)) / math.sqrt(2)

    symbols, sets, exps, _ = stimulus(rng, 1, layers, 12, channel, noise=1e-3)
    _, out = run_model(1, sets, symbols, exps)
    for cells in out[6:]:
        diff = [c for c in cells if c.segment in (0, 1)]
        coh = [c for c in cells if c.segment not in (0, 1)]
        ck.check(all(c.csi == 8 for c in diff), "CSI of a differential cell")
        rms = math.sqrt(np.mean([c.i ** 2 + c.q ** 2 for c in diff]))
        ck.check(52 <= rms <= 105, f"differential RMS amplitude {rms:.1f}")
        ck.check(any(c.csi == 0 for c in coh), "no CSI 0 in the channel's nulls")
        ck.check(all(c.csi <= 15 for c in coh), "CSI above 15")


def cross_check(ck, name):
    folder = ck.out / "bench" / name
    run = subprocess.run([sys.executable, str(BENCH_GEN), "--test", name, "--out", str(folder)],
                         capture_output=True, text=True, timeout=120)
    if not ck.check(run.returncode == 0, f"{name}: zk_chest gen.py failed: {run.stderr[-500:]}"):
        return
    plan = (folder / "plan.txt").read_text().split()
    if not ck.check(plan[0] == "0", f"{name}: test with a reset is not cross-checked"):
        return
    params = [int(v) for v in (folder / "params.txt").read_text().split()]
    mode = params[3] + 1
    lines = (folder / "input.txt").read_text().split("\n")
    count = int(lines[0])
    symbols, exps, current = [], [], []
    for line in lines[1:count + 1]:
        f = [int(v) for v in line.split()]
        car = dict(re=f[0], im=f[1], c=f[2], symbol_start=f[3], frame_start=f[4], symbol=f[5],
                   segment=f[6], kind=f[7], layer=f[8], epoch=f[9], impulse=f[10], valid=f[11])
        if car["symbol_start"] and current:
            symbols.append(current)
            current = []
        if not current:
            exps.append(f[12])
        current.append(car)
    symbols.append(current)
    model = chest.Chest(mode, {0: params[:3], 1: params[:3]})
    got = []
    for carriers, e in zip(symbols, exps):
        got += model.symbol(carriers, e)

    rows = (folder / "expected.txt").read_text().split("\n")
    head = [int(v) for v in rows[0].split()]
    expected = [r.split() for r in rows[1:1 + head[0] + head[1]]]
    ck.check(len(got) == len(expected), f"{name}: {len(got)} cells from the model, {len(expected)} expected")
    mismatches = []
    for n, (cell, row) in enumerate(zip(got, expected)):
        tag = [int(row[k]) for k in (0, 1, 2, 3, 4, 5, 6)]
        mine = [cell.symbol_start, cell.symbol, cell.carrier, cell.segment, cell.layer, cell.impulse,
                cell.valid]
        values = [int(row[k]) for k in (16, 17, 18)]
        ours = [cell.i, cell.q, cell.csi]
        # the chapter leaves I and Q of an invalid symbol open
        if not cell.valid:
            ours[:2] = [None, None]
        same = tag == mine and all(o is None or o == v for o, v in zip(ours, values))
        if not same:
            mismatches.append((n, tag, mine, values, ours))
    for n, tag, mine, values, ours in mismatches[:10]:
        print(f"  {name} cell {n}: gen tag {tag} cell {values}, model tag {mine} cell {ours}")
    ck.check(not mismatches, f"{name}: {len(mismatches)} cells differ between gen.py and the model")
    mer = [int(v) for v in (folder / "mer.txt").read_text().split()]
    ck.check(mer == model.mer, f"{name}: MER registers gen.py {mer}, model {model.mer}")
    print(f"{name}: {len(got)} cells compared, {len(mismatches)} differ, MER {model.mer}")


def main():
    ck = Checker("test_bittrue_chest")
    rng = np.random.default_rng(7)
    tables(ck)
    noiseless(ck, rng)
    fades_and_dqpsk(ck, rng)
    for name in CROSS_TESTS:
        cross_check(ck, name)
    ck.finish()


if __name__ == "__main__":
    main()
