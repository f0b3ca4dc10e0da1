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
PATH_TESTS = ["echo_mode3", "path_cross", "threshold", "echo_pruned", "sdr_11_500_static", "level_step",
              "leave_pruned", "dqpsk_to_coherent", "dqpsk_to_coherent_wide", "coherent_to_dqpsk"]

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
    ck.check(chest.KQ == {1: 7723, 2: 17270, 3: 17697}, f"KQ {chest.KQ}")


def shifted_filter(ck):
    # q = 0 is the prototype, every tap fits 14 bits, and every shift passes a
    # delay within 200 samples of its centre q / 32 of N / 3 (mode 1)
    worst = 0.0
    for q in range(chest.SHIFTS):
        for v in range(4):
            for p in range(3):
                taps = chest.SHIFTED[(v, p, q)]
                if q == 0:
                    ck.check(taps == [(f, 0) for f in chest.TAPS[(v, p)]], f"q = 0 taps v={v} p={p}")
                ck.check(all(-8192 <= a < 8192 and -8192 <= b < 8192 for a, b in taps),
                         f"tap outside 14 bits v={v} p={p} q={q}")
        for p in (1, 2):
            taps = chest.SHIFTED[(0, p, q)]
            for offset in range(-200, 201, 25):
                delay = q * 2048 / 96 + offset
                gain = sum(complex(a, b) * np.exp(2j * np.pi * (p - 3 * (k - 3)) * delay / 2048)
                           for k, (a, b) in enumerate(taps)) / SCALE
                worst = max(worst, abs(gain - 1))
    ck.check(20 * math.log10(worst) < -35, f"shifted filter error {20 * math.log10(worst):.1f} dB")
    ck.check(chest.SHIFTED[(0, 1, 8)][3] == (2915, -1683), f"q=8 p=1 tap 3 {chest.SHIFTED[(0, 1, 8)][3]}")


def profile(size, peaks):
    """IFFT result with the given (bin, amplitude) peaks."""
    re = np.zeros(size, np.int64)
    im = np.zeros(size, np.int64)
    for b, a in peaks:
        re[b] = a
    return re, im


def selection(ck):
    # rule cases worked by hand, mode 1 whole band (M = 512, r = 48 at GI 1/4)
    ck.check(chest.path_select(*profile(512, []), 2048, 0, 3285) is None, "Pmax = 0 makes a report")
    # a long echo is read with its first path near r, not as its shorter alias
    r = chest.path_select(*profile(512, [(30, 1000), (405, 900)]), 2048, 0, 3285)
    ck.check((r["f"], r["s"], r["first"], r["last"], r["q"]) == (30, 375, 40, 540, 14),
             f"0/500 echo near r: {r}")
    r = chest.path_select(*profile(512, [(48, 1000), (423, 900)]), 2048, 0, 3285)
    ck.check((r["f"], r["s"], r["first"], r["last"], r["q"]) == (48, 375, 64, 564, 15),
             f"0/500 echo with the first path at r: {r}")
    r = chest.path_select(*profile(512, [(40, 1000), (60, 1000), (300, 1000)]), 2048, 0, 3285)
    ck.check((r["f"], r["s"]) == (40, 260), f"three paths: {r}")
    # single bin: only the wrap gap, at the alias nearest r
    for b, f in ((100, 100), (300, 300), (400, -112), (48, 48)):
        r = chest.path_select(*profile(512, [(b, 1000)]), 2048, 0, 3285)
        ck.check((r["f"], r["s"]) == (f, 0), f"single bin {b}: {r}")
    # threshold: -13 dB keeps 0.0502 and drops 0.0500 of Pmax, h = 0 keeps every bin
    r = chest.path_select(*profile(512, [(48, 10000), (60, 2241), (70, 2236)]), 2048, 3, 3285)
    ck.check(r["bins"] == [48, 60], f"threshold bins {r['bins']}")
    r = chest.path_select(*profile(64, [(6, 1)]), 2048, 0, 0)
    ck.check(len(r["bins"]) == 64, "h = 0 leaves bins out")
    # report rounding, 4/3 and 32/3 samples per bin
    for f, first in ((1, 1), (2, 3), (-1, -1), (-2, -3), (-212, -283)):
        ck.check(chest.nearest(f * 2048, 3 * 512) == first, f"report of bin {f}")
    r = chest.path_select(*profile(64, [(5, 1000), (20, 1000)]), 2048, 0, 3285)
    ck.check((r["f"], r["s"], r["first"], r["last"], r["q"]) == (5, 15, 53, 213, 6),
             f"pruned job {r}")


def stimulus(rng, mode, layers, nsym, channel, exps=None, impulse=(), noise=0.0, level=1.0):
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
            v = y * SCALE * level * 2.0 ** -exps[n]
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
        ck.check(all(c.csi == chest.CSI_AVERAGE for c in cells), f"symbol {d}: CSI of a flat channel")
    ck.check(worst <= 2, f"noiseless flat channel: worst point error {worst} LSB")


def csi_scale(ck, rng):
    # a flat channel gives the average code in every mode and at every level, and a band
    # whose upper half is 6 dB down gives codes four apart
    layers = [(chest.MOD_16QAM, 7), (chest.MOD_QPSK, 6)]
    for mode in (1, 2, 3):
        for level_db in (-12, 0, 12):
            level = 10 ** (level_db / 20)
            symbols, sets, exps, _ = stimulus(rng, mode, layers, 8, lambda c: 0.8, level=level)
            _, out = run_model(mode, sets, symbols, exps)
            codes = sorted({c.csi for cells in out[6:] for c in cells})
            ck.check(codes == [chest.CSI_AVERAGE], f"mode {mode} level {level_db} dB: CSI {codes}")
    S = 108
    symbols, sets, exps, _ = stimulus(rng, 1, layers, 8, lambda c: 1.0 if c < 13 * S // 2 else 0.5)
    _, out = run_model(1, sets, symbols, exps)
    strong, weak = set(), set()
    for cells in out[6:]:
        for cell in cells:
            position = chest.SEG_ORDER.index(cell.segment)
            if position <= 5:
                strong.add(cell.csi)
            elif position >= 7:
                weak.add(cell.csi)
    # four codes for the 6 dB between the halves, the strong one 1.4 codes above the mean
    ck.check(len(strong) == 1 and len(weak) == 1 and min(strong) - min(weak) == 4
             and min(strong) in (chest.CSI_AVERAGE, chest.CSI_AVERAGE + 1),
             f"6 dB band step: strong codes {sorted(strong)}, weak codes {sorted(weak)}")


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
        ck.check(all(c.csi == chest.DQPSK_CSI for c in diff), "CSI of a differential cell")
        rms = math.sqrt(np.mean([c.i ** 2 + c.q ** 2 for c in diff]))
        ck.check(52 <= rms <= 105, f"differential RMS amplitude {rms:.1f}")
        ck.check(any(c.csi == 0 for c in coh), "no CSI 0 in the channel's nulls")
        ck.check(all(c.csi <= 15 for c in coh), "CSI above 15")


def point_errors(cells, symbols, truth, d, edge=0):
    """I or Q distances of symbol d's cells from the sent grid points, without
    the `edge` outermost carriers of the band."""
    by_index = {}
    for c in symbols[d]:
        if c["kind"] == chest.KIND_DATA:
            by_index.setdefault(c["segment"], []).append(c["c"])
    top = symbols[d][-1]["c"]
    errors = []
    for cell in cells:
        c = by_index[cell.segment][cell.carrier % 96]
        if edge <= c <= top - edge:
            gi, gq = truth[d][c]
            errors.append(max(abs(cell.i - gi), abs(cell.q - gq)))
    return np.array(errors)


def long_echo(ck, rng):
    # 1:0.5 echo at 64 and 564 samples, the first path at r (GI 1/4): the
    # unshifted filter aliases the echo, the first report moves the pass band
    # onto both paths
    def channel(c):
        return np.exp(-2j * np.pi * c * 64 / 2048) + 0.5 * np.exp(0.5j - 2j * np.pi * c * 564 / 2048)

    layers = [(chest.MOD_QPSK, 13)]
    symbols, sets, exps, truth = stimulus(rng, 1, layers, 14, channel, noise=1e-3)
    for lag in (1, 2):
        model = chest.Chest(1, sets, gi=0, report_lag=lag)
        out = [model.symbol(carriers, e) for carriers, e in zip(symbols, exps)]
        arrivals = [job["arrival"] for job in model.jobs]
        ck.check(arrivals == list(range(6, 14, lag)), f"lag {lag}: jobs at arrivals {arrivals}")
        ck.check([r["arrival"] for r in model.reports] == list(range(6 + lag, 14, lag)),
                 f"lag {lag}: reports at arrivals {[r['arrival'] for r in model.reports]}")
        for report in model.reports:
            ck.check((report["first"], report["last"], report["q"]) == (64, 564, 15),
                     f"lag {lag}: report {report}")
        # the band edges extrapolate and are left out
        first_shifted = 6 + lag
        before = [np.median(point_errors(out[m], symbols, truth, m - 3, 12))
                  for m in range(6, first_shifted)]
        after = [np.percentile(point_errors(out[m], symbols, truth, m - 3, 12), 99)
                 for m in range(first_shifted, 14)]
        ck.check(min(before) > 15 and max(after) <= 16,
                 f"lag {lag}: median point error {before} with q = 0, 99th percentile {after} after "
                 "the report")


def compact_off_centre(ck, rng):
    # one path, on a whole bin or between two, far from r
    for gi, delay in ((3, 47), (3, 48), (0, 7), (0, 8), (0, 130)):
        def channel(c):
            return np.exp(-2j * np.pi * c * delay / 2048)
        symbols, sets, exps, _ = stimulus(rng, 1, [(chest.MOD_QPSK, 13)], 8, channel, noise=1e-3)
        model = chest.Chest(1, sets, gi=gi)
        for carriers, e in zip(symbols, exps):
            model.symbol(carriers, e)
        report = model.jobs[0]["report"]
        # a path between bins leaves up to four bins above the threshold
        ck.check(abs(report["first"] - delay) <= 3 and 0 <= report["last"] - report["first"] <= 5,
                 f"single path at {delay} samples, GI code {gi}: report {report}")


def compare_jobs(ck, name, folder, model):
    lines = (folder / "jobs.txt").read_text().split("\n")
    count = int(lines[0])
    row = 1
    theirs = []
    for _ in range(count):
        head = [int(v) for v in lines[row].split()]
        size = head[1]
        points = np.array([[int(v) for v in lines[row + 1 + k].split()] for k in range(size)])
        theirs.append((head, points))
        row += 1 + size
    ck.check(len(theirs) == len(model.jobs), f"{name}: {len(theirs)} jobs in gen.py, {len(model.jobs)} "
             "in the model")
    differ = []
    for (head, points), job in zip(theirs, model.jobs):
        report = job["report"]
        narrow = int(not model.small and job["size"] == model.size // 32)
        mine = [job["arrival"], job["size"], narrow, int(report is not None)]
        mine += [report["first"], report["last"], report["q"]] if report else [0, 0, 0]
        mine.append(job["exp"])
        same_x = np.array_equal(points[:, 0], job["re"]) and np.array_equal(points[:, 1], job["im"])
        same_z = np.array_equal(points[:, 2], job["z_re"]) and np.array_equal(points[:, 3], job["z_im"])
        if mine != head or not same_x or not same_z:
            differ.append((head, mine + [f"input {'same' if same_x else 'differs'}",
                                         f"result {'same' if same_z else 'differs'}"]))
    for head, mine in differ[:5]:
        print(f"  {name} job: gen {head}, model {mine}")
    ck.check(not differ, f"{name}: {len(differ)} jobs differ between gen.py and the model")
    print(f"{name}: {len(model.jobs)} jobs compared, reports {sorted({(r['first'], r['last'], r['q']) for r in model.reports})}")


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
    params_next = [int(v) for v in (folder / "params_next.txt").read_text().split()]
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
    # the fixed-filter tests are compared without path selection
    path = name in PATH_TESTS
    group = (params[8], params[5:8])
    group_next = (params_next[8], params_next[5:8])
    model = chest.Chest(mode, {0: params[:3], 1: params_next[:3]}, gi=params[4] if path else 0,
                        path_selection=path, groups={0: group, 1: group_next})
    thresholds = [int(v) for v in (folder / "threshold.txt").read_text().split()] if path else []
    got = []
    for n, (carriers, e) in enumerate(zip(symbols, exps)):
        if path:
            model.threshold = thresholds[n]
        got += model.symbol(carriers, e)
    if path:
        compare_jobs(ck, name, folder, model)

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
    print(f"{name}: {len(got)} cells compared, {len(mismatches)} differ")


def main():
    ck = Checker("test_bittrue_chest")
    rng = np.random.default_rng(7)
    tables(ck)
    shifted_filter(ck)
    selection(ck)
    noiseless(ck, rng)
    csi_scale(ck, rng)
    fades_and_dqpsk(ck, rng)
    long_echo(ck, rng)
    compact_off_centre(ck, rng)
    for name in CROSS_TESTS + PATH_TESTS:
        cross_check(ck, name)
    ck.finish()


if __name__ == "__main__":
    main()
