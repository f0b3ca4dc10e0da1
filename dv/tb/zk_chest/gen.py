#!/usr/bin/env python3
"""Carrier stimulus and expected cells for the zk_chest bench.

Symbols are built in the frequency domain (mode 1) with the ISDB-T scattered
pilot pattern and passed through a two-path channel. The expected file holds,
for every output cell, its tag, the transmitted point on the cell grid, the
true channel and the double-precision result of the same estimator, both in
the units of the unit's channel estimate."""

import argparse
import math
import pathlib

import numpy as np

S = 108
NC = 96
SEGMENTS = 13
K = 13 * S + 1
N_FFT = 2048
LAG_SYMBOLS = 3
ORDER = [11, 9, 7, 5, 3, 1, 0, 2, 4, 6, 8, 10, 12]
BETA = 4096.0
KIND_DATA, KIND_SP, KIND_CP, KIND_TMCC, KIND_AC = 0, 1, 2, 3, 4
MOD_CODE = {"dqpsk": 0, "qpsk": 1, "16qam": 2, "64qam": 3}
GRID = {"qpsk": (64, 1), "16qam": (32, 3), "64qam": (16, 7)}
NORM = {"qpsk": math.sqrt(2), "16qam": math.sqrt(10), "64qam": math.sqrt(42)}
COHERENT_OTHER = [10, 49, 53]
DIFF_OTHER = [0, 7, 17, 29, 38, 47, 58, 66, 79, 88, 97, 105]

TESTS = {
    "static_high": dict(seed=1, nsym=14, cn_db=45.0, paths=[(0, 1.0), (12, 0.5)], doppler=0.0,
                        layers=[("64qam", 5), ("16qam", 4), ("qpsk", 4)], exps="flat",
                        impulse=[], tol=6),
    "exponent": dict(seed=2, nsym=14, cn_db=45.0, paths=[(0, 1.0), (20, 0.4)], doppler=0.0,
                     layers=[("64qam", 13)], exps="vary", impulse=[], tol=6),
    "fade": dict(seed=3, nsym=12, cn_db=45.0, paths=[(0, 1.0), (30, 0.98)], doppler=0.0,
                 layers=[("16qam", 7), ("qpsk", 6)], exps="flat", impulse=[], tol=12),
    "impulse": dict(seed=4, nsym=16, cn_db=45.0, paths=[(0, 1.0), (12, 0.5)], doppler=0.0,
                    layers=[("64qam", 13)], exps="flat", impulse=[9], tol=6),
    "doppler_sdr": dict(seed=5, nsym=24, cn_db=20.0, paths=[(0, 1.0), (40, 0.7)], doppler=39.5,
                        layers=[("64qam", 13)], exps="flat", impulse=[], tol=None),
    "static_sdr": dict(seed=6, nsym=20, cn_db=20.0, paths=[(0, 1.0), (50, 1.0)], doppler=0.0,
                       layers=[("qpsk", 13)], exps="flat", impulse=[], tol=None),
    "dqpsk": dict(seed=7, nsym=14, cn_db=45.0, paths=[(0, 1.0), (12, 0.5)], doppler=0.0,
                  layers=[("dqpsk", 2), ("64qam", 11)], exps="flat", impulse=[], tol=6),
}


def sinc_taps(phase):
    x = phase / 3 - (np.arange(8) - 3)
    g = np.sinc(x) * (0.5 + 0.5 * np.cos(np.pi * x / 5))
    return g / g.sum()


def float_taps(variant, phase):
    t = np.zeros(8)
    if phase == 0:
        t[3] = 1.0
        return t
    if variant == 0:
        return sinc_taps(phase)
    lin = phase / 3
    if variant == 1:
        t[3], t[4] = 1 - lin, lin
    elif variant == 2:
        t[2], t[3] = -lin, 1 + lin
    else:
        t[3] = 1.0
    return t


def variant_of(present):
    if all(present):
        return 0
    if present[3] and present[4]:
        return 1
    if present[2]:
        return 2
    return 3


def layout(layers):
    seg_layer, seg_mod = {}, {}
    s = 0
    for index, (mod, count) in enumerate(layers):
        for _ in range(count):
            seg_layer[s] = index
            seg_mod[s] = mod
            s += 1
    return seg_layer, seg_mod


def kinds_for(symbol, seg_mod):
    kinds = np.zeros(K, int)
    segment = np.zeros(K, int)
    for pos, seg in enumerate(ORDER):
        base = pos * S
        segment[base:base + S] = seg
        if seg_mod[seg] == "dqpsk":
            for k in DIFF_OTHER:
                kinds[base + k] = KIND_CP if k == 0 else KIND_TMCC
        else:
            for k in range(S):
                if k % 12 == 3 * (symbol % 4):
                    kinds[base + k] = KIND_SP
            for k in COHERENT_OTHER:
                kinds[base + k] = KIND_AC
    kinds[K - 1] = KIND_CP
    segment[K - 1] = 12
    return kinds, segment


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    cfg = TESTS[args.test]
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(cfg["seed"])
    nsym = cfg["nsym"]
    seg_layer, seg_mod = layout(cfg["layers"])
    carrier = np.arange(K)
    coherent_car = np.array([seg_mod[ORDER[min(c // S, 12)]] != "dqpsk" for c in carrier])

    # channel per symbol, symbol period of mode 1 at GI 1/4
    t_sym = 1.25 * N_FFT / (512e6 / 63)
    h = np.zeros((nsym, K), complex)
    phases = rng.uniform(0, 2 * np.pi, len(cfg["paths"]))
    for n in range(nsym):
        for p, (delay, amp) in enumerate(cfg["paths"]):
            rot = phases[p] + (2 * np.pi * cfg["doppler"] * t_sym * n * (p > 0))
            h[n] += amp * np.exp(1j * rot) * np.exp(-2j * np.pi * carrier * delay / N_FFT)
    h /= math.sqrt(sum(a * a for _, a in cfg["paths"]))

    exps = np.zeros(nsym, int)
    if cfg["exps"] == "vary":
        exps = np.array([0, 0, 1, 0, -1, 0, 1, 1, 0, -1, 0, 0, 1, 0][:nsym])
    for n in cfg["impulse"]:
        exps[n] = 3
    sigma = math.sqrt(10 ** (-cfg["cn_db"] / 10) / 2)

    x = np.zeros((nsym, K), complex)
    grid_pts = np.zeros((nsym, K), complex)
    kinds_all, segs_all = [], []
    for n in range(nsym):
        kinds, segment = kinds_for(n, seg_mod)
        kinds_all.append(kinds)
        segs_all.append(segment)
        for c in range(K):
            mod = seg_mod[segment[c]]
            if kinds[c] in (KIND_SP, KIND_CP):
                x[n, c] = 4 / 3
            elif kinds[c] == KIND_DATA:
                if mod == "dqpsk":
                    x[n, c] = np.exp(1j * np.pi / 4 * rng.integers(8))
                else:
                    g, lmax = GRID[mod]
                    li = 2 * rng.integers(0, (lmax + 1) // 2 * 2) - lmax
                    lq = 2 * rng.integers(0, (lmax + 1) // 2 * 2) - lmax
                    grid_pts[n, c] = complex(li * g, lq * g)
                    x[n, c] = complex(li, lq) / NORM[mod]
            else:
                x[n, c] = 4 / 3 * (1 if rng.integers(2) else -1)
    y = h * x + sigma * (rng.standard_normal((nsym, K)) + 1j * rng.standard_normal((nsym, K)))
    for n in cfg["impulse"]:
        y[n] += 4.0 * (rng.standard_normal(K) + 1j * rng.standard_normal(K))
    v = y * BETA * (2.0 ** -exps)[:, None]
    v_re = np.clip(np.round(v.real), -32768, 32767).astype(int)
    v_im = np.clip(np.round(v.imag), -32768, 32767).astype(int)
    impulse = np.zeros(nsym, bool)
    impulse[cfg["impulse"]] = True

    # stimulus
    with open(out / "input.txt", "w") as f:
        f.write(f"{nsym * K}\n")
        for n in range(nsym):
            for c in range(K):
                seg = segs_all[n][c]
                f.write(f"{v_re[n, c]} {v_im[n, c]} {c} {int(c == 0)} {int(n == 0 and c == 0)} {n} "
                        f"{seg} {kinds_all[n][c]} {seg_layer[seg]} 0 {int(impulse[n])} 1 {exps[n]}\n")
    params = " ".join(str(MOD_CODE[m]) for m, _ in cfg["layers"])
    params += " 7" * (3 - len(cfg["layers"]))
    (out / "params.txt").write_text(params + "\n")

    # double-precision estimator, pilots in stored units of their own symbol
    pil = v / 16.0

    def est(d):
        ed = exps[d]
        m = d + LAG_SYMBOLS
        ncol = (K + 2) // 3
        tcol = np.zeros(ncol, complex)
        present = np.zeros(ncol, bool)
        for j in range(ncol):
            c = 3 * j
            if c >= K or not coherent_car[c]:
                continue
            present[j] = True
            a = (d + 3 - j) % 4
            pl, pp = m - a, m - a - 4
            al = pil[pl, c] * 2.0 ** (exps[pl] - ed)
            ap = pil[pp, c] * 2.0 ** (exps[pp] - ed)
            wl, wp = 1 + a, 3 - a
            if impulse[pl] and not impulse[pp]:
                wl, wp = 0, 4
            elif impulse[pp] and not impulse[pl]:
                wl, wp = 4, 0
            tcol[j] = (wl * al + wp * ap) / 4
        hest = np.zeros(K, complex)
        for c in range(K):
            j0, p = c // 3, c % 3
            cols = [j0 - 3 + k for k in range(8)]
            pres = [0 <= jj < ncol and present[jj] for jj in cols]
            taps = float_taps(variant_of(pres), p)
            hest[c] = sum(taps[k] * tcol[cols[k]] for k in range(8) if pres[k])
        return hest

    rows = []
    for d in range(nsym - LAG_SYMBOLS):
        valid = d >= 3
        hest = est(d) if valid else np.zeros(K, complex)
        unit = 4 / 3 * BETA * 2.0 ** -exps[d] / 16
        rank = {}
        first = True
        for c in range(K):
            if kinds_all[d][c] != KIND_DATA:
                continue
            seg = segs_all[d][c]
            r = rank.get(seg, 0)
            rank[seg] = r + 1
            mod = seg_mod[seg]
            ht = h[d, c] * unit
            fade = int(abs(h[d, c]) ** 2 < 2 ** -9)
            rows.append((int(first), d, seg * NC + r, seg, seg_layer[seg], int(impulse[d]), int(valid),
                         int(mod != "dqpsk"), int(grid_pts[d, c].real), int(grid_pts[d, c].imag),
                         ht.real, ht.imag, hest[c].real, hest[c].imag, fade,
                         x[d, c].real, x[d, c].imag))
            first = False
    with open(out / "expected.txt", "w") as f:
        f.write(f"{len(rows)} {cfg['tol'] if cfg['tol'] is not None else -1}\n")
        for r in rows:
            f.write(" ".join(f"{v:.6f}" if isinstance(v, float) else str(v) for v in r) + "\n")


if __name__ == "__main__":
    main()
