#!/usr/bin/env python3
"""Carrier stimulus and expected results for the zk_pilot bench.

Symbols are built in the frequency domain with the ISDB-T pilot structure of
the model's tables, then given a common phase that drifts from symbol to
symbol, an integer carrier offset and window moves. The expected outputs come
from a bit-true model of doc/pilot.rst written here, and the model's estimates
are checked against the impairments that were applied."""

import argparse
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from zkmodel import tables as model_tables  # noqa: E402

ORDER = [11, 9, 7, 5, 3, 1, 0, 2, 4, 6, 8, 10, 12]
KIND_DATA, KIND_SP, KIND_CP, KIND_TMCC, KIND_AC, KIND_NULL = range(6)
CODE_NONE, CODE_TMCC, CODE_AC, CODE_CP = range(4)
MOD = {"dqpsk": 0, "qpsk": 1, "16qam": 2, "64qam": 3, "none": 7}
TABLE_POS, TABLE_REF = 1, 2
LOG2_MIN = 11
FRAME = 204

# test name: seed, mode, symbols, layers, offset, moves {symbol: move},
# frame (force symbol or None), cpe start and step in radians, first carrier
# (None for the whole band, else the pruning margin), impulse symbols, guard
# interval as N / G (8 unless given)
TESTS = {
    "mode1_coherent": dict(seed=1, mode=1, nsym=13, layers=[("qpsk", 13)], offset=0,
                           moves={4: 3, 7: -5}, frame=200, cpe=(0.7, 0.05)),
    "mode1_mixed": dict(seed=2, mode=1, nsym=12, layers=[("dqpsk", 1), ("64qam", 12)],
                        offset=0, moves={3: 2}, frame=None, cpe=(-1.2, -0.03)),
    "mode1_unknown": dict(seed=3, mode=1, nsym=12, layers=[], offset=0, moves={},
                          frame=None, cpe=(0.2, 0.02), tx_layers=[("dqpsk", 5), ("qpsk", 8)]),
    "mode1_offset_p6": dict(seed=4, mode=1, nsym=18, layers=[], offset=6, moves={},
                            frame=None, cpe=(0.4, 0.04), tx_layers=[("qpsk", 13)], guard=16),
    "mode1_offset_m20": dict(seed=5, mode=1, nsym=18, layers=[], offset=-20, moves={},
                             frame=None, cpe=(-0.4, 0.02), tx_layers=[("16qam", 13)], guard=32),
    "mode1_offset_p30": dict(seed=12, mode=1, nsym=18, layers=[], offset=30, moves={},
                             frame=None, cpe=(0.6, -0.03), tx_layers=[("qpsk", 13)], guard=16),
    "mode1_pruned": dict(seed=6, mode=1, nsym=12, layers=[("qpsk", 1), ("64qam", 12)], offset=0,
                         moves={5: 1}, frame=None, cpe=(1.0, 0.06), margin=20,
                         tolerance=500),
    "mode1_impulse": dict(seed=7, mode=1, nsym=14, layers=[("qpsk", 13)], offset=0, moves={},
                          frame=None, cpe=(0.3, 0.03), impulse=[4]),
    "mode2_mixed": dict(seed=8, mode=2, nsym=6, layers=[("dqpsk", 3), ("qpsk", 10)], offset=0,
                        moves={3: -7}, frame=100, cpe=(0.5, 0.02)),
    "mode3_coherent": dict(seed=9, mode=3, nsym=5, layers=[("64qam", 13)], offset=0,
                           moves={2: 11}, frame=None, cpe=(-0.9, 0.01)),
    "mode1_backpressure": dict(seed=10, mode=1, nsym=7, layers=[("qpsk", 13)], offset=0,
                               moves={3: 4}, frame=0, cpe=(0.1, 0.05), ready=30),
    "small_mode3_offset_p6": dict(seed=21, mode=3, nsym=16, layers=[], offset=6, moves={},
                                  frame=None, cpe=(0.3, 0.03), margin=40, small=True,
                                  tx_layers=[("qpsk", 13)], tolerance=500, guard=16),
    "small_mode1_mixed": dict(seed=22, mode=1, nsym=12, layers=[("dqpsk", 1), ("qpsk", 12)],
                              offset=0, moves={4: 2, 8: -3}, frame=None, cpe=(0.8, 0.05),
                              margin=63, small=True, tolerance=500),
    "small_mode2_coherent": dict(seed=23, mode=2, nsym=6, layers=[("16qam", 13)], offset=0,
                                 moves={2: 1}, frame=10, cpe=(-0.6, 0.02), margin=0, small=True,
                                 tolerance=500),
    # GI lock low for a few clocks between symbols 13 and 14, both locks found again
    "mode1_gi_loss": dict(seed=13, mode=1, nsym=30, layers=[("qpsk", 13)], offset=0, moves={},
                          frame=200, cpe=(0.3, 0.03), gi_loss=14),
    # the transmitted index one ahead from symbol 12 to 17, so the SP phase leaves the forced
    # index and SP lock falls through its hysteresis, then an offset of +3 from symbol 24 that
    # drops the offset lock through its own until the offset is reported and removed
    "mode1_lock_hysteresis": dict(seed=16, mode=1, nsym=64, layers=[("qpsk", 13)], offset=0,
                                  moves={}, frame=120, cpe=(0.2, 0.03), sp_jump=12,
                                  offset_step=(24, 3), guard=4),
    # the first half of symbol 5's predecessor sent again and cut short by symbol 5, both locks
    # found afterwards
    "mode1_abandon": dict(seed=18, mode=1, nsym=16, layers=[("qpsk", 13)], offset=0, moves={},
                          frame=None, cpe=(-0.5, 0.04), abandon=5),
    # three layers, B with the segment count 15, which holds no segment, so C follows A
    "mode1_three_layers": dict(seed=19, mode=1, nsym=14, layers=[("dqpsk", 1), ("16qam", 15),
                                                                 ("qpsk", 12)],
                               offset=0, moves={6: 2}, frame=198, cpe=(0.6, -0.02)),
    # frame positions loaded while running: the first names sequence number 40 as index 188,
    # which puts symbol 4 at 188 + 220 - 408 = 0, the second gives symbol 8 index 201 + 3 - 204
    # = 0, both frame starts with the SP phase kept
    "mode1_frame_load": dict(seed=20, mode=1, nsym=13, layers=[("qpsk", 13)], offset=0,
                             moves={}, frame=100, cpe=(0.3, 0.02),
                             loads={4: (40, 188), 8: (5, 201)}),
    # a table write waiting for its RAM when the datapath leaves reset, refused
    "mode1_write_release": dict(seed=17, mode=1, nsym=6, layers=[("qpsk", 13)], offset=0,
                                moves={}, frame=30, cpe=(0.4, 0.02)),
    "mode1_dp_reset": dict(seed=11, mode=1, nsym=8, layers=[("qpsk", 13)], offset=0, moves={},
                           frame=None, cpe=(0.1, 0.02), dp_reset=4),
    # each reset while a symbol's cells flow, once the outputs before it have left
    "mode1_dp_reset_traffic": dict(seed=14, mode=1, nsym=8, layers=[("qpsk", 13)], offset=0,
                                   moves={}, frame=None, cpe=(-0.3, 0.03), reset_traffic=(4, -3)),
    "mode1_rst_traffic": dict(seed=15, mode=1, nsym=8, layers=[("dqpsk", 1), ("16qam", 12)],
                              offset=0, moves={}, frame=None, cpe=(0.5, -0.02),
                              reset_traffic=(4, -4)),
}

# The carrier range changes at the symbols of ranges (margin, or None for the whole
# band), and an abandoned symbol comes after a run of measured symbols. Both carry
# the phase check of the output (write_phase_bound).
TESTS.update({
    "mode1_range_switch": dict(seed=24, mode=1, nsym=22, layers=[("64qam", 1), ("qpsk", 12)],
                               offset=0, moves={}, frame=None, cpe=(0.9, 0.06),
                               ranges={8: 20, 15: None}, tolerance=500, phase_check=True),
    "mode1_abandon_phase": dict(seed=25, mode=1, nsym=16, layers=[("qpsk", 13)], offset=0,
                                moves={}, frame=None, cpe=(-0.4, 0.06), abandon=9,
                                phase_check=True),
})

# every offset of the search, each after a GI loss and over the five symbols up to its first
# decision, in mode 1 at each guard interval
for _guard, _seed, _tx in ((4, 24, "16qam"), (8, 25, "qpsk"), (16, 26, "16qam"),
                           (32, 27, "64qam")):
    TESTS[f"mode1_offsets_gi{_guard}"] = dict(
        seed=_seed, mode=1, nsym=5 * 65, layers=[], offset=0, moves={}, frame=None,
        cpe=(0.5, 0.03), tx_layers=[(_tx, 13)], guard=_guard, sweep=list(range(-32, 33)))

# part of the search in modes 2 and 3 and in the small build, with the turns per symbol
# of a quarter and an eighth of a cycle among them
TESTS.update({
    "mode2_offsets_gi8": dict(seed=28, mode=2, nsym=5 * 8, layers=[], offset=0, moves={},
                              frame=None, cpe=(-0.3, 0.02), tx_layers=[("dqpsk", 2), ("qpsk", 11)],
                              guard=8, sweep=[-32, -25, -13, -2, 0, 3, 17, 30]),
    "mode3_offsets_gi16": dict(seed=29, mode=3, nsym=5 * 6, layers=[], offset=0, moves={},
                               frame=None, cpe=(0.7, -0.02), tx_layers=[("64qam", 13)],
                               guard=16, sweep=[-31, -12, -4, 4, 10, 28]),
    "mode3_offsets_gi32": dict(seed=30, mode=3, nsym=5 * 6, layers=[], offset=0, moves={},
                               frame=None, cpe=(0.1, 0.03), tx_layers=[("16qam", 13)],
                               guard=32, sweep=[-30, -8, -3, 5, 16, 32]),
    "small_mode3_offsets_gi8": dict(seed=32, mode=3, nsym=5 * 6, layers=[], offset=0, moves={},
                                    frame=None, cpe=(-0.6, 0.02), margin=40, small=True,
                                    tx_layers=[("16qam", 13)], tolerance=500, guard=8,
                                    sweep=[-29, -10, -2, 6, 13, 32]),
    "small_mode2_offsets_gi4": dict(seed=36, mode=2, nsym=5 * 8, layers=[], offset=0, moves={},
                                    frame=None, cpe=(0.4, -0.02), margin=0, small=True,
                                    tx_layers=[("16qam", 13)], tolerance=500, guard=4,
                                    sweep=[-31, -18, -7, -1, 2, 11, 24, 29]),
})

# every offset of the search in the small build's mode-1 range, the center segment and a margin
# of 63 carriers (none at GI 1/32), with a differential center segment at GI 1/8
for _guard, _seed, _tx, _margin in ((4, 31, [("qpsk", 1), ("16qam", 12)], 63),
                                    (8, 33, [("dqpsk", 1), ("16qam", 12)], 63),
                                    (16, 34, [("64qam", 13)], 63),
                                    (32, 35, [("qpsk", 1), ("64qam", 12)], 0)):
    TESTS[f"small_mode1_offsets_gi{_guard}"] = dict(
        seed=_seed, mode=1, nsym=5 * 65, layers=[], offset=0, moves={}, frame=None,
        cpe=(0.2, 0.03), margin=_margin, small=True, tx_layers=_tx, tolerance=500, guard=_guard,
        sweep=list(range(-32, 33)))

# One coherent segment beside twelve differential ones, at either end of the layer order and
# with the layout unknown. The SP search starts with the symbol that sets the offset lock, so
# sp_within = 2 asks for SP lock on the second symbol after it, the earliest possible, and it
# must then hold to the end. With the layout unknown, first = 58 puts the offset lock on SP
# phase 2, so the lock falls on SP phase 0, where candidate 0 has the fewest positions.
TESTS.update({
    "mode1_dqpsk12_qpsk1": dict(seed=37, mode=1, nsym=16, layers=[("dqpsk", 12), ("qpsk", 1)],
                                offset=0, moves={}, frame=None, cpe=(0.3, 0.02), guard=32,
                                sp_within=2),
    "mode1_qpsk1_dqpsk12": dict(seed=38, mode=1, nsym=16, layers=[("qpsk", 1), ("dqpsk", 12)],
                                offset=0, moves={}, frame=None, cpe=(-0.5, 0.03), guard=32,
                                sp_within=2),
    "mode1_unknown_qpsk1": dict(seed=39, mode=1, nsym=20, layers=[], offset=0, moves={},
                                frame=None, cpe=(0.6, -0.02), guard=32,
                                tx_layers=[("dqpsk", 12), ("qpsk", 1)], first=58, sp_within=2),
    "small_mode1_dqpsk_margin": dict(seed=40, mode=1, nsym=16, layers=[("qpsk", 1), ("dqpsk", 12)],
                                     offset=0, moves={}, frame=None, cpe=(0.4, 0.02), margin=63,
                                     small=True, tolerance=500, guard=32, sp_within=2),
})

# The SP search with the layouts unknown, where the power counts every position free in both
# layouts. Thirteen differential segments at a C/N of 13 dB carry no SP, so the SP lock must
# never rise. One coherent segment on a clean signal must give the SP phase in every symbol and
# hold the lock at a hysteresis count of 1.
TESTS.update({
    "mode1_dqpsk13_noise": dict(seed=41, mode=1, nsym=600, layers=[], offset=0, moves={},
                                frame=None, cpe=(0.2, 0.02), guard=32, cn=13.0, tolerance=2000,
                                tx_layers=[("dqpsk", 13)], no_sp_lock=True),
    "mode1_unknown_clean": dict(seed=42, mode=1, nsym=24, layers=[], offset=0, moves={},
                                frame=None, cpe=(-0.3, 0.02), guard=32, noise=0.0,
                                tx_layers=[("dqpsk", 12), ("qpsk", 1)], hyst_sp=1,
                                sp_within=2, sp_every=True),
    "small_mode1_dqpsk_noise": dict(seed=48, mode=1, nsym=600, layers=[], offset=0, moves={},
                                    frame=None, cpe=(0.5, -0.02), margin=63, small=True,
                                    guard=32, cn=13.0, tolerance=4000,
                                    tx_layers=[("dqpsk", 13)], no_sp_lock=True),
    "small_mode1_unknown_qpsk": dict(seed=44, mode=1, nsym=24, layers=[], offset=0, moves={},
                                     frame=None, cpe=(0.1, 0.03), margin=63, small=True,
                                     tolerance=500, guard=32, noise=0.0,
                                     tx_layers=[("qpsk", 1), ("dqpsk", 12)], hyst_sp=1,
                                     sp_within=2, sp_every=True),
    # the SPs only in the 32-carrier margin, where candidate 0 has the fewest positions
    "small_mode1_margin_sp": dict(seed=45, mode=1, nsym=24, layers=[], offset=0, moves={},
                                  frame=None, cpe=(-0.2, 0.02), margin=32, small=True,
                                  tolerance=500, guard=32, noise=0.0,
                                  tx_layers=[("dqpsk", 1), ("qpsk", 12)], hyst_sp=1,
                                  sp_within=2, sp_every=True),
})

SWEEP_SYMBOLS = 5

# weight in the offset metric of a position that is a pilot in both layouts
FIXED_WEIGHT = 4

# tolerance of the drift estimate against the applied step, in 2^-16 cycles
DRIFT_TOLERANCE = 160

# noise of the checked phase step and the rounding of theta to 13 bits, 2^-16 cycles
PHASE_NOISE = 330


def sat16(v):
    return int(min(max(v, -32768), 32767))


def twiddle(u):
    u &= 8191
    o, r = u >> 10, u & 1023
    i = r if o % 2 == 0 else 1024 - r
    c = math.floor(16384 * math.cos(2 * math.pi * i / 8192) + 0.5)
    s = math.floor(16384 * math.sin(2 * math.pi * i / 8192) + 0.5)
    cs = {0: (c, s), 1: (s, c), 2: (-s, c), 3: (-c, s), 4: (-c, -s), 5: (-s, -c), 6: (s, -c),
          7: (c, -s)}[o]
    return cs[0], -cs[1]


def rotate(z, w):
    re = z[0] * w[0] - z[1] * w[1]
    im = z[0] * w[1] + z[1] * w[0]
    return sat16((re + 8192) >> 14), sat16((im + 8192) >> 14)


ATAN = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0]


def cordic(re, im):
    if re < 0:
        x, y, z = -re, -im, 32768
    else:
        x, y, z = re, im, 0
    for i in range(16):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        z &= 0xFFFF
    return z


def offset_terms(qr, qi):
    """Axis and cross terms of a symbol product for the offset metric."""
    smaller = min(abs(qr), abs(qi))
    return abs(qr) - abs(qi), smaller if (qr < 0) == (qi < 0) else -smaller


def signed16(v):
    v &= 0xFFFF
    return v - 65536 if v & 0x8000 else v


class Geometry:
    def __init__(self, mode):
        self.mode = mode
        self.mu = mode - 1
        self.S = 108 << self.mu
        self.K = 13 * self.S + 1
        self.n = LOG2_MIN + self.mu
        self.N = 1 << self.n
        self.W = (self.S + 15) // 16
        self.wi = model_tables.pilot_reference(mode)
        self.codes = {}
        for coherent in (True, False):
            for s in range(13):
                pos = model_tables.pilot_positions(mode, s, coherent)
                codes = np.zeros(self.S, np.int64)
                codes[pos["tmcc"]] = CODE_TMCC
                codes[pos["ac1"] + pos["ac2"]] = CODE_AC
                codes[pos["cp"]] = CODE_CP
                self.codes[(coherent, s)] = codes
        # per band carrier: segment, k and both codes
        self.segment = np.zeros(self.K, np.int64)
        self.k = np.zeros(self.K, np.int64)
        self.coh = np.zeros(self.K, np.int64)
        self.dif = np.zeros(self.K, np.int64)
        for p in range(13):
            s = ORDER[p]
            sl = slice(p * self.S, (p + 1) * self.S)
            self.segment[sl] = s
            self.k[sl] = np.arange(self.S)
            self.coh[sl] = self.codes[(True, s)]
            self.dif[sl] = self.codes[(False, s)]
        self.segment[self.K - 1] = 12
        self.edge = np.zeros(self.K, bool)
        self.edge[self.K - 1] = True
        self.union = self.edge | (self.coh != 0) | (self.dif != 0)
        self.fixed = self.edge | ((self.coh != 0) & (self.dif != 0))

    def table_writes(self):
        out = []
        for mu in range(3):
            g = self if mu == self.mu else None
            if g is None:
                continue
            for d, coherent in ((0, True), (1, False)):
                for s in range(13):
                    codes = self.codes[(coherent, s)]
                    for e in range(self.W):
                        word = 0
                        for j in range(16):
                            k = 16 * e + j
                            if k < self.S:
                                word |= int(codes[k]) << (2 * j)
                        out.append((TABLE_POS, 4096 * mu + 2048 * d + 128 * s + e, word))
            for c in range(self.K):
                out.append((TABLE_REF, 8192 * mu + c, int(self.wi[c])))
        return out


def segment_info(layers):
    """layer, known, differential per segment from the parameter copy"""
    info = []
    bounds = []
    total = 0
    for mod, count in layers:
        total += 0 if count == 15 else count
        bounds.append((total, mod))
    for s in range(13):
        layer, mod = 3, "none"
        for index, (bound, m) in enumerate(bounds):
            if s < bound:
                layer, mod = index, m
                break
        known = layer != 3 and mod in ("dqpsk", "qpsk", "16qam", "64qam")
        info.append((layer, known, mod == "dqpsk"))
    return info


def sp_decide(power, counted, unknown):
    """j* and whether it is a decision: each power is scaled by the counts of
    the other three candidates, and the largest must lead the second, with a
    position of unknown layout counted by four times the spread of the rest
    and by 1/32 of the second."""
    scaled = [power[j] * math.prod(counted[i] for i in range(4) if i != j) for j in range(4)]
    order = sorted(range(4), key=lambda j: (-scaled[j], j))
    best, second, least = scaled[order[0]], scaled[order[1]], scaled[order[3]]
    found = best > second
    if unknown:
        found = found and best - second > 4 * (second - least) and best - second > second // 32
    return order[0], found


class Pilot:
    """Bit-true model of doc/pilot.rst."""

    def __init__(self, geometry, layers, frame_valid, hyst_offset=4, hyst_sp=4):
        self.g = geometry
        self.layers_in = layers
        self.frame_valid = frame_valid
        self.hyst_offset = max(hyst_offset, 1)
        self.hyst_sp = max(hyst_sp, 1)
        self.reset()

    def reset(self):
        self.M = 0
        self.prev = None
        self.locked = False
        self.theta = 0
        self.offset_lock = False
        self.offset_agree = 0
        self.offset_fail = 0
        self.settle = 0
        self.count = 0
        self.metric = [0] * 65
        self.metric_cross = [0] * 65
        self.sp_lock = False
        self.sp_agree = 0
        self.sp_fail = 0
        self.sp_prev = None
        self.seq = 0
        self.symbol = 0
        self.info = segment_info([])
        self.force = None
        self.load = None

    def gi_loss(self):
        self.prev = None
        self.locked = False
        self.offset_lock = False
        self.offset_agree = 0
        self.offset_fail = 0
        self.settle = 0
        self.count = 0
        self.sp_lock = False
        self.sp_agree = 0
        self.sp_fail = 0
        self.sp_prev = None

    def abandon(self, c0, values, move, impulse):
        """A symbol cut short by the next symbol_start."""
        g = self.g
        self.M = (self.M + move) % g.N
        r = ((c0 - 13 * g.S // 2) * self.M) % g.N
        usable = self.prev is not None and self.prev["c0"] == c0
        prev_impulse = self.prev["impulse"] if self.prev else False
        if usable and not impulse and not prev_impulse and self.settle == 0:
            if self.count == 0:
                self.metric = [0] * 65
                self.metric_cross = [0] * 65
            for idx, z in enumerate(values):
                c = c0 + idx
                yr, yi = rotate(z, twiddle(r << (13 - g.n)))
                r = (r + self.M) % g.N
                xr, xi = self.prev["y"][idx]
                m, cross = offset_terms((yr * xr + yi * xi) >> 16, (yi * xr - yr * xi) >> 16)
                for i in range(65):
                    x = c - (i - 32)
                    if 0 <= x < g.K and g.union[x]:
                        weight = FIXED_WEIGHT if g.fixed[x] else 1
                        self.metric[i] += weight * m
                        self.metric_cross[i] += weight * cross
        # the bank holds the partial symbol, so the next one has no usable predecessor
        self.prev = None

    def run(self, c0, values, move, impulse, exp):
        g = self.g
        S, N, n = g.S, g.N, g.n
        c1 = g.K - 1 if c0 == 0 else 13 * S - 1 - c0
        assert len(values) == c1 - c0 + 1
        self.M = (self.M + move) % N
        f0 = c0 - 13 * S // 2
        r = (f0 * self.M) % N
        y = []
        for z in values:
            y.append(rotate(z, twiddle(r << (13 - n))))
            r = (r + self.M) % N
        usable = self.prev is not None and self.prev["c0"] == c0
        info = self.info
        if self.count == 0:
            self.metric = [0] * 65
            self.metric_cross = [0] * 65
        metric = self.metric
        metric_cross = self.metric_cross
        prev_impulse = self.prev["impulse"] if self.prev else False
        measure = usable and not impulse and not prev_impulse and self.settle == 0
        low = [0, 0]
        high = [0, 0]
        power = [0] * 4
        counted = [0] * 4
        unknown = False
        half = 13 * S // 2
        for idx, c in enumerate(range(c0, c1 + 1)):
            yr, yi = y[idx]
            _, known, dif = info[g.segment[c]]
            if known:
                sp_free = not dif and g.coh[c] == 0
            else:
                sp_free = g.coh[c] == 0 and g.dif[c] == 0
            if c % 12 in (0, 3, 6, 9) and sp_free and not g.edge[c]:
                power[(c % 12) // 3] += (yr * yr + yi * yi) >> 12
                counted[(c % 12) // 3] += 1
                unknown = unknown or not known
            if not usable:
                continue
            xr, xi = self.prev["y"][idx]
            pr = yr * xr + yi * xi
            pi = yi * xr - yr * xi
            qr, qi = pr >> 16, pi >> 16
            m, cross = offset_terms(qr, qi)
            for i in range(65 if measure else 0):
                x = c - (i - 32)
                if 0 <= x < g.K and g.union[x]:
                    weight = FIXED_WEIGHT if g.fixed[x] else 1
                    metric[i] += weight * m
                    metric_cross[i] += weight * cross
            if g.edge[c]:
                est = True
            else:
                _, known, dif = info[g.segment[c]]
                if known:
                    est = (g.dif[c] if dif else g.coh[c]) != 0
                else:
                    est = g.coh[c] != 0 and g.dif[c] != 0
            if est:
                sr, si = (-qr, -qi) if qr < 0 else (qr, qi)
                acc = high if c >= half else low
                acc[0] += sr
                acc[1] += si
        best = max(range(65), key=lambda i: (2 * abs(metric[i]) + 3 * abs(metric_cross[i]), -i))
        d_star = best - 32
        j_star, sp_found = sp_decide(power, counted, unknown)
        a_low = cordic(*low)
        a_high = cordic(*high)
        a_all = cordic(low[0] + high[0], low[1] + high[1])
        events = []
        decide = measure and self.count == 3
        if measure:
            self.count = (self.count + 1) % 4
        # offset
        settle_next = self.settle - 1 if self.settle else 0
        if decide:
            if not self.offset_lock:
                if d_star == 0:
                    self.offset_agree += 1
                    if self.offset_agree >= 2:
                        self.offset_lock, self.offset_agree, self.offset_fail = True, 0, 0
                else:
                    events.append(("offset", d_star))
                    self.offset_agree = 0
                    settle_next = 3
            elif d_star != 0:
                self.offset_fail += 1
                if self.offset_fail >= self.hyst_offset:
                    self.offset_lock, self.offset_fail, self.offset_agree = False, 0, 0
            else:
                self.offset_fail = 0
        self.settle = settle_next
        # symbol index
        if self.force is not None:
            base = self.force
            self.force = None
        elif self.frame_valid and self.load is not None:
            load_seq, load_index = self.load
            base = (load_index + ((self.seq - load_seq) % 256)) % FRAME
        else:
            base = 0 if self.symbol == FRAME - 1 else self.symbol + 1
        self.load = None
        # SP phase
        prev_known = self.sp_prev is not None and usable
        if not usable:
            self.sp_prev = None
        if not self.offset_lock:
            self.sp_lock, self.sp_agree, self.sp_fail, self.sp_prev = False, 0, 0, None
        elif not impulse:
            if not self.sp_lock:
                if sp_found and prev_known and j_star == (self.sp_prev + 1) % 4:
                    self.sp_agree += 1
                    if self.sp_agree >= 2:
                        self.sp_lock, self.sp_agree, self.sp_fail = True, 0, 0
                else:
                    self.sp_agree = 0
                self.sp_prev = j_star if sp_found else None
            elif j_star != base % 4:
                self.sp_fail += 1
                if self.sp_fail >= self.hyst_sp:
                    self.sp_lock, self.sp_fail, self.sp_agree = False, 0, 0
            elif sp_found:
                self.sp_fail = 0
        symbol = base
        if not self.frame_valid and not self.sp_lock and sp_found:
            symbol = base - base % 4 + j_star
        self.symbol = symbol
        seq = self.seq
        self.seq = (self.seq + 1) & 0xFF
        frame_start = self.frame_valid and symbol == 0
        if frame_start or not self.frame_valid:
            self.info = segment_info(self.layers_in)
        info = self.info
        if not self.locked:
            self.theta = 0
        elif measure:
            self.theta = (self.theta + a_all) & 0xFFFF
        drift = signed16(a_all)
        slope = signed16(a_high - a_low)
        if measure and self.offset_lock:
            events.append(("cfo", (drift * 256 + (1 << (n - 1))) >> n))
            shift = (6 if c0 == 0 else 10) - g.mu
            events.append(("sfo", min(max(-(slope << shift), -(1 << 23)), (1 << 23) - 1)))
        # output
        w = twiddle(((self.theta + 4) >> 3) & 8191)
        out = []
        tm = []
        for idx, c in enumerate(range(c0, c1 + 1)):
            o = rotate(y[idx], w)
            s = int(g.segment[c])
            layer, known, dif = info[s]
            code = int(g.dif[c] if dif else g.coh[c])
            if g.edge[c]:
                kind = KIND_CP
            elif not known:
                kind = KIND_NULL
            elif code in (1, 2, 3):
                kind = {1: KIND_TMCC, 2: KIND_AC, 3: KIND_CP}[code]
            elif not dif and g.k[c] % 12 == 3 * (symbol % 4):
                kind = KIND_SP
            else:
                kind = KIND_DATA
            if kind in (KIND_SP, KIND_CP, KIND_TMCC, KIND_AC) and g.wi[c]:
                o = (sat16(-o[0]), sat16(-o[1]))
            out.append(dict(re=o[0], im=o[1], start=int(c == c0), frame=int(frame_start and c == c0),
                            symbol=symbol, carrier=c, segment=s, kind=kind, layer=layer,
                            impulse=int(impulse), exp=exp))
            if not g.edge[c]:
                cc, cd = int(g.coh[c]), int(g.dif[c])
                if known:
                    send = kind in (KIND_TMCC, KIND_AC)
                    cc, cd = (0, cd) if dif else (cc, 0)
                else:
                    send = cc in (1, 2) or cd in (1, 2)
                if send:
                    tm.append(dict(re=o[0], im=o[1], carrier=c, segment=s, coh=cc, dif=cd,
                                   symbol=symbol, seq=seq, impulse=int(impulse), last=0))
        tm.append(dict(re=0, im=0, carrier=0, segment=0, coh=0, dif=0, symbol=symbol, seq=seq,
                       impulse=int(impulse), last=1))
        self.prev = dict(c0=c0, y=y, impulse=impulse)
        self.locked = True
        return dict(out=out, tm=tm, events=events, locks=(int(self.offset_lock), int(self.sp_lock)),
                    drift=drift, measure=measure, decide=decide, d_star=d_star, j_star=j_star,
                    sp_found=sp_found, symbol=symbol)


def transmit(g, rng, tx_layers, frame_symbol, prev_chain):
    """Transmitted carrier values of one symbol (complex, pilots 4/3)."""
    info = segment_info(tx_layers)
    x = np.zeros(g.K, np.complex128)
    qpsk = (rng.integers(0, 2, g.K) * 2 - 1 + 1j * (rng.integers(0, 2, g.K) * 2 - 1)) / math.sqrt(2)
    x[:] = qpsk
    tmcc_bit = int(rng.integers(0, 2))
    chain = {}
    for c in range(g.K):
        amp = 4.0 / 3.0 * (1 - 2 * int(g.wi[c]))
        if g.edge[c]:
            x[c] = amp
            continue
        _, known, dif = info[g.segment[c]]
        code = int(g.dif[c] if dif else g.coh[c])
        if code == CODE_CP:
            x[c] = amp
        elif code in (CODE_TMCC, CODE_AC):
            bit = tmcc_bit if code == CODE_TMCC else 1
            if frame_symbol == 0 or c not in prev_chain:
                b = int(g.wi[c])
            else:
                b = prev_chain[c] ^ bit
            chain[c] = b
            x[c] = 4.0 / 3.0 * (1 - 2 * b)
        elif not dif and g.k[c] % 12 == 3 * (frame_symbol % 4):
            x[c] = amp
    return x, chain


def carrier_range(g, margin):
    c0 = 0 if margin is None else 6 * g.S - margin
    return c0, g.K - 1 if c0 == 0 else 13 * g.S - 1 - c0


def write_phase_bound(out, cfg):
    """Bound of the pilot phase step between consecutive output symbols.

    The output phase moves by the applied step less the change of theta, which
    is the measured drift (within the drift tolerance of the step) or 0 where
    theta is held, plus the noise of the check."""
    step = abs(round(cfg["cpe"][1] * 65536 / (2 * math.pi)))
    bound = max(step, cfg.get("tolerance", DRIFT_TOLERANCE)) + PHASE_NOISE
    with open(out / "phase.txt", "w") as fh:
        fh.write(f"{bound} {cfg['nsym'] - 1}\n")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--test", required=True)
    ap.add_argument("--out", required=True)
    args = ap.parse_args()
    cfg = TESTS[args.test]
    out = pathlib.Path(args.out)
    rng = np.random.default_rng(cfg["seed"])
    global LOG2_MIN
    if cfg.get("small"):
        LOG2_MIN = 8
    g = Geometry(cfg["mode"])
    layers = cfg["layers"]
    tx_layers = cfg.get("tx_layers", layers)
    frame_valid = cfg["frame"] is not None
    margin = cfg.get("margin")
    c0 = 0 if margin is None else 6 * g.S - margin
    c1 = g.K - 1 if c0 == 0 else 13 * g.S - 1 - c0
    hyst_sp = cfg.get("hyst_sp", 4)
    model = Pilot(g, layers, frame_valid, hyst_sp=hyst_sp)
    # noise per component against data carriers of unit power
    noise = cfg.get("noise", 0.02)
    if "cn" in cfg:
        noise = math.sqrt(10 ** (-cfg["cn"] / 10) / 2)
    if frame_valid:
        model.force = cfg["frame"]
    dp_reset = cfg.get("dp_reset")
    # first transmitted symbol index in the frame: with forced timing the
    # force value, otherwise an arbitrary phase
    first = cfg["frame"] if frame_valid else cfg.get("first", 57)
    offset = cfg["offset"]
    correct_at = None
    sweep = cfg.get("sweep")
    if sweep is not None:
        assert cfg["nsym"] == SWEEP_SYMBOLS * len(sweep)
    # an offset of d carriers turns every carrier by d G / N cycles from one symbol to the next
    guard = cfg.get("guard", 8)
    turn = 0.0
    decisions = []
    inputs, fd, tm, events, locks = [], [], [], [], []
    chain = {}
    amplitude = 3000.0
    for sym in range(cfg["nsym"]):
        if sym in cfg.get("ranges", {}):
            c0, c1 = carrier_range(g, cfg["ranges"][sym])
        if dp_reset is not None and sym == dp_reset:
            # half a symbol, then the datapath reset in the middle of its input
            for c in range(c0, c0 + (c1 - c0) // 2):
                inputs.append(f"{c} 100 -100 {int(c == c0)} 0 0 0")
            inputs.append(f"-1 {len(fd)} {len(tm)} 0 0 0 0")
            model.reset()
            if frame_valid:
                model.force = cfg["frame"]
        reset_traffic = cfg.get("reset_traffic")
        if reset_traffic is not None and sym == reset_traffic[0]:
            # all but the last cell of a symbol, of which the bench sends only those before
            # the reset; -3 marks a datapath reset and -4 i_rst_n
            for c in range(c0, c1):
                inputs.append(f"{c} 100 -100 {int(c == c0)} 0 0 0")
            inputs.append(f"{reset_traffic[1]} {len(fd)} {len(tm)} 0 0 0 0")
            model.reset()
            if frame_valid:
                model.force = cfg["frame"]
        if sym == cfg.get("abandon"):
            # the first half of a symbol, ended by the next symbol_start
            half = [(sat16(round(v.real * amplitude)), sat16(round(v.imag * amplitude)))
                    for v in prev_y[c0:c0 + (c1 - c0) // 2]]
            for idx, (re, im) in enumerate(half):
                inputs.append(f"{c0 + idx} {re} {im} {int(idx == 0)} 0 0 0")
            model.abandon(c0, half, 0, False)
        if sym in cfg.get("loads", {}):
            # a frame position from zk_tmcc once the symbols before have left
            x, y = cfg["loads"][sym]
            inputs.append(f"-5 {len(fd)} {len(tm)} {x} 0 {y} 0")
            model.load = (x, y)
        if sym == cfg.get("gi_loss") or (sweep is not None and sym > 0
                                         and sym % SWEEP_SYMBOLS == 0):
            inputs.append(f"-2 {len(fd)} {len(tm)} 0 0 0 0")
            model.gi_loss()
        if sweep is not None:
            offset = sweep[sym // SWEEP_SYMBOLS]
        if sym == cfg.get("offset_step", (None,))[0]:
            offset = cfg["offset_step"][1]
        skipped = int("sp_jump" in cfg and 0 <= sym - cfg["sp_jump"] < 6)
        frame_symbol = (first + sym + skipped) % FRAME
        x, chain = transmit(g, rng, tx_layers, frame_symbol, chain)
        if correct_at is not None and sym >= correct_at:
            offset = 0
        shifted = np.zeros(g.K, np.complex128)
        for c in range(g.K):
            if 0 <= c - offset < g.K:
                shifted[c] = x[c - offset]
        phase = cfg["cpe"][0] + cfg["cpe"][1] * sym + turn
        turn += 2 * math.pi * offset / guard
        move = cfg["moves"].get(sym, 0)
        model_m = (model.M + move) % g.N
        f = np.arange(g.K) - 13 * g.S // 2
        y = shifted * np.exp(1j * phase) * np.exp(2j * np.pi * f * model_m / g.N)
        y += (rng.normal(size=g.K) + 1j * rng.normal(size=g.K)) * noise
        prev_y = y
        values = [(sat16(round(v.real * amplitude)), sat16(round(v.imag * amplitude)))
                  for v in y[c0:c1 + 1]]
        impulse = sym in cfg.get("impulse", [])
        exp = int(rng.integers(-4, 5))
        res = model.run(c0, values, move, impulse, exp)
        for idx, (re, im) in enumerate(values):
            inputs.append(f"{c0 + idx} {re} {im} {int(idx == 0)} {int(impulse)} {exp} {move}")
        fd += res["out"]
        tm += res["tm"]
        events += res["events"]
        locks.append(res["locks"])
        if cfg.get("sp_every") and (not res["sp_found"] or res["j_star"] != frame_symbol % 4):
            raise SystemExit(f"symbol {sym}: SP decision {res['j_star']} (found "
                             f"{res['sp_found']}), transmitted SP phase {frame_symbol % 4}")
        if res["decide"]:
            decisions.append((sym, offset, res["d_star"]))
        for kind, value in res["events"]:
            if kind == "offset" and sweep is not None:
                if value != offset:
                    raise SystemExit(f"symbol {sym}: model reported offset {value}, applied "
                                     f"{offset}")
            elif kind == "offset" and correct_at is None:
                if value != offset:
                    raise SystemExit(f"model found offset {value}, applied {offset}")
                correct_at = sym + 2
        # the model's drift against the applied step
        if res["measure"]:
            true = round(cfg["cpe"][1] * 65536 / (2 * math.pi))
            if offset == 0 and abs(res["drift"] - true) > cfg.get("tolerance", DRIFT_TOLERANCE):
                raise SystemExit(f"symbol {sym}: drift {res['drift']} against {true}")
    if cfg["offset"] != 0 and correct_at is None:
        raise SystemExit("no offset report")
    if cfg["offset"] != 0 and not locks[-1][0]:
        raise SystemExit("offset lock not reached after correction")
    if cfg["offset"] == 0 and cfg["nsym"] >= 9 and not locks[-1][0] and dp_reset is None \
            and sweep is None:
        raise SystemExit("offset lock not reached")
    coherent = any(m != "dqpsk" for m, _ in tx_layers)
    if coherent and cfg["nsym"] >= 11 and dp_reset is None and not cfg.get("impulse") \
            and cfg["offset"] == 0 and sweep is None and not locks[-1][1]:
        raise SystemExit(f"SP lock not reached: {locks}")

    if "sp_within" in cfg:
        offset_at = next((i for i, lock in enumerate(locks) if lock[0]), None)
        sp_at = next((i for i, lock in enumerate(locks) if lock[1]), None)
        if offset_at is None or sp_at is None or sp_at - offset_at > cfg["sp_within"] \
                or any(lock != (1, 1) for lock in locks[sp_at:]):
            raise SystemExit(f"SP lock not within {cfg['sp_within']} symbols of the offset lock "
                             f"and held: {locks}")

    if cfg.get("no_sp_lock") and any(lock[1] for lock in locks):
        raise SystemExit(f"SP lock without SPs: {locks}")

    if sweep is not None:
        # one decision per offset, on the last symbol of its run, equal to the offset
        expected = [(SWEEP_SYMBOLS * (i + 1) - 1, d, d) for i, d in enumerate(sweep)]
        if decisions != expected:
            wrong = [e for e in decisions if e[1] != e[2]]
            raise SystemExit(f"sweep decisions (symbol, applied, found): {wrong or decisions}")
        reports = [v for k, v in events if k == "offset"]
        if reports != [d for d in sweep if d != 0]:
            raise SystemExit(f"sweep reports {reports}")

    if "loads" in cfg:
        indices = [e["symbol"] for e in fd if e["start"]]
        assert all(indices[sym] == 0 for sym in cfg["loads"]), f"loaded indices {indices}"

    if "sp_jump" in cfg:
        jump, (step, _) = cfg["sp_jump"], cfg["offset_step"]
        assert locks[jump - 1] == (1, 1), f"not locked before the skipped symbol: {locks}"
        assert (1, 0) in locks[jump:step] and locks[step - 1] == (1, 1), \
            f"SP lock not lost and found again with the offset lock held: {locks}"
        assert (0, 0) in locks[step:] and correct_at is not None and locks[-1] == (1, 1), \
            f"offset lock not lost, reported and found again: {locks}"

    if "gi_loss" in cfg:
        loss = cfg["gi_loss"]
        if locks[loss - 1] != (1, 1) or locks[loss] != (0, 0) or locks[-1] != (1, 1):
            raise SystemExit(f"locks around the GI loss: {locks}")

    if cfg.get("phase_check"):
        write_phase_bound(out, cfg)

    # tables and config
    with open(out / "tables.txt", "w") as fh:
        writes = g.table_writes()
        fh.write(f"{len(writes)}\n")
        for t, i, d in writes:
            fh.write(f"{t} {i} {d}\n")
    params = [(MOD[m], n) for m, n in layers] + [(7, 0)] * (3 - len(layers))
    with open(out / "config.txt", "w") as fh:
        fh.write(f"{cfg['mode'] - 1} {int(frame_valid)} {cfg['frame'] or 0} "
                 + " ".join(f"{m} {n}" for m, n in params)
                 + f" {cfg.get('ready', 80)} {dp_reset if dp_reset is not None else -1}"
                 + f" {hyst_sp}\n")
    with open(out / "input.txt", "w") as fh:
        fh.write(f"{len(inputs)}\n")
        for line in inputs:
            fh.write(line + "\n")
    with open(out / "fd_expect.txt", "w") as fh:
        fh.write(f"{len(fd)}\n")
        for e in fd:
            fh.write(f"{e['re']} {e['im']} {e['start']} {e['frame']} {e['symbol']} {e['carrier']} "
                     f"{e['segment']} {e['kind']} {e['layer']} {e['impulse']} {e['exp']}\n")
    with open(out / "tm_expect.txt", "w") as fh:
        fh.write(f"{len(tm)}\n")
        for e in tm:
            fh.write(f"{e['re']} {e['im']} {e['carrier']} {e['segment']} {e['coh']} {e['dif']} "
                     f"{e['symbol']} {e['seq']} {e['impulse']} {e['last']}\n")
    with open(out / "events.txt", "w") as fh:
        fh.write(f"{len(events)}\n")
        for kind, value in events:
            fh.write(f"{ {'offset': 0, 'cfo': 1, 'sfo': 2}[kind] } {value}\n")
    with open(out / "locks.txt", "w") as fh:
        fh.write(f"{len(locks)}\n")
        for a, b in locks:
            fh.write(f"{a} {b}\n")
    print(f"{args.test}: {len(fd)} carriers, {len(tm)} TMCC items, {len(events)} events, "
          f"locks {locks}")

    # independent model of the chapter over the files just written
    from zkmodel.bittrue import pilot as bittrue_pilot
    differences, _ = bittrue_pilot.check_bench(out, LOG2_MIN)
    if differences:
        raise SystemExit("bit-true model disagrees:\n" + "\n".join(differences[:20]))


if __name__ == "__main__":
    main()
