#!/usr/bin/env python3
"""Carrier stimulus and expected cells for the zk_chest bench.

Symbols are built in the frequency domain with the ISDB-T scattered pilot
pattern and passed through a two-path channel. For every output cell the
expected file holds its tag, the transmitted point on the cell grid, the true
channel, the double-precision result of the same estimator (both in the units
of the unit's channel estimate) and the bit-true cell of doc/chest.rst. The
MER file holds the register values that the chapter's MER rule gives for the
bit-true cells."""

import argparse
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[3] / "rtl" / "chest"))
import gen_chest_rom as rom  # noqa: E402

LAG_SYMBOLS = 3
ORDER = [11, 9, 7, 5, 3, 1, 0, 2, 4, 6, 8, 10, 12]
BETA = 4096.0
KIND_DATA, KIND_SP, KIND_CP, KIND_TMCC, KIND_AC = 0, 1, 2, 3, 4
MOD_CODE = {"dqpsk": 0, "qpsk": 1, "16qam": 2, "64qam": 3}
GRID = {"qpsk": (64, 1), "16qam": (32, 3), "64qam": (16, 7)}
NORM = {"qpsk": math.sqrt(2), "16qam": math.sqrt(10), "64qam": math.sqrt(42)}
KQ = {"qpsk": 15447, "16qam": 17270, "64qam": 17697}
MER_C = {"qpsk": 6400, "16qam": 6482, "64qam": 6500}
COHERENT_OTHER = [10, 49, 53]
DIFF_OTHER = [0, 7, 17, 29, 38, 47, 58, 66, 79, 88, 97, 105]
FADE_MARGIN_LOG2 = 8.5


def test(seed, nsym, cn_db, paths, layers, tol, doppler=0.0, exps="flat", impulse=(), mode=1,
         guard=None, reset=None, seg_gain=None):
    return dict(seed=seed, nsym=nsym, cn_db=cn_db, paths=paths, doppler=doppler, layers=layers,
                exps=exps, impulse=list(impulse), tol=tol, mode=mode, guard=guard, reset=reset,
                seg_gain=seg_gain)


TESTS = {
    "static_high": test(1, 14, 45.0, [(0, 1.0), (12, 0.5)], [("64qam", 5), ("16qam", 4), ("qpsk", 4)], 6),
    "exponent": test(2, 14, 45.0, [(0, 1.0), (20, 0.4)], [("64qam", 13)], 6, exps="vary"),
    "fade": test(3, 12, 45.0, [(0, 1.0), (30, 0.98)], [("16qam", 7), ("qpsk", 6)], 12),
    "impulse": test(4, 16, 45.0, [(0, 1.0), (12, 0.5)], [("64qam", 13)], 6, impulse=[9]),
    "doppler_sdr": test(5, 24, 20.0, [(0, 1.0), (40, 0.7)], [("64qam", 13)], None, doppler=39.5),
    "static_sdr": test(6, 20, 20.0, [(0, 1.0), (50, 1.0)], [("qpsk", 13)], None),
    "dqpsk": test(7, 14, 45.0, [(0, 1.0), (12, 0.5)], [("dqpsk", 2), ("64qam", 11)], 6),
    "mode2": test(8, 12, 45.0, [(0, 1.0), (40, 0.5)], [("dqpsk", 1), ("16qam", 6), ("64qam", 6)], 6,
                  mode=2, exps="vary"),
    "mode3": test(9, 11, 45.0, [(0, 1.0), (90, 0.5)], [("qpsk", 1), ("64qam", 12)], 6, mode=3),
    "pruned": test(10, 50, 45.0, [(0, 1.0), (12, 0.5)], [("64qam", 1), ("16qam", 12)], 6, guard=30),
    "pruned_dqpsk": test(11, 14, 45.0, [(0, 1.0), (12, 0.5)], [("dqpsk", 1), ("qpsk", 12)], 6,
                         guard=63, mode=2),
    "reset_mid": test(12, 20, 45.0, [(0, 1.0), (12, 0.5)], [("64qam", 13)], 6, reset=("rst", 8.4)),
    "dp_reset_mid": test(13, 18, 45.0, [(0, 1.0), (12, 0.5)], [("dqpsk", 2), ("qpsk", 11)], 6,
                         reset=("dp", 6.7)),
    # datapath reset between symbols 6 and 7 with the unit idle, then six impulse symbols, so the
    # power of differential segment 12 for output symbol 10 comes from symbol 6 (four times the
    # amplitude of symbol 5)
    "dp_reset_gap": test(14, 20, 45.0, [(0, 1.0), (12, 0.5)], [("dqpsk", 13)], 6,
                         impulse=range(7, 13), reset=("dp_idle", 7), seg_gain=(6, 12, 4.0)),
    "small_m1": test(21, 50, 45.0, [(0, 1.0), (12, 0.5)], [("16qam", 1), ("qpsk", 12)], 6, guard=63),
    "small_m2": test(22, 50, 45.0, [(0, 1.0), (24, 0.5)], [("64qam", 1), ("qpsk", 12)], 6, guard=20,
                     mode=2, exps="vary"),
    "small_m3": test(23, 20, 45.0, [(0, 1.0), (48, 0.5)], [("dqpsk", 1), ("qpsk", 12)], 6, guard=63,
                     mode=3),
    "small_reset": test(24, 60, 45.0, [(0, 1.0), (12, 0.5)], [("qpsk", 1), ("qpsk", 12)], 6, guard=40,
                        reset=("dp", 9.3)),
}


def _sinc(phase):
    if phase == 0:
        t = np.zeros(8)
        t[3] = 1.0
        return t
    x = phase / 3 - (np.arange(8) - 3)
    g = np.sinc(x) * (0.5 + 0.5 * np.cos(np.pi * x / 5))
    return g / g.sum()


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


def floor_log2(value):
    return int(value).bit_length() - 1


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return np.clip(value, -top - 1, top)


def mer_value(sum_e, mod):
    if sum_e == 0:
        return 65535
    n = floor_log2(sum_e)
    f = (sum_e << 6 >> n) - 64
    lg = 256 * n + rom.log_mantissa(f)
    value = ((MER_C[mod] - lg) * 771 + 128) >> 8
    return min(max(value, 0), 65535)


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
    mu = cfg["mode"] - 1
    S, NC, N_FFT = 108 << mu, 96 << mu, 2048 << mu
    K = 13 * S + 1
    seg_layer, seg_mod = layout(cfg["layers"])
    carrier = np.arange(K)
    segment = np.array([ORDER[min(c // S, 12)] for c in carrier])
    coherent_car = np.array([seg_mod[s] != "dqpsk" for s in segment])
    if cfg["guard"] is None:
        c0, c1 = 0, K - 1
    else:
        c0, c1 = 6 * S - cfg["guard"], 7 * S - 1 + cfg["guard"]
    in_range = (carrier >= c0) & (carrier <= c1)

    # channel per symbol, symbol period at GI 1/4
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
        exps = np.resize(np.array([0, 0, 1, 0, -1, 0, 1, 1, 0, -1, 0, 0, 1, 0]), nsym)
    for n in cfg["impulse"]:
        exps[n] = 3
    sigma = math.sqrt(10 ** (-cfg["cn_db"] / 10) / 2)

    # kinds per symbol
    kinds = np.zeros((nsym, K), int)
    for n in range(nsym):
        for pos, seg in enumerate(ORDER):
            base = pos * S
            if seg_mod[seg] == "dqpsk":
                for block in range(1 << mu):
                    for k in DIFF_OTHER:
                        kinds[n, base + 108 * block + k] = KIND_CP if k == 0 else KIND_TMCC
            else:
                k = np.arange(S)
                kinds[n, base + k[k % 12 == 3 * (n % 4)]] = KIND_SP
                for block in range(1 << mu):
                    for k in COHERENT_OTHER:
                        kinds[n, base + 108 * block + k] = KIND_AC
        kinds[n, K - 1] = KIND_CP

    x = np.zeros((nsym, K), complex)
    grid_pts = np.zeros((nsym, K), complex)
    for n in range(nsym):
        for c in range(K):
            mod = seg_mod[segment[c]]
            if kinds[n, c] in (KIND_SP, KIND_CP):
                x[n, c] = 4 / 3
            elif kinds[n, c] == KIND_DATA:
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
    if cfg["seg_gain"] is not None:
        gain_symbol, gain_segment, gain = cfg["seg_gain"]
        y[gain_symbol, segment == gain_segment] *= gain
    for n in cfg["impulse"]:
        y[n] += 4.0 * (rng.standard_normal(K) + 1j * rng.standard_normal(K))
    v = y * BETA * (2.0 ** -exps)[:, None]
    v_re = np.clip(np.round(v.real), -32768, 32767).astype(np.int64)
    v_im = np.clip(np.round(v.imag), -32768, 32767).astype(np.int64)
    impulse = np.zeros(nsym, bool)
    impulse[cfg["impulse"]] = True

    # reset plan: the reset falls inside symbol floor(at), the input restarts at the next symbol,
    # or for dp_idle the input stops before symbol at, the reset waits for the unit to be idle,
    # and the input restarts at symbol at
    restart = 0
    reset_kind = 0
    reset_at = -1
    restart_index = -1
    wait_idle = 0
    cut = set()
    per_symbol = c1 - c0 + 1
    if cfg["reset"] is not None:
        kind, at = cfg["reset"]
        reset_kind = 1 if kind == "rst" else 2
        reset_at = int(at * per_symbol)
        if kind == "dp_idle":
            wait_idle = 1
            restart = at
        else:
            restart = int(at) + 1
            cut = {int(at)}
        restart_index = restart * per_symbol

    with open(out / "input.txt", "w") as f:
        f.write(f"{nsym * per_symbol}\n")
        for n in range(nsym):
            for c in range(c0, c1 + 1):
                seg = segment[c]
                f.write(f"{v_re[n, c]} {v_im[n, c]} {c} {int(c == c0)} {int(n == 0 and c == c0)} {n} "
                        f"{seg} {kinds[n, c]} {seg_layer[seg]} 0 {int(impulse[n])} 1 {exps[n]}\n")
    params = " ".join(str(MOD_CODE[m]) for m, _ in cfg["layers"])
    params += " 7" * (3 - len(cfg["layers"]))
    (out / "params.txt").write_text(f"{params} {cfg['mode'] - 1}\n")
    (out / "plan.txt").write_text(f"{reset_kind} {reset_at} {restart_index} {wait_idle}\n")

    # bit-true stored values
    y_re = sat((v_re + 16) >> 5, 11)
    y_im = sat((v_im + 16) >> 5, 11)
    p_re = sat((v_re + 8) >> 4, 12)
    p_im = sat((v_im + 8) >> 4, 12)
    ncol = (K + 2) // 3
    col_car = 3 * np.arange(ncol)
    col_ok = (col_car < K)
    col_car = np.minimum(col_car, K - 1)
    col_present = col_ok & coherent_car[col_car] & in_range[col_car]
    int_taps = {(var, p): rom.taps(var, p) for var in range(4) for p in range(3)}
    recip = [rom.recip(f) for f in range(128)]

    def align(value, shift):
        shift = min(max(shift, -15), 2)
        return value << shift if shift >= 0 else value >> -shift

    def estimate(d, first_symbol):
        """Bit-true and double-precision estimates of symbol d, inputs from first_symbol on."""
        m = d + LAG_SYMBOLS
        t_re = np.zeros(ncol, np.int64)
        t_im = np.zeros(ncol, np.int64)
        t_float = np.zeros(ncol, complex)
        for j in np.nonzero(col_present)[0]:
            c = 3 * j
            a = (d + 3 - j) % 4
            pl, pp = m - a, m - a - 4
            wl, wp = 1 + a, 3 - a
            if impulse[pl] and (pp < first_symbol or not impulse[pp]):
                wl, wp = 0, 4
            elif pp >= first_symbol and impulse[pp] and not impulse[pl]:
                wl, wp = 4, 0
            if pp < first_symbol:
                assert wp == 0, "a pilot from before the first symbol would be used"
                pp = pl
            t_re[j] = wl * align(int(p_re[pl, c]), exps[pl] - exps[d]) + \
                wp * align(int(p_re[pp, c]), exps[pp] - exps[d])
            t_im[j] = wl * align(int(p_im[pl, c]), exps[pl] - exps[d]) + \
                wp * align(int(p_im[pp, c]), exps[pp] - exps[d])
            al = v[pl, c] / 16 * 2.0 ** (exps[pl] - exps[d])
            ap = v[pp, c] / 16 * 2.0 ** (exps[pp] - exps[d])
            t_float[j] = (wl * al + wp * ap) / 4
        h_re = np.zeros(K, np.int64)
        h_im = np.zeros(K, np.int64)
        h_float = np.zeros(K, complex)
        for c in range(c0, c1 + 1):
            j0, p = c // 3, c % 3
            cols = [j0 - 3 + k for k in range(8)]
            pres = [0 <= jj < ncol and col_present[jj] for jj in cols]
            var = variant_of(pres)
            taps = int_taps[(var, p)]
            ftaps = _sinc(p) if var == 0 else np.array(taps, float) / 4096.0
            acc_re = sum(taps[k] * int(t_re[cols[k]]) for k in range(8) if pres[k])
            acc_im = sum(taps[k] * int(t_im[cols[k]]) for k in range(8) if pres[k])
            h_re[c] = sat((acc_re + (1 << 13)) >> 14, 15)
            h_im[c] = sat((acc_im + (1 << 13)) >> 14, 15)
            h_float[c] = sum(ftaps[k] * t_float[cols[k]] for k in range(8) if pres[k])
        return h_re, h_im, h_float

    def seg_power(n, seg):
        sel = in_range & (segment == seg) & (kinds[n] == KIND_DATA)
        return int(np.sum(y_re[n, sel] ** 2 + y_im[n, sel] ** 2))

    def coherent_cell(yr, yi, hr, hi, mod):
        u = hr * hr + hi * hi
        if u == 0:
            return 0, 0, 0
        zr = yr * hr + yi * hi
        zi = yi * hr - yr * hi
        n = floor_log2(u)
        f = ((u >> (n - 7)) if n >= 7 else (u << (7 - n))) - 128
        w = (recip[f] * KQ[mod] + (1 << 14)) >> 15
        cr = int(np.clip((zr * w + (1 << (n + 6))) >> (n + 7), -127, 127))
        ci = int(np.clip((zi * w + (1 << (n + 6))) >> (n + 7), -127, 127))
        return cr, ci, min(max(n - 9, 0), 15)

    def dq_cell(value, t):
        if t > 0:
            return int(np.clip((value + (1 << (t - 1))) >> t, -127, 127))
        return int(np.clip(value << -t, -127, 127))

    def stream_rows(first_symbol):
        rows = []
        mer_sum = {0: 0, 1: 0, 2: 0}
        mer_count = {0: 0, 1: 0, 2: 0}
        mer_reg = {0: 0, 1: 0, 2: 0}
        fades = 0
        for d in range(first_symbol, nsym - LAG_SYMBOLS):
            valid = d >= first_symbol + 3
            if valid:
                h_re, h_im, hest = estimate(d, first_symbol)
            unit = 4 / 3 * BETA * 2.0 ** -exps[d] / 16
            rank = {}
            first = True
            for c in range(c0, c1 + 1):
                if kinds[d, c] != KIND_DATA:
                    continue
                seg = segment[c]
                if cfg["guard"] is not None and seg != 0:
                    continue
                r = rank.get(seg, 0)
                rank[seg] = r + 1
                mod = seg_mod[seg]
                ht = h[d, c] * unit
                fade = int(abs(h[d, c]) ** 2 < 2 ** -9)
                cell = (0, 0, 0)
                est_fade = 0
                hf = 0j
                if valid and mod != "dqpsk":
                    cell = coherent_cell(int(y_re[d, c]), int(y_im[d, c]), int(h_re[c]), int(h_im[c]),
                                         mod)
                    hf = hest[c]
                    est_fade = int(abs(hf) ** 2 < 2 ** FADE_MARGIN_LOG2)
                    fades += est_fade
                elif valid:
                    # a reset keeps the sums, so every symbol received whole counts
                    src = max(n for n in range(d + 3) if n not in cut and not impulse[n])
                    total = seg_power(src, seg)
                    if total == 0:
                        cell = (0, 0, 8)
                    else:
                        hh = floor_log2(total) + 2 * (exps[src] - exps[d]) - mu - 6
                        t = min(max((hh >> 1) - 6, -7), 10)
                        cell = (dq_cell(int(y_re[d, c]), t), dq_cell(int(y_im[d, c]), t), 8)
                if impulse[d] or not valid:
                    cell = (cell[0], cell[1], 0)
                layer = seg_layer[seg]
                if valid and mod != "dqpsk" and cell[2] > 0:
                    g, lmax = GRID[mod]
                    err = 0
                    for comp in cell[:2]:
                        lev = min(max(2 * (comp // (2 * g)) + 1, -lmax), lmax)
                        err += (comp - lev * g) ** 2
                    mer_sum[layer] += err
                    mer_count[layer] += 1
                    if mer_count[layer] == 4096:
                        mer_reg[layer] = mer_value(mer_sum[layer], mod)
                        mer_sum[layer] = 0
                        mer_count[layer] = 0
                rows.append((int(first), d, seg * NC + r, seg, layer, int(impulse[d]), int(valid),
                             int(mod != "dqpsk"), int(grid_pts[d, c].real), int(grid_pts[d, c].imag),
                             ht.real, ht.imag, hf.real, hf.imag, fade, est_fade,
                             cell[0], cell[1], cell[2]))
                first = False
        return rows, mer_reg, fades

    rows0, mer0, fades0 = stream_rows(0)
    rows1, mer1, fades1 = stream_rows(restart) if cfg["reset"] is not None else ([], mer0, fades0)
    mer = mer1 if cfg["reset"] is not None else mer0
    with open(out / "expected.txt", "w") as f:
        f.write(f"{len(rows0)} {len(rows1)} {cfg['tol'] if cfg['tol'] is not None else -1}\n")
        for r in rows0 + rows1:
            f.write(" ".join(f"{v:.6f}" if isinstance(v, float) else str(v) for v in r) + "\n")
    (out / "mer.txt").write_text(f"{mer[0]} {mer[1]} {mer[2]}\n")
    print(f"{args.test}: mode {cfg['mode']}, carriers {c0} to {c1}, {len(rows0)} + {len(rows1)} cells, "
          f"estimate fades {fades1 if cfg['reset'] else fades0}, MER register {mer}")


if __name__ == "__main__":
    main()
