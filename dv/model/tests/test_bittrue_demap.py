#!/usr/bin/env python3
import subprocess
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from common import Checker  # noqa: E402
from zkmodel import mapping  # noqa: E402
from zkmodel.bittrue import demap  # noqa: E402

ROOT = Path(__file__).resolve().parents[3]
BENCH_GEN = ROOT / "dv" / "tb" / "zk_demap" / "gen.py"
CROSS_TESTS = ["layers3_random", "restart", "param_change", "param_stop", "table"]

# puncture masks per rate code, X row and Y row
MASKS = {0: ("1", "1"), 1: ("10", "11"), 2: ("101", "110"), 3: ("10101", "11010"),
         4: ("1000101", "1111010")}
NAMES = {demap.MOD_QPSK: "qpsk", demap.MOD_16QAM: "16qam", demap.MOD_64QAM: "64qam",
         demap.MOD_DQPSK: "dqpsk"}
PHASE_MAP = (1, 7, 3, 5)
# segments of layers A and B in the DQPSK runs, mode 1
DQPSK_SEGMENTS = (3, 2)


def soft_rules(ck):
    bad = 0
    for v in range(-128, 128):
        for c in range(16):
            general = demap.llr(v, 0, demap.MOD_QPSK, c, 1)
            factor = (181 if c & 1 else 128) << (c >> 1)
            m = min(7, (abs(v) * factor + (1 << 16)) >> 17)
            short = m if v > 0 else -m if v < 0 else 0
            bad += general != short
    ck.check(bad == 0, f"QPSK closed form differs from the general rule in {bad} cases")
    ck.check([demap.llr(32, 0, demap.MOD_QPSK, c, 1) for c in (12, 13, 14, 15)] == [2, 3, 4, 6],
             "noiseless QPSK LLR at CSI 12 to 15")
    # every coherent nearest-neighbour decision gives 4 at CSI 14
    ck.check([demap.llr(v, 0, mod, 14, 1) for v, mod in ((32, demap.MOD_QPSK),
              (32, demap.MOD_16QAM), (16, demap.MOD_64QAM))] == [4, 4, 4],
             "noiseless nearest-neighbour LLR at CSI 14")
    ck.check(demap.llr(100, 0, demap.MOD_QPSK, 15, 0) == 0, "LLR of an invalid cell")
    for mod in (demap.MOD_16QAM, demap.MOD_64QAM):
        step, mags = demap.AXIS[mod]
        levels = [s * m for m in mags for s in (1, -1)]
        asym = linear = out = 0
        for bit in range(len(mags).bit_length()):
            for v in range(-128, 128):
                for c in range(16):
                    a = demap.llr(v, bit, mod, c, 1)
                    out += not -7 <= a <= 7
                    # the sign bit is odd in v and the other bits are even
                    mirror = demap.llr(-v, bit, mod, c, 1) if v > -128 else (-a if bit == 0 else a)
                    asym += a != (-mirror if bit == 0 else mirror)
                d = demap.delta(v, bit, mod)
                ones = [lv for lv in levels if demap.axis_bits(lv, mod)[bit] == 1]
                zeros = [lv for lv in levels if demap.axis_bits(lv, mod)[bit] == 0]
                la = min(ones, key=lambda lv: (abs(v - lv * step), lv)) * step
                lb = min(zeros, key=lambda lv: (abs(v - lv * step), lv)) * step
                linear += d != (lb - la) * (2 * v - la - lb)
                linear += (lb - la) % (2 * step) != 0
        ck.check(out == 0, f"{NAMES[mod]}: LLR outside -7..7 in {out} cases")
        ck.check(asym == 0, f"{NAMES[mod]}: LLR symmetry in v broken in {asym} cases")
        ck.check(linear == 0, f"{NAMES[mod]}: distance difference not (b - a)(2 v - a - b) in {linear} cases")

    # bit labels against the reference transmitter's mapping
    for mod, nbits in ((demap.MOD_QPSK, 1), (demap.MOD_16QAM, 2), (demap.MOD_64QAM, 3)):
        step = demap.AXIS[mod][0]
        wrong = 0
        for code in range(1 << nbits):
            bits = [(code >> (nbits - 1 - k)) & 1 for k in range(nbits)]
            level = int(mapping.axis_levels(np.array([bits]))[0])
            wrong += demap.axis_bits(level, mod) != bits
            hard = [int(demap.llr(level * step, k, mod, 12, 1) < 0) for k in range(nbits)]
            wrong += hard != bits
        ck.check(wrong == 0, f"{NAMES[mod]}: {wrong} labels differ from the transmitter's mapping")


def punctured_stream(rng, rate, steps):
    x = rng.integers(0, 2, steps)
    y = rng.integers(0, 2, steps)
    mx, my = MASKS[rate]
    period = len(mx)
    bits = []
    for t in range(steps):
        if mx[t % period] == "1":
            bits.append(x[t])
        if my[t % period] == "1":
            bits.append(y[t])
    return x, y, bits


def dqpsk_rules(ck, rng):
    # the map of the model's transmitter reduces to twice the product
    wrong = 0
    for _ in range(2000):
        i, q, pi, pq = (int(v) for v in rng.integers(-127, 128, 4))
        zi, zq = i * pi + q * pq, q * pi - i * pq
        wrong += demap.dqpsk_differences(i, q, pi, pq, PHASE_MAP) != (2 * zi, 2 * zq)
    ck.check(wrong == 0, f"DQPSK differences with the map (1, 7, 3, 5) differ in {wrong} cases")

    # any map of odd steps against max-log over the four rotated candidates
    wrong = 0
    for _ in range(2000):
        phase_map = [int(v) for v in rng.permutation([1, 3, 5, 7])]
        i, q, pi, pq = (int(v) for v in rng.integers(-127, 128, 4))
        z = complex(i, q) * complex(pi, -pq)
        u = [np.sqrt(2) * (z * np.exp(-1j * np.pi / 4 * e)).real for e in phase_map]
        want = (max(u[0], u[1]) - max(u[2], u[3]), max(u[0], u[2]) - max(u[1], u[3]))
        got = demap.dqpsk_differences(i, q, pi, pq, phase_map)
        wrong += any(abs(g - w) > 1e-6 * (1 + abs(w)) for g, w in zip(got, want))
    ck.check(wrong == 0, f"DQPSK differences against max-log over the map differ in {wrong} cases")


def chain(ck, rng, modulation, rate, qam64_delays=None):
    """Coded bits through the transmitter's bit interleaver, noiseless cells, back to steps."""
    m = demap.BITS[modulation]
    period_bits = len(demap.PUNCTURE[rate].split())
    steps_per_period = int(demap.PUNCTURE[rate].split()[-1][1])
    cells = 5 * 96 * DQPSK_SEGMENTS[1] if modulation == demap.MOD_DQPSK else 600
    periods = cells * m // period_bits + 2
    x, y, bits = punctured_stream(rng, rate, periods * steps_per_period)
    coded = np.array(bits[:cells * m]).reshape(cells, m)
    model = demap.Demap(3)
    if qam64_delays is not None:
        for b, d in enumerate(qam64_delays):
            ck.check(model.table(1, demap.TABLE_QAM64_DELAY, b, d) == (0, None), "table write refused")
    delays = demap.transmit_delays(modulation, model.qam64)
    sent = mapping.delay_columns(coded, delays)
    reference = 0
    if modulation == demap.MOD_DQPSK:
        # the transmitter's differential cells on the grid of doc/chest.rst
        for k, e in enumerate(PHASE_MAP):
            model.table(1, demap.TABLE_DQPSK_MAP, k, e)
        model.set_param(0, 0, demap.MOD_QPSK, 0, DQPSK_SEGMENTS[0])
        reference = 96 * DQPSK_SEGMENTS[1]
        points, _ = mapping.dqpsk_modulate(mapping.map_cells(sent, "dqpsk"), reference)
        i = np.rint(90.5 * points.real).astype(int)
        q = np.rint(90.5 * points.imag).astype(int)
    else:
        step = demap.AXIS[modulation][0]
        i = mapping.axis_levels(sent[:, 0::2]).astype(int) * step
        q = mapping.axis_levels(sent[:, 1::2]).astype(int) * step
    model.set_param(0, 1, modulation, rate, DQPSK_SEGMENTS[1])
    # the stream starts at a frame start, bits of the first 120 cells leave as
    # erasures, and so do a DQPSK layer's first symbol's
    steps = []
    for n in range(cells):
        steps += model.cell(1, int(n == 0), 0, 1, int(i[n]), int(q[n]), 15)
    flat = [s[3:5] for s in steps]
    fill = (demap.LINE * m) // period_bits * steps_per_period
    # a DQPSK cell of the first symbol has no reference; once both of its
    # bits have left the lines every step is checked
    skip = (reference * m) // period_bits * steps_per_period
    if modulation == demap.MOD_DQPSK:
        blank = fill + ((reference - demap.LINE) * m) // period_bits * steps_per_period
        ck.check(model.ctx[1].base == 96 * DQPSK_SEGMENTS[0], "DQPSK base of layer B")
        ck.check(all(v == 0 for s in flat[:blank] for v in s), "DQPSK LLR within the first symbol")
    ck.check(all(s[0] == 1 and s[2] == 0 for s in steps), "layer or epoch of a step")
    ck.check(steps[0][1] == 1 and all(s[1] == 0 for s in steps[1:]), "frame_start placement")
    mx, my = MASKS[rate]
    wrong = 0
    got = flat[fill + skip:]
    for t, (g1, g2) in enumerate(got, skip):
        k = t % len(mx)
        want1 = (1 if x[t] == 0 else -1) if mx[k] == "1" else 0
        want2 = (1 if y[t] == 0 else -1) if my[k] == "1" else 0
        wrong += (np.sign(g1), np.sign(g2)) != (want1, want2)
    # CSI 15 is 1.5 dB above the average, where a noiseless point gives 6 or more
    ck.check(all(v == 0 or 6 <= abs(v) <= 7 for s in flat for v in s), "LLR values")
    ck.check(len(got) > 100 and wrong == 0,
             f"{NAMES[modulation]} rate {rate}: {wrong} of {len(got)} steps differ after the fill")
    # the first 120 cells leave erasures on every delayed branch
    if modulation == demap.MOD_QPSK and rate == 0:
        ck.check(all(g1 == 0 for g1, _ in flat[:fill]), "X of rate 1/2 within the fill is not an erasure")


def contexts(ck, rng):
    model = demap.Demap(3)
    model.set_param(0, 0, demap.MOD_QPSK, 2)
    model.set_param(1, 0, demap.MOD_QPSK, 4)
    # 64QAM with the cleared delay table (line total 720) cannot start
    model.set_param(0, 2, demap.MOD_64QAM, 0)
    ck.check(model.cell(0, 0, 0, 1, 32, 32, 12) == [], "waiting layer emitted a step")
    ck.check(model.cell(0, 1, 0, 0, 32, 32, 12) == [], "an invalid frame start started a layer")
    ck.check(model.cell(2, 1, 0, 1, 32, 32, 12) == [], "64QAM layer started with a line total of 720")
    model.set_param(0, 2, demap.MOD_16QAM, 0)
    ck.check(model.cell(2, 1, 0, 1, 32, 32, 12) != [] and model.ctx[2].running,
             "16QAM layer did not start")
    model.restart(2)
    model.set_param(0, 2, demap.MOD_DQPSK, 0, 0)
    model.cell(2, 1, 0, 1, 32, 32, 12)
    ck.check(not model.ctx[2].running, "DQPSK layer without segments started")
    model.set_param(0, 0, demap.MOD_QPSK, 2, 8)
    model.set_param(0, 2, demap.MOD_DQPSK, 0, 6)
    model.cell(2, 1, 0, 1, 32, 32, 12)
    ck.check(not model.ctx[2].running, "DQPSK layer past the 13th segment started")
    model.set_param(0, 2, demap.MOD_DQPSK, 0, 5)
    model.cell(2, 1, 0, 1, 32, 32, 12)
    ck.check(model.ctx[2].running and (model.ctx[2].base, model.ctx[2].size) == (768, 480),
             "DQPSK layer C on segments 8 to 12")
    model.set_param(0, 0, demap.MOD_QPSK, 2, 7)
    model.cell(2, 1, 0, 1, 32, 32, 12)
    ck.check(model.ctx[2].base == 672 and model.ctx[2].count == 1,
             "a moved DQPSK span did not restart the layer")
    model.restart(2)
    model.set_param(0, 0, demap.MOD_QPSK, 2)
    out = model.cell(0, 1, 0, 1, 32, 32, 12)
    ck.check(out == [(0, 1, 0, 0, 2, True)], f"first cell of a layer: {out}")
    # b0 is still an erasure from the line, so Y2 is 0 and X3 carries b1
    out = model.cell(0, 0, 0, 1, 32, -32, 12)
    ck.check(out == [(0, 0, 0, 0, 0, True), (0, 0, 0, -2, 0, True)], f"second cell at rate 3/4: {out}")
    # a frame start with a new rate restarts the layer, the held bit dropped
    out = model.cell(0, 1, 1, 1, 32, 32, 12)
    ck.check(out == [(0, 1, 1, 0, 2, True)] and model.ctx[0].rate == 4 and model.ctx[0].count == 1,
             f"restart at a rate change: {out}")
    model.set_param(0, 0, demap.MOD_64QAM, 4)
    out = model.cell(0, 1, 0, 1, 32, 32, 12)
    ck.check(out == [(0, 1, 0, 0, 0, False)] and not model.ctx[0].running,
             f"a change to a modulation that cannot start, no stop and end marker: {out}")
    # an invalid frame start with new parameters stops a running layer with the marker
    model.set_param(1, 0, demap.MOD_QPSK, 2)
    model.cell(0, 1, 1, 1, 32, 32, 12)
    model.set_param(0, 0, demap.MOD_16QAM, 0)
    out = model.cell(0, 1, 0, 0, 32, 32, 12)
    ck.check(out == [(0, 1, 0, 0, 0, False)] and not model.ctx[0].running,
             f"an invalid frame start with a new set, no stop and end marker: {out}")
    ck.check(model.cell(0, 0, 0, 1, 32, 32, 12) == [], "a stopped layer emitted a step")
    ck.check(model.cell(5, 1, 0, 1, 32, 32, 12) == [], "cell of a layer above LAYERS")
    ck.check(model.table(1, demap.TABLE_QAM64_DELAY, 3, 121) == (1, None), "delay above 120 accepted")
    ck.check(model.table(1, demap.TABLE_QAM64_DELAY, 6, 1) == (1, None), "index 6 accepted")
    ck.check(model.table(1, demap.TABLE_DQPSK_MAP, 2, 0xF5) == (0, None), "DQPSK map write refused")
    ck.check(model.table(1, demap.TABLE_DQPSK_MAP, 2, 0xF3 - 1) == (1, None),
             "even DQPSK phase step accepted")
    ck.check(model.table(0, demap.TABLE_DQPSK_MAP, 2, 0) == (0, 5), "DQPSK map entry is 3 bits")
    model.dp_reset()
    ck.check(model.table(0, demap.TABLE_DQPSK_MAP, 2, 0) == (0, 5), "datapath reset cleared a table")
    model.full_reset()
    ck.check(model.table(0, demap.TABLE_DQPSK_MAP, 2, 0) == (0, 0), "full reset kept a table")


def cross_check(ck, name):
    folder = ck.out / "bench" / name
    run = subprocess.run([sys.executable, str(BENCH_GEN), "--test", name, "--out", str(folder)],
                         capture_output=True, text=True, timeout=120)
    if not ck.check(run.returncode == 0, f"{name}: zk_demap gen.py failed: {run.stdout[-800:]} {run.stderr[-500:]}"):
        return
    commands = [[int(v) for v in line.split()] for line in (folder / "input.txt").read_text().splitlines()]
    expected = [[int(v) for v in line.split()] for line in (folder / "expect.txt").read_text().splitlines()]
    problems = demap.compare_bench(commands, expected)
    ck.check(not problems, f"{name}: {len(problems)} differences, first {problems[:3]}")
    # the comparison must notice a single changed LLR
    changed = [row[:] for row in expected]
    row = next(r for r in changed if r[3] != 0)
    row[3] = -row[3]
    ck.check(len(demap.compare_bench(commands, changed)) == 1, f"{name}: a changed LLR went unnoticed")
    print(f"{name}: {len(expected)} steps compared, {len(problems)} differ")


def main():
    ck = Checker("test_bittrue_demap")
    rng = np.random.default_rng(11)
    soft_rules(ck)
    for rate in demap.RATES:
        chain(ck, rng, demap.MOD_QPSK, rate)
    chain(ck, rng, demap.MOD_16QAM, 2)
    chain(ck, rng, demap.MOD_64QAM, 4, qam64_delays=[0, 24, 48, 72, 96, 120])
    chain(ck, rng, demap.MOD_64QAM, 1, qam64_delays=[120, 0, 96, 24, 72, 48])
    dqpsk_rules(ck, rng)
    for rate in (0, 2, 4):
        chain(ck, rng, demap.MOD_DQPSK, rate)
    contexts(ck, rng)
    for name in CROSS_TESTS:
        cross_check(ck, name)
    ck.finish()


if __name__ == "__main__":
    main()
