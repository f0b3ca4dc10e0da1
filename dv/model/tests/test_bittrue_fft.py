#!/usr/bin/env python3
import argparse
import json
import math
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from zkmodel.bittrue import fft as zkfft  # noqa: E402

SQNR_MIN_DB = 55.0
LEVELS_DBFS = (-6.0, -12.0, -24.0)
WINDOWS_PER_CASE = 4
SPEED_LIMIT_S = 0.5

failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print(f"FAIL {message}")
    return condition


def sqnr_db(reference, value):
    noise = np.sum(np.abs(value - reference) ** 2)
    signal = np.sum(np.abs(reference) ** 2)
    return math.inf if noise == 0 else 10.0 * math.log10(signal / noise)


def ofdm_window(rng, size, level_dbfs):
    # qpsk on the central 68.6% of bins, as in the 13-segment band
    half = int(0.343 * size)
    spectrum = np.zeros(size, dtype=complex)
    f = np.arange(-half, half + 1)
    spectrum[f % size] = (rng.choice([-1, 1], f.size) + 1j * rng.choice([-1, 1], f.size))
    x = np.fft.ifft(spectrum)
    x *= 2048.0 * 10 ** (level_dbfs / 20.0) / np.sqrt(np.mean(np.abs(x) ** 2))
    i = np.clip(np.round(x.real), -2048, 2047).astype(np.int64)
    q = np.clip(np.round(x.imag), -2048, 2047).astype(np.int64)
    return i, q, f % size


# scalar reading of doc/fft.rst with python integers and a direct twiddle
def direct_twiddle(u):
    angle = 2.0 * math.pi * u / 8192
    return math.floor(16384 * math.cos(angle) + 0.5), math.floor(-16384 * math.sin(angle) + 0.5)


def direct_round(v, t):
    z = (v + (1 << (t - 1))) >> t if t > 0 else v
    return min(max(z, -32768), 32767)


def direct_bits(values):
    acc = 0
    for v in values:
        acc |= (v ^ (v >> 15)) & 0x7FFF
    return acc.bit_length()


def direct_fft(re, im):
    a = [(int(r), int(i)) for r, i in zip(re, im)]
    size = len(a)
    m = size.bit_length() - 1
    exponent = 0
    for p in range(m // 2):
        quarter = size // 4 ** (p + 1)
        t = direct_bits([v for pair in a for v in pair]) + 2
        new = list(a)
        for base in range(0, size, 4 * quarter):
            for j in range(quarter):
                x = [a[base + j + k * quarter] for k in range(4)]
                ar, ai = x[0][0] + x[2][0], x[0][1] + x[2][1]
                br, bi = x[0][0] - x[2][0], x[0][1] - x[2][1]
                cr, ci = x[1][0] + x[3][0], x[1][1] + x[3][1]
                dr, di = x[1][0] - x[3][0], x[1][1] - x[3][1]
                y = [(ar + cr, ai + ci), (br + di, bi - dr), (ar - cr, ai - ci), (br - di, bi + dr)]
                for k in range(4):
                    wr, wi = direct_twiddle(j * k * 8192 // (4 * quarter))
                    pr = y[k][0] * wr - y[k][1] * wi
                    pi = y[k][0] * wi + y[k][1] * wr
                    new[base + j + k * quarter] = (direct_round(pr, t), direct_round(pi, t))
        a = new
        exponent += t - 14
    if m % 2:
        t = direct_bits([v for pair in a for v in pair])
        new = list(a)
        for h in range(size // 2):
            x0, x1 = a[2 * h], a[2 * h + 1]
            new[2 * h] = (direct_round((x0[0] + x1[0]) * 16384, t), direct_round((x0[1] + x1[1]) * 16384, t))
            new[2 * h + 1] = (direct_round((x0[0] - x1[0]) * 16384, t), direct_round((x0[1] - x1[1]) * 16384, t))
        a = new
        exponent += t - 14

    # digit-reversed readout
    out = [None] * size
    for n in range(size):
        address, rest, width = 0, n, m
        for _ in range(m // 2):
            width -= 2
            address += (rest % 4) << width
            rest //= 4
        if m % 2:
            address += rest % 2
        out[n] = a[address]
    return np.array([v[0] for v in out]), np.array([v[1] for v in out]), exponent


def test_twiddle(report):
    table_cos, table_sin = zkfft.twiddle_octant()
    check(table_cos.size == 1025 and table_sin.size == 1025, "octant table has 1,025 entries")
    check(table_cos.min() >= 0 and table_cos.max() <= 16384 and table_sin.min() >= 0
          and table_sin.max() <= 16384, "octant entries unsigned and at most 16384")
    u = np.arange(8192)
    w_re, w_im = zkfft.twiddle(u)
    exact_re = 16384 * np.cos(2 * np.pi * u / 8192)
    exact_im = -16384 * np.sin(2 * np.pi * u / 8192)
    err = max(np.abs(w_re - exact_re).max(), np.abs(w_im - exact_im).max())
    check(err <= 0.5, f"folded twiddle within 0.5 of exact ({err:.4f})")
    check(np.all(np.abs(w_re) <= 16384) and np.all(np.abs(w_im) <= 16384), "twiddle in -16384..16384")
    direct = np.array([direct_twiddle(v) for v in u])
    check(np.array_equal(direct[:, 0], w_re) and np.array_equal(direct[:, 1], w_im),
          "folded twiddle equals direct rounding for every u")
    report["twiddle_max_error"] = float(err)


def test_order():
    # example from the document: m = 11
    address = zkfft.bin_address(2048)
    ok = True
    rng = np.random.default_rng(3)
    for _ in range(200):
        d = rng.integers(0, 4, 5)
        e = int(rng.integers(0, 2))
        bin_ = d[0] + 4 * d[1] + 16 * d[2] + 64 * d[3] + 256 * d[4] + 1024 * e
        want = 512 * d[0] + 128 * d[1] + 32 * d[2] + 8 * d[3] + 2 * d[4] + e
        ok &= address[bin_] == want
    check(ok, "digit-reversed address for m = 11 matches the documented example")
    for m in range(2, 14):
        address = zkfft.bin_address(1 << m)
        check(np.array_equal(np.sort(address), np.arange(1 << m)), f"address map is a permutation, m = {m}")


def test_rounding():
    v = np.array([3, 2, 1, -1, -2, -3, -4, 5, -5])
    got = zkfft._round_shift(v, 1)
    check(np.array_equal(got, [2, 1, 1, 0, -1, -1, -2, 3, -2]), f"round half up at t = 1: {got}")
    # radix-2 pair (2**15 - 1, -2**15) saturates to 32767
    got = zkfft._round_shift(np.array([(32767 + 32768) * 16384, (-32768 - 32767) * 16384]), 15)
    check(np.array_equal(got, [32767, -32767]), f"radix-2 extreme pair {got}")


def test_against_direct(rng):
    for m in (5, 6, 8, 9, 12, 13):
        size = 1 << m
        for level in ((2047, 100, 3) if m < 10 else (1500,)):
            i = rng.integers(-level - 1, level + 1, size)
            q = rng.integers(-level - 1, level + 1, size)
            re, im, e = zkfft.zk_fft(i, q, size, "fft")
            dre, dim, de = direct_fft(i, q)
            check(np.array_equal(re, dre) and np.array_equal(im, dim) and e == de,
                  f"vectorized equals scalar reading, M = {size}, level {level}")
        a = rng.integers(-32768, 32768, size)
        b = rng.integers(-32768, 32768, size)
        re, im, e = zkfft.zk_fft(a, b, size, "ifft")
        dre, dim, de = direct_fft(b, a)
        check(np.array_equal(re, dim) and np.array_equal(im, dre) and e == de,
              f"ifft job equals swapped scalar reading, M = {size}")


def test_sqnr(rng, report):
    rows = []
    for m in range(8, 14):
        size = 1 << m
        for level in LEVELS_DBFS:
            worst = math.inf
            exponents = []
            for _ in range(WINDOWS_PER_CASE):
                i, q, active = ofdm_window(rng, size, level)
                re, im, e = zkfft.zk_fft(i, q, size, "fft")
                reference = np.fft.fft(i + 1j * q)
                value = (re + 1j * im) * 2.0 ** e
                worst = min(worst, sqnr_db(reference[active], value[active]))
                exponents.append(e)
            rows.append({"size": size, "job": "fft", "level_dbfs": level, "sqnr_db": round(worst, 2),
                         "exponents": exponents})
            print(f"fft   N={size:5d} level {level:6.1f} dBFS  worst SQNR {worst:6.2f} dB  E={exponents}")
            check(worst >= SQNR_MIN_DB, f"FFT SQNR {worst:.2f} dB below {SQNR_MIN_DB} at N={size}, {level} dBFS")
    for m in range(6, 12):
        size = 1 << m
        for rms in (2.0 ** 13, 2.0 ** 9):
            worst = math.inf
            for _ in range(WINDOWS_PER_CASE):
                x = (rng.normal(size=size) + 1j * rng.normal(size=size)) * rms / np.sqrt(2)
                a = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
                b = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
                re, im, e = zkfft.zk_fft(a, b, size, "ifft")
                reference = np.fft.ifft(a + 1j * b) * size
                worst = min(worst, sqnr_db(reference, (re + 1j * im) * 2.0 ** e))
            rows.append({"size": size, "job": "ifft", "rms": rms, "sqnr_db": round(worst, 2)})
            print(f"ifft  M={size:5d} rms {rms:7.0f}            worst SQNR {worst:6.2f} dB")
            check(worst >= SQNR_MIN_DB, f"IFFT SQNR {worst:.2f} dB below {SQNR_MIN_DB} at M={size}")
    report["sqnr"] = rows


def test_properties(rng, report):
    # full-scale 12-bit window starts with t = 13
    i = np.full(2048, -2048)
    i[1::2] = 2047
    _, _, _, passes = zkfft.engine(i, np.zeros(2048, np.int64))
    check(passes[0] == (11, 13), f"full-scale window pass 0 is (B, t) = (11, 13), got {passes[0]}")
    check(len(passes) == 6, "mode 1 takes six passes")

    for mode, small, npass in ((1, False, 6), (2, False, 6), (3, False, 7), (1, True, 4), (2, True, 5), (3, True, 5)):
        size = 1 << (zkfft.SMALL_LOG2 if small else zkfft.LARGE_LOG2)[mode]
        _, _, _, passes = zkfft.engine(np.zeros(size, np.int64), np.zeros(size, np.int64))
        check(len(passes) == npass, f"mode {mode} {'small' if small else 'large'}: {npass} passes")
        check(all(b == 0 for b, _ in passes), "zero window gives B = 0")

    # exponent fits the 8-bit port at both extremes
    extremes = []
    for m in range(6, 14):
        size = 1 << m
        z = np.zeros(size, np.int64)
        extremes.append(zkfft.engine(z, z)[2])
        full = np.full(size, -32768)
        extremes.append(zkfft.engine(full, full)[2])
    check(min(extremes) >= -128 and max(extremes) <= 127, f"exponent range {min(extremes)}..{max(extremes)}")

    # carrier readout: a tone on carrier c comes out on carrier c
    for mode in (1, 2, 3):
        segment = zkfft.SEGMENT_CARRIERS[mode]
        for small, prune, margin in ((False, False, 0), (False, True, 0), (False, True, 63), (True, True, 17)):
            carriers = zkfft.carrier_range(mode, small, prune, margin)
            n_size = 1 << (zkfft.SMALL_LOG2 if small else zkfft.LARGE_LOG2)[mode]
            want = segment + 2 * margin if (small or prune) else 13 * segment + 1
            c = int(rng.choice(carriers))
            f = c - 13 * segment // 2
            n = np.arange(n_size)
            x = 1000 * np.exp(2j * np.pi * n * f / n_size)
            carrier, re, im, e = zkfft.symbol(np.round(x.real).astype(np.int64),
                                              np.round(x.imag).astype(np.int64), mode, small, prune, margin)
            check(carrier.size == want and re.size == want, f"mode {mode} readout length {carrier.size}, want {want}")
            check(np.all(np.diff(carrier) == 1), "carriers leave in increasing order")
            if small or prune:
                check(carrier[0] == 6 * segment - margin and carrier[-1] == 7 * segment - 1 + margin,
                      "pruned range is 6S-g to 7S-1+g")
            peak = carrier[np.argmax(np.abs(re + 1j * im))]
            check(peak == c, f"mode {mode} tone on carrier {c} read out on {peak}")
            check(abs(abs((re[carrier == c][0] + 1j * im[carrier == c][0]) * 2.0 ** e) / (1000 * n_size) - 1) < 1e-3,
                  "tone amplitude times 2**E equals N times input amplitude")

    # window collection: restart inside a window, samples outside ignored
    stream = np.arange(40)
    start = np.zeros(40, bool)
    start[[3, 6, 30]] = True
    impulse = np.zeros(40, bool)
    impulse[[4, 12]] = True
    move = np.arange(40) - 20
    windows = zkfft.collect(stream, -stream, start, 16, impulse, move)
    check(len(windows) == 1, f"one complete window, got {len(windows)}")
    if windows:
        i, q, flag, shift = windows[0]
        check(np.array_equal(i, np.arange(6, 22)) and np.array_equal(q, -np.arange(6, 22)),
              "a start inside an open window restarts it")
        check(flag and shift == -14, "impulse ORed over the window, move of its first sample")

    # output length of every size and job
    for m in range(6, 14):
        size = 1 << m
        re, im, e = zkfft.zk_fft(np.zeros(size, np.int64), np.zeros(size, np.int64), size, "ifft")
        check(re.size == size and im.size == size, f"job output length {size}")

    # input range is enforced
    try:
        zkfft.zk_fft(np.full(256, 2048), np.zeros(256, np.int64), 256)
        check(False, "a 13-bit sample must be refused")
    except ValueError:
        pass

    # speed of an 8,192-point symbol
    i, q, _ = ofdm_window(rng, 8192, -12.0)
    start = time.time()
    zkfft.symbol(i, q, 3)
    elapsed = time.time() - start
    report["mode3_symbol_seconds"] = round(elapsed, 4)
    print(f"mode 3 symbol in {elapsed * 1000:.1f} ms")
    check(elapsed < SPEED_LIMIT_S, f"8,192-point symbol took {elapsed:.3f} s")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(20070301)
    report = {}
    start = time.time()
    test_twiddle(report)
    test_order()
    test_rounding()
    test_against_direct(rng)
    test_sqnr(rng, report)
    test_properties(rng, report)
    report["failures"] = failures
    report["seconds"] = round(time.time() - start, 1)
    (out / "bittrue_fft.json").write_text(json.dumps(report, indent=1))
    print(f"{len(failures)} failures in {report['seconds']} s")
    if failures:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
