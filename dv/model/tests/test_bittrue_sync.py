#!/usr/bin/env python3
import math

import numpy as np

from common import Checker

from zkmodel.bittrue import sync as zs

c = Checker("test_bittrue_sync")
rng = np.random.default_rng(7)


def ofdm(mode_code, gi_code, symbols, cn_db=20.0, build="large", cfo=0.0):
    """QPSK OFDM with a cyclic prefix, 12-bit, starting 137 samples into a
    symbol so the search meets an arbitrary phase."""
    size, guard, length, _, _ = zs.sizes(mode_code, gi_code, build)
    used = int(0.343 * size)
    f = np.arange(-used, used + 1) % size
    out = []
    for _ in range(symbols):
        spec = np.zeros(size, complex)
        spec[f] = rng.choice([-1, 1], f.size) + 1j * rng.choice([-1, 1], f.size)
        x = np.fft.ifft(spec)
        out.append(np.concatenate((x[-guard:], x)))
    x = np.concatenate(out)
    x *= 400 / np.sqrt(np.mean(np.abs(x) ** 2))
    x = x * np.exp(2j * np.pi * cfo * np.arange(x.size))
    noise = 400 * 10 ** (-cn_db / 20) / math.sqrt(2)
    x = x + noise * (rng.standard_normal(x.size) + 1j * rng.standard_normal(x.size))
    x = x[137:]
    i = np.clip(np.round(x.real), -2048, 2047).astype(np.int64)
    q = np.clip(np.round(x.imag), -2048, 2047).astype(np.int64)
    return i, q, length - 137


# nco against a scalar reading of the chapter and against exp()
def scalar_nco(i, q, words):
    ph = 0
    out = []
    for k in range(len(i)):
        u = ((ph + 1024) >> 11) % 8192
        w_re = math.floor(16384 * math.cos(2 * math.pi * u / 8192) + 0.5)
        w_im = math.floor(-16384 * math.sin(2 * math.pi * u / 8192) + 0.5)
        v_re = int(i[k]) * w_re - int(q[k]) * w_im
        v_im = int(i[k]) * w_im + int(q[k]) * w_re
        out.append((min(max((v_re + 8192) >> 14, -2048), 2047),
                    min(max((v_im + 8192) >> 14, -2048), 2047)))
        ph = (ph + int(words[k])) % (1 << 24)
    return np.array(out)


count = 4000
i = rng.integers(-2048, 2048, count)
q = rng.integers(-2048, 2048, count)
words = rng.integers(-(1 << 23), 1 << 23, count)
y_i, y_q = zs.nco(i, q, words)
ref = scalar_nco(i, q, words)
c.check(np.array_equal(ref[:, 0], y_i) and np.array_equal(ref[:, 1], y_q),
        "nco differs from the scalar reading")
c.check(np.array_equal(zs.nco_phases(count, words)[1:],
                       np.cumsum(words[:-1]) % (1 << 24)), "nco phase accumulation")

word = 12345
ph = zs.nco_phases(count, word)
x = (i + 1j * q) * 0.5
y_i, y_q = zs.nco(np.round(x.real).astype(int), np.round(x.imag).astype(int), word)
ideal = np.round(x.real) + 1j * np.round(x.imag)
ideal = ideal * np.exp(-2j * np.pi * ph / 2 ** 24)
err = np.abs((y_i + 1j * y_q) - ideal)
# the table index drops 11 phase bits, at most 2 pi / 16384 of angle
c.check(err.max() < 1024 * 2 * math.pi / 16384 * 1.5 + 1.5, f"nco angle error {err.max():.2f}")
c.check(np.array_equal(zs.nco([2047], [-2048], 0)[0], [2047]), "nco passes a sample at phase 0")

# farrow: delay of two at ratio 0, cubic exactness, slip counts
y_i = rng.integers(-2048, 2048, 500)
y_q = rng.integers(-2048, 2048, 500)
o_i, o_q, index, slip = zs.farrow(y_i, y_q, 0)
c.check(o_i.size == 500 and np.array_equal(o_i[2:], y_i[:-2]) and np.array_equal(o_q[2:], y_q[:-2])
        and not o_i[:2].any() and not slip.any(), "farrow at ratio 0 is a delay of two")

k = np.arange(400)
poly = lambda t: 1e-6 * (t - 200) ** 3 - 2e-4 * (t - 150) ** 2 + 2.0 * t - 400
ratio = -1 << 26
o_i, _, index, slip = zs.farrow(np.round(poly(k)).astype(int), np.zeros(400, int), ratio)
times = []
phase = 1 << 32
for kk in range(400):
    phase -= 1 << 32
    while phase < 1 << 32:
        times.append(kk - 2 + phase / 2 ** 32)
        phase += (1 << 32) + ratio
times = np.array(times)
err = np.abs(o_i[10:] - poly(times[10:]))
c.check(err.max() <= 2.0, f"farrow cubic error {err.max():.2f}")

for ppm in (100, -100, 37):
    count = 200000
    r = int(round(-ppm * 1e-6 * 2 ** 32))
    index, mu, slip = zs.farrow_schedule(count, r)
    inserts = int(np.sum(slip == 1))
    skips = int(np.sum(slip == -1))
    expected = count * ppm * 1e-6
    c.check(abs((inserts - skips) - expected) <= 1, f"slips at {ppm} ppm: {inserts - skips} vs {expected:.1f}")
    c.check(inserts == 0 or skips == 0, f"slips of both kinds at {ppm} ppm")
    c.check(index.size == count + inserts - skips, "one output per input plus slips")
    c.check(np.all(mu < 65536) and np.all(mu >= 0), "mu range")

# cordic and the fractional word
for angle in (0.1, -0.3, 0.49, -0.49, 0.25):
    z = zs.cordic(round(1e6 * math.cos(2 * math.pi * angle)), round(1e6 * math.sin(2 * math.pi * angle)))
    c.check(abs(z / 65536 - angle) < 3 / 65536, f"cordic at {angle}: {z}")
c.check(zs.fractional_word(32767, 11) == 4096, "fractional word of half a turn in mode 1")


# search, window and moves
def starts_ok(result, mode_code, gi_code, first_guard, label):
    size, guard, length, _, _ = zs.sizes(mode_code, gi_code)
    ok = c.check(len(result.locks) >= 1, f"{label}: no lock")
    if not ok:
        return None
    lock = result.locks[0]
    c.check((lock["mode"], lock["gi"]) == (mode_code, gi_code), f"{label}: locked {lock}")
    starts = np.nonzero(result.symbol_start)[0]
    spacing = np.diff(starts) - result.move[starts[1:]]
    c.check(np.all(spacing == length), f"{label}: window spacing {set(spacing.tolist())}")
    nominal = (first_guard - 2) + guard - (guard >> 3)
    error = ((starts[0] - result.move[starts[0]] - nominal + length // 2) % length) - length // 2
    c.check(abs(error) <= (guard >> 2) + 2, f"{label}: coarse timing error {error}")
    c.check(np.array_equal(np.nonzero(result.lock)[0], np.arange(lock["sample"], result.lock.size)),
            f"{label}: presented samples")
    c.check(not result.symbol_start[~result.lock].any(), f"{label}: start without lock")
    return starts, error


for mode_code, gi_code, forced in ((0, 1, True), (0, 0, False), (1, 3, True), (0, 2, False)):
    size, guard, length, _, _ = zs.sizes(mode_code, gi_code)
    i, q, first_guard = ofdm(mode_code, gi_code, (8192 + 12 * length) // length + 1)
    model = zs.Sync(force_mode=mode_code if forced else None, force_gi=gi_code if forced else None)
    result = model.run(i, q)
    label = f"mode code {mode_code} gi code {gi_code} {'forced' if forced else 'searched'}"
    starts_ok(result, mode_code, gi_code, first_guard, label)
    for s, m, g in result.hypotheses:
        if forced:
            c.check((m, g) == (mode_code, gi_code), f"{label}: hypothesis {m} {g} outside the force")
    if result.locks:
        presented = result.presented()
        windows = [presented[0][k:k + size] for k in np.nonzero(presented[2])[0]
                   if k + size <= presented[0].size]
        c.check(windows and all(w.size == size for w in windows), f"{label}: window length")

# leading edge on a 1:1 echo 500 samples late at GI 1/4, whose correlation
# is a plateau over the echo span
mode_code, gi_code = 0, 0
size, guard, length, _, _ = zs.sizes(mode_code, gi_code)
i, q, first_guard = ofdm(mode_code, gi_code, 40, cn_db=30.0)
x = (i + 1j * q).astype(complex)
x = (x + np.concatenate((np.zeros(500), x[:-500])) * np.exp(2j)) / math.sqrt(2)
ei = np.clip(np.round(x.real), -2048, 2047).astype(np.int64)
eq = np.clip(np.round(x.imag), -2048, 2047).astype(np.int64)
for hysteresis in (4, 1):
    label = f"echo 0/500 at GI 1/4, hysteresis {hysteresis}"
    result = zs.Sync(force_mode=0, force_gi=0, lock_hysteresis=hysteresis).run(ei, eq)
    if starts_ok(result, mode_code, gi_code, first_guard, label) is not None:
        c.check(not result.losses and not result.failed_blocks,
                f"{label}: losses {result.losses}, failed blocks {len(result.failed_blocks)}")
        c.check(len(result.hypotheses) <= 2, f"{label}: {len(result.hypotheses)} hypotheses")

# timing on the peak alone wanders over the plateau and fails most blocks
plain = zs.Sync(force_mode=0, force_gi=0, lock_hysteresis=4)
edge_guard = zs.EDGE_GUARD
zs.EDGE_GUARD = 1 << 20
peak_only = plain.run(ei, eq)
zs.EDGE_GUARD = edge_guard
locked_blocks = (ei.size - peak_only.locks[0]["sample"]) // length if peak_only.locks else 0
c.check(not peak_only.locks or peak_only.losses or len(peak_only.hypotheses) > 2
        or 2 * len(peak_only.failed_blocks) >= locked_blocks,
        f"echo 0/500 at GI 1/4 on the peak alone fails {len(peak_only.failed_blocks)} of "
        f"{locked_blocks} blocks, so it does not exercise the edge")

# a single path at GI 1/8 (G = 256) also takes the edge, which stays near
# the peak of the triangle
for gi_code in (1, 2):
    size, guard, length, _, _ = zs.sizes(0, gi_code)
    i, q, first_guard = ofdm(0, gi_code, 30, cn_db=30.0)
    result = zs.Sync(force_mode=0, force_gi=gi_code, lock_hysteresis=4).run(i, q)
    label = f"single path, G = {guard}"
    if starts_ok(result, 0, gi_code, first_guard, label) is not None:
        c.check(not result.losses, f"{label}: losses {result.losses}")

# window moves: reports +6, +6 and -10 from the nominal position
mode_code, gi_code = 0, 1
size, guard, length, _, _ = zs.sizes(mode_code, gi_code)
i, q, first_guard = ofdm(mode_code, gi_code, 16)
probe = zs.Sync(force_mode=0, force_gi=1).run(i, q)
lock = probe.locks[0]["sample"]
reports = [(lock + 2 * length + 5, 6 + (guard >> 3), 0),
           (lock + 4 * length + 5, 6 + (guard >> 3), 0),
           (lock + 6 * length + 5, -10 + (guard >> 3), 0)]
result = zs.Sync(force_mode=0, force_gi=1).run(i, q, path_reports=reports)
moves = result.move[result.move != 0].tolist()
c.check(moves == [6, -16], f"moves {moves}")
starts_ok(result, mode_code, gi_code, first_guard, "moves")

# placement: G/8 before the first path, later for a long last path, clamped
# to the guard interval, and no move within the margin
reports = [(lock + 1 * length + 5, 40, 0),
           (lock + 3 * length + 5, 3, 300),
           (lock + 5 * length + 5, 5, 282),
           (lock + 7 * length + 5, -400, -400)]
result = zs.Sync(force_mode=0, force_gi=1).run(i, q, path_reports=reports)
moves = result.move[result.move != 0].tolist()
want = [8, 24, -6, -250]
c.check(moves == want, f"placement moves {moves}, expected {want}")

# profile width: the first eight reports of the other width set a new
# reference, so whole -6, narrow -10 then -16 seven times, narrow -21, whole
# -13 then -11 seven times, and whole -4 move -6, -5 and +7 only
i, q, first_guard = ofdm(mode_code, gi_code, 36)
probe = zs.Sync(force_mode=0, force_gi=1, lock_hysteresis=4).run(i, q)
lock = probe.locks[0]["sample"]
steps = [(-6, 0), (-10, 1)] + [(-16, 1)] * 7 + [(-21, 1), (-13, 0)] + [(-11, 0)] * 7 + [(-4, 0)]
reports = [(lock + (k + 1) * length + 5, d + (guard >> 3), d + (guard >> 3), narrow)
           for k, (d, narrow) in enumerate(steps)]
result = zs.Sync(force_mode=0, force_gi=1, lock_hysteresis=4).run(i, q, path_reports=reports)
moves = result.move[result.move != 0].tolist()
c.check(not result.losses and moves == [-6, -5, 7],
        f"width moves {moves}, expected [-6, -5, 7], losses {result.losses}")
plain = [r[:3] for r in reports]
result = zs.Sync(force_mode=0, force_gi=1, lock_hysteresis=4).run(i, q, path_reports=plain)
moves = result.move[result.move != 0].tolist()
c.check(moves == [-6, -4, -6, -5, 8, 9], f"one width: moves {moves}")

# handover at GI 1/32: the paths jump 40 samples late; one failed block is
# absorbed by a hysteresis of 4, and the reports after the jump move the
# window once by the clamp G/8
mode_code, gi_code = 0, 3
size, guard, length, _, _ = zs.sizes(mode_code, gi_code)
i, q, first_guard = ofdm(mode_code, gi_code, 24)
jump = first_guard + 12 * length
i = np.concatenate((i[:jump], i[jump - 40:]))
q = np.concatenate((q[:jump], q[jump - 40:]))
hold = zs.Sync(force_mode=0, force_gi=3, lock_hysteresis=4)


def handover(start, impulse, move):
    first = (guard >> 3) + (40 if start + 2 > jump else 0)
    return [(start + size + length // 2, first, first)]


result = hold.run(i, q, window_done=handover)
moves = result.move[result.move != 0].tolist()
c.check(not result.losses and moves == [guard >> 3], f"handover: losses {result.losses}, moves {moves}")
strict = zs.Sync(force_mode=0, force_gi=3, lock_hysteresis=1).run(i, q)
c.check(not strict.losses and len(strict.failed_blocks) == 1
        and 0 <= strict.failed_blocks[0] - (jump + 2) < 2 * length,
        f"handover with a hysteresis of 1: losses {strict.losses}, failed blocks "
        f"{strict.failed_blocks} against the jump at {jump + 2}")

# a change of mode and GI is a real loss: every block after it fails, and the
# lock falls within (Lf + 1) L samples of it, Lf = 4 h or 16 h while held
i1, q1, first_guard = ofdm(0, 0, 30)
i2, q2, _ = ofdm(1, 1, 80)
change = i1.size + 2
i = np.concatenate((i1, i2))
q = np.concatenate((q1, q2))
length = zs.sizes(0, 0)[2]
for held, limit in ((False, zs.SCORE_LIMIT), (True, zs.SCORE_LIMIT_HELD)):
    hysteresis = 4 if not held else 1
    result = zs.Sync(force_mode=None, lock_hysteresis=hysteresis).run(
        i, q, held=(lambda: True) if held else None)
    bound = (limit * hysteresis + 1) * length + 2
    label = f"change of mode and GI, {'held' if held else 'not held'}, hysteresis {hysteresis}"
    c.check(len(result.losses) == 1 and 0 <= result.losses[0] - change < bound,
            f"{label}: losses {result.losses} against the change at {change}, bound {bound}")
    c.check(len(result.locks) == 2 and (result.locks[1]["mode"], result.locks[1]["gi"]) == (1, 1),
            f"{label}: locks {[(l['mode'], l['gi']) for l in result.locks]}")
    before = [b for b in result.failed_blocks if b < change]
    c.check(not before, f"{label}: failed blocks before the change {before}")

# noisy lock: at -2 dB SNR at the sample rate (-0.4 dB C/N over the 1,405 carriers)
# single blocks fail at GI 1/8, four in a row among them, which a count of failures
# in a row would take as a loss
i, q, first_guard = ofdm(0, 1, 300, cn_db=-2.0)
length = zs.sizes(0, 1)[2]
result = zs.Sync(force_mode=0, force_gi=1, lock_hysteresis=4).run(i, q)
failed = result.failed_blocks
run = longest = 1 if failed else 0
for a, b in zip(failed, failed[1:]):
    run = run + 1 if b - a == length else 1
    longest = max(longest, run)
c.check(result.locks and not result.losses, f"noisy lock: losses {result.losses}")
c.check(longest >= 4, f"noisy lock: {len(failed)} failed blocks, at most {longest} in a row, "
        "so a count of failures in a row would also hold")
print(f"noisy lock: {len(failed)} failed blocks, at most {longest} in a row, no loss")

# impulse: 20 dB burst inside one window
i, q, first_guard = ofdm(0, 1, 14)
result = zs.Sync(force_mode=0, force_gi=1).run(i, q)
starts = np.nonzero(result.symbol_start)[0]
target = starts[2]
x = (i + 1j * q).astype(complex)
burst = slice(target + 600 + 2, target + 1000 + 2)
x[burst] += 4000 * (rng.standard_normal(400) + 1j * rng.standard_normal(400)) / math.sqrt(2)
bi = np.clip(np.round(x.real), -2048, 2047).astype(np.int64)
bq = np.clip(np.round(x.imag), -2048, 2047).astype(np.int64)
hit = zs.Sync(force_mode=0, force_gi=1).run(bi, bq)
flagged_windows = [k for k, s in enumerate(starts) if hit.impulse[s:s + size].any()]
c.check(flagged_windows == [2], f"impulse windows {flagged_windows}")

# fractional offset from the accepting period
spacing = 2 ** 24 // 2048
for fraction in (0.3, -0.42):
    i, q, first_guard = ofdm(0, 1, 12, cfo=fraction / 2048)
    result = zs.Sync(force_mode=0, force_gi=1).run(i, q)
    truth = fraction * spacing
    step = result.locks[0]["cfo_step"] if result.locks else None
    c.check(step is not None and abs(step - truth) < 0.05 * spacing, f"cfo step {step} vs {truth:.0f}")
    if step is not None:
        # the matching word removes the offset: the guard correlation turns real
        fixed = zs.Sync(force_mode=0, force_gi=1).run(i, q, cfo_words=step)
        z = fixed.locks[0]["cordic"] if fixed.locks else 99999
        c.check(abs(z) < 0.05 * 65536 / 2, f"residual angle {z} after the word")
c.finish()
