"""Bit-true model of zk_chest (doc/chest.rst).

Symbols go in one at a time with their carriers, tags and block exponent. Each
symbol m releases the cells of symbol d = m - 3. A cell field that the chapter
leaves open is None, and a comparison must skip it.

Path selection is exact from the job to the report. The clock of a report is
not modelled: a job taken at the start of arrival m reports before the start
of arrival m + report_lag, so its filter shift serves from the output symbol
of that arrival on.
"""

import math
from dataclasses import dataclass, field

import numpy as np

from . import fft as bt_fft
from .fdi import coherent_group_mixed

LAG = 3
SEG_ORDER = [11, 9, 7, 5, 3, 1, 0, 2, 4, 6, 8, 10, 12]

KIND_DATA, KIND_SP, KIND_CP = 0, 1, 2
MOD_DQPSK, MOD_QPSK, MOD_16QAM, MOD_64QAM, MOD_NONE = 0, 1, 2, 3, 7
LAYER_NULL = 3
COHERENT_MODS = (MOD_QPSK, MOD_16QAM, MOD_64QAM)

# grid step G, largest level, mean grid power, scale N
GRID = {MOD_QPSK: (32, 1, 2048, math.sqrt(2)),
        MOD_16QAM: (32, 3, 10240, math.sqrt(10)),
        MOD_64QAM: (16, 7, 10752, math.sqrt(42))}

# CSI in steps of half a bit of log2 |H|^2 (1.5 dB)
CSI_AVERAGE = 14
# 4 CSI_AVERAGE + 2 for rounding, less 16 for the pilot's data-RAM scale (y = P / 2)
CSI_BASE_OFFSET = 4 * CSI_AVERAGE + 2 - 16
DQPSK_CSI = 12
# the reference follows the pilot level over about 2^CSI_REF_SHIFT symbols
CSI_REF_SHIFT = 5
CSI_REF_FRAC = 5
START_REFERENCE = (0, 0)
PATH_THRESHOLD_RESET = 3285
SHIFTS = 32
PHASES = 96


def floor_log2(value):
    return int(value).bit_length() - 1


def log8(value):
    """8 log2(value) from the leading one and the three bits below it, 0 for 0."""
    if value <= 0:
        return 0
    n = floor_log2(value)
    return 8 * n + shift(value, 3 - n) - 8


def update_reference(reference, power, count, exp):
    """Pilot reference (average level in 1/32 of lg, symbols averaged up to CSI_REF_SHIFT) after
    a symbol with pilot power sum power > 0 over count pilots."""
    average, seen = reference
    level = log8(power) - log8(count) + 16 * exp
    average += ((level << CSI_REF_FRAC) - average) >> seen
    return average, min(seen + 1, CSI_REF_SHIFT)


def csi_base(reference, exp):
    """CSI base of a data symbol of exponent exp from a pilot reference."""
    average, _ = reference
    return ((average + (1 << (CSI_REF_FRAC - 1))) >> CSI_REF_FRAC) - 16 * exp - CSI_BASE_OFFSET


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def clamp(value, low, high):
    return max(low, min(high, value))


def round_away(x):
    return int(math.floor(abs(x) + 0.5)) * (1 if x >= 0 else -1)


def shift(value, amount):
    return value << amount if amount >= 0 else value >> -amount


def sinc_taps(p):
    x = [p / 3 - (k - 3) for k in range(8)]
    g = [(math.sin(math.pi * v) / (math.pi * v) if v != 0 else 1.0) * (0.5 + 0.5 * math.cos(math.pi * v / 5))
         for v in x]
    total = sum(g)
    return [round_away(4096 * v / total) for v in g]


def filter_taps(variant, p):
    taps = [0] * 8
    if p == 0:
        taps[3] = 4096
        return taps
    lin = round_away(4096 * p / 3)
    if variant == 0:
        return sinc_taps(p)
    if variant == 1:
        taps[3], taps[4] = 4096 - lin, lin
    elif variant == 2:
        taps[2], taps[3] = -lin, 4096 + lin
    else:
        taps[3] = 4096
    return taps


def shifted_taps(taps, p, q):
    """Complex taps G(v, p, k, q) as (re, im) pairs."""
    out = []
    for k, f in enumerate(taps):
        m = ((p - 3 * (k - 3)) * q) % PHASES
        out.append((round_scaled(f, m, 0), round_scaled(f, m, 1)))
    return out


def round_scaled(f, m, part):
    angle = 2 * math.pi * m / PHASES
    value = math.cos(angle) if part == 0 else -math.sin(angle)
    # cosines and sines of 0, 1/2 and 1 are taken exactly
    for exact in (0.0, 0.5, -0.5, 1.0, -1.0):
        if abs(value - exact) < 1e-9:
            value = exact
    return round_away(f * value)


TAPS = {(v, p): filter_taps(v, p) for v in range(4) for p in range(3)}
SHIFTED = {(v, p, q): shifted_taps(TAPS[(v, p)], p, q)
           for v in range(4) for p in range(3) for q in range(SHIFTS)}
RECIP = [round_away(65536 / (1 + (f + 0.5) / 128)) for f in range(128)]
KQ = {m: round_away(64 * 8 * g[3] * g[0] / 3) for m, g in GRID.items()}


def geometry(mode):
    mu = mode - 1
    return 108 << mu, 96 << mu, mu


def equalize(y_re, y_im, h_re, h_im, modulation, base):
    """Coherent cell (i, q, csi) before the impulse and valid rules. base is the symbol's CSI
    base, None when no pilot reference exists."""
    u = h_re * h_re + h_im * h_im
    if u == 0:
        return 0, 0, 0
    z_re = y_re * h_re + y_im * h_im
    z_im = y_im * h_re - y_re * h_im
    n = floor_log2(u)
    f = shift(u, 7 - n) - 128
    w = (RECIP[f] * KQ[modulation] + (1 << 14)) >> 15
    i = clamp((z_re * w + (1 << (n + 6))) >> (n + 7), -127, 127)
    q = clamp((z_im * w + (1 << (n + 6))) >> (n + 7), -127, 127)
    csi = None if base is None else clamp((log8(u) - base) >> 2, 0, 15)
    return i, q, csi


def differential(value, t):
    if t > 0:
        return clamp((value + (1 << (t - 1))) >> t, -127, 127)
    return clamp(value << -t, -127, 127)


@dataclass
class Carrier:
    c: int
    re: int
    im: int
    kind: int
    segment: int
    layer: int


@dataclass
class Cell:
    symbol_start: int
    frame_start: int
    symbol: int
    carrier: int
    segment: int
    layer: int
    epoch: int
    impulse: int
    valid: int
    i: object
    q: object
    csi: object


@dataclass
class Held:
    c0: int
    c1: int
    exp: int
    symbol: int
    frame_start: int
    epoch: int
    impulse: int
    valid: int
    mods: list
    carriers: dict
    y: dict = field(default_factory=dict)
    pilot: dict = field(default_factory=dict)
    coherent: dict = field(default_factory=dict)
    power: dict = field(default_factory=dict)
    clear: object = None
    reference: object = None
    partial: bool = False
    mixed: bool = False


class Chest:
    def __init__(self, mode, param_sets, gi=0, threshold=PATH_THRESHOLD_RESET, small=False,
                 report_lag=1, path_selection=True, groups=None):
        """param_sets[epoch & 1] is the list of the three layers' modulation codes and
        groups[epoch & 1], when given, the partial flag and the three segment counts, which
        decide whether the coherent group mixes modulations; without it no group is mixed.
        gi is the zk_gi_e code on i_gi and threshold the PATH_THRESHOLD value."""
        self.mode = mode
        self.S, self.nc, self.mu = geometry(mode)
        self.param_sets = param_sets
        self.groups = groups
        self.gi = gi
        self.threshold = threshold
        self.small = small
        self.size = 1 << ((8 if small else 11) + mode - 1)
        self.report_lag = report_lag
        self.path_selection = path_selection
        self.reset()

    def reset(self):
        self.held = []
        self.arrived = 0
        self.q = 0
        self.due = None
        self.pending = None
        self.jobs = []
        self.reports = []

    def carrier_range(self, c0):
        return (c0, 13 * self.S) if c0 == 0 else (c0, 13 * self.S - 1 - c0)

    def symbol(self, carriers, exp):
        """One symbol of carriers in increasing c, first one carrying the tag fields."""
        first = carriers[0]
        c0, c1 = self.carrier_range(first["c"])
        assert [x["c"] for x in carriers] == list(range(c0, c1 + 1)), "carriers not contiguous"
        mods = list(self.param_sets[first["epoch"] & 1])
        sym = Held(c0, c1, exp, first["symbol"], first["frame_start"], first["epoch"],
                   first["impulse"], first["valid"], mods,
                   {x["c"]: Carrier(x["c"], x["re"], x["im"], x["kind"], x["segment"], x["layer"])
                    for x in carriers})
        if self.groups is not None:
            partial, segments = self.groups[first["epoch"] & 1]
            sym.partial = bool(partial)
            sym.mixed = coherent_group_mixed(list(zip(mods, segments)), sym.partial)

        # storage
        for c, car in sym.carriers.items():
            # MOD_NONE is taken as not coherent, so its cells get the differential scaling
            sym.coherent[c] = car.layer != LAYER_NULL and mods[car.layer] in COHERENT_MODS
            sym.y[c] = (sat((car.re + 16) >> 5, 11), sat((car.im + 16) >> 5, 11))
            if sym.coherent[c] and car.kind in (KIND_SP, KIND_CP) and c % 12 == 3 * (sym.symbol % 4):
                sym.pilot[c // 3] = (sat((car.re + 8) >> 4, 12), sat((car.im + 8) >> 4, 12))
            if car.kind == KIND_DATA:
                yr, yi = sym.y[c]
                sym.power[car.segment] = sym.power.get(car.segment, 0) + yr * yr + yi * yi

        # newest segment powers of a symbol without the impulse flag
        previous = self.held[-1].clear if self.held else None
        sym.clear = previous if sym.impulse else (sym.power, sym.exp)

        # pilot reference of the CSI: power of the pilot observations in the data-RAM scale
        pilot_power = sum(sym.y[3 * j][0] ** 2 + sym.y[3 * j][1] ** 2 for j in sym.pilot)
        previous = self.held[-1].reference if self.held else START_REFERENCE
        fresh = not sym.impulse and pilot_power > 0
        sym.reference = update_reference(previous, pilot_power, len(sym.pilot), sym.exp) \
            if fresh else previous

        self.held.append(sym)
        self.arrived += 1
        if len(self.held) > 8:
            self.held.pop(0)

        # a report due by this start sets q before the job and the cells
        arrival = self.arrived - 1
        if self.due is not None and arrival >= self.due:
            if self.pending is not None:
                self.q = self.pending["q"]
                self.pending["arrival"] = arrival
                self.reports.append(self.pending)
            self.due = self.pending = None
        if self.arrived <= LAG:
            return []
        d_sym = self.past(LAG)
        if self.path_selection and self.due is None and d_sym.valid and self.arrived > 2 * LAG \
                and self.stored_before(self.past(0)):
            self.take_job(arrival)
        return self.output()

    def stored_before(self, newest):
        """The three symbols before the newest stored pilots over its whole range."""
        return all(self.past(back) is not None and self.past(back).pilot
                   and self.past(back).c0 <= newest.c0 for back in range(1, 4))

    def present(self, j, newest):
        if not (newest.c0 <= 3 * j <= newest.c1 and newest.coherent.get(3 * j, False)):
            return False
        # a column with neither pilot stored is absent
        a = (newest.symbol - j) % 4
        return any(src is not None and j in src.pilot for src in (self.past(a), self.past(a + 4)))

    def job_points(self):
        """Job of output symbol d while d + 3 is the newest: (M, re, im)."""
        d_sym, newest = self.past(LAG), self.past(0)
        if self.small:
            size, first, count = self.size // 4, 2 * self.S, self.S // 3
        elif newest.c0 == 0:
            size, first, count = self.size // 4, 0, 13 * self.S // 3 + 1
        else:
            size, first, count = self.size // 32, 2 * self.S, self.S // 3
        re = np.zeros(size, np.int64)
        im = np.zeros(size, np.int64)
        for k in range(min(count, size)):
            if self.present(first + k, newest):
                t = self.column_value(first + k, d_sym, newest)
                if t is None:
                    return size, None, None
                re[k], im[k] = t
        return size, re, im

    def take_job(self, arrival):
        size, re, im = self.job_points()
        if re is None:
            # a pilot the unit never stored makes the report, and q after it, open
            self.jobs.append(dict(arrival=arrival, symbol=self.past(LAG).symbol, size=size,
                                  report=None, open=True))
            self.due = arrival + self.report_lag
            self.pending = dict(q=None, first=None, last=None, job=arrival)
            return
        z_re, z_im, exponent = bt_fft.ifft_job(re, im)
        report = path_select(z_re, z_im, self.size, self.gi, self.threshold)
        self.jobs.append(dict(arrival=arrival, symbol=self.past(LAG).symbol, size=size, re=re,
                              im=im, z_re=z_re, z_im=z_im, exp=exponent, report=report))
        self.due = arrival + self.report_lag
        self.pending = None if report is None else dict(report, job=arrival)

    def past(self, back):
        """Symbol `back` arrivals before the newest, or None before the reset."""
        if back >= self.arrived or back >= len(self.held):
            return None
        return self.held[-1 - back]

    def column_value(self, j, d_sym, newest):
        a = (newest.symbol - j) % 4
        pl, pp = self.past(a), self.past(a + 4)
        wl, wp = 1 + a, 3 - a
        flag_l = pl.impulse if pl is not None else 0
        flag_p = pp.impulse if pp is not None else 0
        # a pilot the unit never stored is left out like an impulse pilot
        kept_l = pl is not None and j in pl.pilot
        kept_p = pp is not None and j in pp.pilot
        if kept_l != kept_p:
            flag_l, flag_p = int(not kept_l), int(not kept_p)
        if flag_l and not flag_p:
            wl, wp = 0, 4
        elif flag_p and not flag_l:
            wl, wp = 4, 0
        total = [0, 0]
        for weight, src in ((wl, pl), (wp, pp)):
            if weight == 0:
                continue
            # a pilot that was never received leaves the cell open
            if src is None or j not in src.pilot:
                return None
            s = clamp(src.exp - d_sym.exp, -15, 2)
            for k in range(2):
                total[k] += weight * shift(src.pilot[j][k], s)
        return total

    def output(self):
        d_sym = self.past(LAG)
        newest = self.past(0)
        valid = int(d_sym.valid and self.arrived > 2 * LAG)
        lo, hi = max(d_sym.c0, newest.c0), min(d_sym.c1, newest.c1)

        # columns present for d: inside the range of d + 3 and coherent there
        def present(j):
            return self.present(j, newest)

        # segments complete in the range of d
        complete = set()
        for pos, seg in enumerate(SEG_ORDER):
            if lo <= pos * self.S and (pos + 1) * self.S - 1 <= hi:
                complete.add(seg)
        if d_sym.c0 != 0:
            complete &= {0}

        column_cache = {}
        reference = self.past(1).reference
        base = None if reference is None else csi_base(reference, d_sym.exp)

        def column(j):
            if j not in column_cache:
                column_cache[j] = self.column_value(j, d_sym, newest)
            return column_cache[j]

        cells = []
        rank = {}
        for c in range(lo, hi + 1):
            car = d_sym.carriers[c]
            if car.kind != KIND_DATA or car.segment not in complete:
                continue
            r = rank.get(car.segment, 0)
            rank[car.segment] = r + 1
            yr, yi = d_sym.y[c]
            mod = d_sym.mods[car.layer] if car.layer != LAYER_NULL else MOD_NONE
            # a mixed coherent group takes the 64QAM scale, segment 0 under partial its own
            if d_sym.coherent[c] and d_sym.mixed and not (d_sym.partial and car.segment == 0):
                mod = MOD_64QAM
            i = q = csi = None
            if d_sym.coherent[c]:
                j0, p = c // 3, c % 3
                cols = [j0 - 3 + k for k in range(8)]
                pres = [present(j) for j in cols]
                if all(pres):
                    variant = 0
                elif pres[3] and pres[4]:
                    variant = 1
                elif pres[2]:
                    variant = 2
                else:
                    variant = 3
                taps = SHIFTED[(variant, p, self.q or 0)]
                acc = [0, 0]
                known = self.q is not None
                for k in range(8 if known else 0):
                    g_re, g_im = taps[k]
                    if g_re == 0 and g_im == 0:
                        continue
                    # an absent column under a non-zero tap contributes 0
                    if not pres[k]:
                        continue
                    t = column(cols[k])
                    if t is None:
                        known = False
                        break
                    acc[0] += g_re * t[0] - g_im * t[1]
                    acc[1] += g_re * t[1] + g_im * t[0]
                if known:
                    h_re = sat((acc[0] + (1 << 13)) >> 14, 15)
                    h_im = sat((acc[1] + (1 << 13)) >> 14, 15)
                    i, q, csi = equalize(yr, yi, h_re, h_im, mod, base)
            else:
                i, q = self.differential_cell(car.segment, yr, yi, d_sym)
                csi = DQPSK_CSI
            if d_sym.impulse or not valid:
                csi = 0

            cells.append(Cell(int(not cells), int(not cells and d_sym.frame_start), d_sym.symbol,
                              car.segment * self.nc + r, car.segment, car.layer, d_sym.epoch,
                              d_sym.impulse, valid, i, q, csi))
        return cells

    def differential_cell(self, segment, yr, yi, d_sym):
        # newest symbol at or before d + 2 with the impulse flag clear
        source = self.past(1).clear
        if source is None:
            return None, None
        power, exp = source
        total = power.get(segment, 0)
        if total == 0:
            return 0, 0
        h = floor_log2(total) + 2 * (exp - d_sym.exp) - self.mu - 6
        t = clamp((h >> 1) - 6, -7, 10)
        return differential(yr, t), differential(yi, t)


def path_select(z_re, z_im, size, gi, threshold):
    """Report of one IFFT result of M points for an FFT of `size` points:
    first and last path in samples, q, and the bins f and s. None when
    Pmax = 0."""
    z_re = [int(v) for v in z_re]
    z_im = [int(v) for v in z_im]
    points = len(z_re)
    power = [a * a + b * b for a, b in zip(z_re, z_im)]
    peak = max(power)
    if peak == 0:
        return None
    limit = (threshold * peak + 65535) >> 16
    bins = [n for n, v in enumerate(power) if v >= limit]
    centre = (3 * points) >> (gi + 5)
    # gap i lies between bins i and i + 1, the wrap gap comes last
    candidates = [(bins[i + 1], (bins[i] - bins[i + 1]) % points) for i in range(len(bins) - 1)]
    candidates.append((bins[0], bins[-1] - bins[0]))
    best = None
    for first_bin, span in candidates:
        o = (centre - first_bin) % points
        if o <= points // 2:
            f, d = centre - o, o
        else:
            f, d = centre - o + points, points - o
        score = 8 * d + span
        if best is None or score < best[0]:
            best = (score, f, span)
    _, f, span = best
    last = f + span
    shift = points.bit_length() - 1 - 4
    q = ((2 * f + span + points // 32) >> shift) % SHIFTS
    return dict(first=sat(nearest(f * size, 3 * points), 13),
                last=sat(nearest(last * size, 3 * points), 13), q=q, f=f, s=span, bins=bins,
                pmax=peak)


def nearest(numerator, denominator):
    """numerator / denominator rounded to the nearest integer (no ties)."""
    return (2 * numerator + denominator) // (2 * denominator)
