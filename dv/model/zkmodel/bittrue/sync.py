"""Bit-true model of zk_sync (doc/sync.rst).

The datapath (NCO mixer, Farrow resampler) is exact given the frequency and
ratio words at each input strobe. The correlator, power average, search, lock
monitor and window generation follow the chapter sample by sample on the
recovered stream. The clock at which a loop word or a path report takes
effect is not modelled: the caller gives the words per input sample and the
reports per recovered sample, or adds reports from a callback at the end of
each window.
"""

from dataclasses import dataclass, field

import numpy as np

from .fft import twiddle

PHASE_BITS = 24
PHASE_MASK = (1 << PHASE_BITS) - 1
RATIO_ONE = 1 << 32
FARROW_SIXTH = 10923
GI_THRESHOLD_RESET = 96
MOVE_MARGIN_RESET = 2
SETTLE_REPORTS = 8
IMPULSE_THRESHOLD_RESET = 128
BLOCK = 64
GOOD_PERIODS = 3
NOISY_GUARD = 32
NOISY_LAST_PERIOD = 8
EDGE_GUARD = 256
# failure score limits of the lock monitor, times LOCK_HYSTERESIS
SCORE_LIMIT = 4
SCORE_LIMIT_HELD = 16
CORDIC_ANGLES = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1)
BUILDS = {"large": (11, 13, 512), "small": (8, 10, 64)}
# zk_gi_e codes 0 to 3 are GI 1/4, 1/8, 1/16 and 1/32
GI_SHIFT = (2, 3, 4, 5)
SEARCH_GI_ORDER = (3, 2, 1, 0)


def sat(value, bits):
    low = -(1 << (bits - 1))
    return np.clip(value, low, -low - 1)


def wrap(value, bits):
    value = np.asarray(value, dtype=np.int64) & ((1 << bits) - 1)
    return np.where(value >= 1 << (bits - 1), value - (1 << bits), value)


def round16(value):
    return (value + 32768) >> 16


def sizes(mode_code, gi_code, build="large"):
    """(N, G, L, n, g) for zk_mode_e and zk_gi_e codes."""
    log2_min = BUILDS[build][0]
    n = log2_min + min(mode_code, 2)
    g = n - GI_SHIFT[gi_code]
    return 1 << n, 1 << g, (1 << n) + (1 << g), n, g


# nco mixer
def nco_phases(count, words):
    """ph[k] for k = 0 .. count - 1 from 0 after reset, with word F[k] taken at
    each strobe."""
    words = np.broadcast_to(np.asarray(words, dtype=np.int64), (count,))
    steps = np.concatenate(([0], np.cumsum(words[:-1] & PHASE_MASK)))
    return steps & PHASE_MASK


def nco(i, q, words=0, phase=None):
    i = np.asarray(i, dtype=np.int64)
    q = np.asarray(q, dtype=np.int64)
    ph = nco_phases(i.size, words) if phase is None else np.asarray(phase, dtype=np.int64)
    u = ((ph + 1024) >> 11) & 8191
    w_re, w_im = twiddle(u)
    v_re = i * w_re - q * w_im
    v_im = i * w_im + q * w_re
    return sat((v_re + 8192) >> 14, 12), sat((v_im + 8192) >> 14, 12)


# farrow resampler
def farrow_schedule(count, ratios):
    """Input index k and mu of every output, and the slip of each input
    (+1 insertion, -1 skip)."""
    ratios = np.broadcast_to(np.asarray(ratios, dtype=np.int64), (count,))
    phase = RATIO_ONE
    index = []
    mu = []
    slip = np.zeros(count, np.int64)
    for k in range(count):
        phase -= RATIO_ONE
        made = 0
        while phase < RATIO_ONE:
            index.append(k)
            mu.append((phase >> 16) & 0xFFFF)
            phase += RATIO_ONE + int(ratios[k])
            made += 1
        phase &= (1 << 34) - 1
        slip[k] = made - 1
    return np.array(index, np.int64), np.array(mu, np.int64), slip


def farrow(y_i, y_q, ratios=0):
    """Resampled outputs (i, q), the input index of each and the slips."""
    y_i = np.asarray(y_i, dtype=np.int64)
    y_q = np.asarray(y_q, dtype=np.int64)
    index, mu, slip = farrow_schedule(y_i.size, ratios)
    out = []
    for y in (y_i, y_q):
        padded = np.concatenate((np.zeros(3, np.int64), y))
        x0, x1, x2, x3 = (padded[index + j] for j in range(4))
        d3 = -x0 + 3 * x1 - 3 * x2 + x3
        d2 = 3 * x0 - 6 * x1 + 3 * x2
        d1 = -2 * x0 - 3 * x1 + 6 * x2 - x3
        h2 = round16(d3 * mu) + d2
        h1 = round16(h2 * mu) + d1
        t = round16(h1 * mu)
        out.append(sat(x1 + round16(t * FARROW_SIXTH), 12))
    return out[0], out[1], index, slip


def datapath(i, q, cfo_words=0, sfo_words=0):
    """Recovered samples from input samples and the words at each strobe."""
    y_i, y_q = nco(i, q, cfo_words)
    return farrow(y_i, y_q, sfo_words)


# correlator inputs
def quantize(y):
    return sat((np.asarray(y, dtype=np.int64) + 8) >> 4, 8)


def products(q_i, q_q, size):
    """p[s] = q[s] conj(q[s - N]), saturated. Entries with s < N read the
    delay line before it was written and are left 0."""
    p_re = np.zeros(q_i.size, np.int64)
    p_im = np.zeros(q_i.size, np.int64)
    e_i, e_q = q_i[:-size], q_q[:-size]
    c_i, c_q = q_i[size:], q_q[size:]
    p_re[size:] = sat(c_i * e_i + c_q * e_q, 16)
    p_im[size:] = sat(c_q * e_i - c_i * e_q, 16)
    return p_re, p_im


def magnitude(c_re, c_im):
    a = np.abs(c_re)
    b = np.abs(c_im)
    return np.maximum(a, b) + (np.minimum(a, b) >> 1)


def cordic(c_re, c_im):
    """Angle of a correlation in 2^-16 turns (16 bits, signed)."""
    x, y = int(c_re), int(c_im)
    z = 0
    if x < 0:
        x, y, z = -x, -y, 32768
    for i, angle in enumerate(CORDIC_ANGLES):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + angle
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - angle
    z &= 0xFFFF
    return z - 65536 if z >= 32768 else z


def fractional_word(z, n):
    return (z * 256 + (1 << (n - 1))) >> n


# power average and impulse flags
def block_energy(q_i, q_q):
    blocks = q_i.size // BLOCK
    pw = (q_i[:blocks * BLOCK] ** 2 + q_q[:blocks * BLOCK] ** 2).reshape(blocks, BLOCK)
    return pw.sum(axis=1)


def block_average(q_i, q_q, threshold, build="large"):
    """Per 64-sample block: A after the block, A before it and its flag."""
    return energy_average(block_energy(q_i, q_q), threshold, build)


def energy_average(energy, threshold, build="large"):
    run_limit = BUILDS[build][2]
    blocks = energy.size
    after = np.zeros(blocks, np.int64)
    before = np.zeros(blocks, np.int64)
    flagged = np.zeros(blocks, bool)
    average = 0
    updates = 0
    run = 0
    for b in range(blocks):
        e = int(energy[b])
        before[b] = average
        flag = updates >= 16 and 16 * e > threshold * average
        if updates == 0:
            average = e
            updates = 1
        elif not flag:
            average = average + ((e - average) >> 4)
            updates += 1
        flagged[b] = flag
        run = run + 1 if flag else 0
        if run == run_limit:
            average = e
            updates = 1
            run = 0
        after[b] = average
    return after, before, flagged


def period_result(m, thr, guard, length, edge=None):
    """(pk, passed, index of the peak, peak) of one period's magnitudes m.
    edge is the previous block's (pk, peak), used on long guards."""
    peak = int(np.argmax(m))
    pk = peak

    # leading edge on long guards
    if edge is not None and guard >= EDGE_GUARD:
        previous_pk, previous_peak = edge
        order = (previous_pk - (length >> 1) + np.arange(length)) % length
        reached = m[order] >= previous_peak >> 1
        if reached.any():
            pk = int((order[int(np.argmax(reached))] + (guard >> 1)) % length)
    return pk, int(m[peak]) >= thr, peak, int(m[peak])


def cyclic_near(a, b, length, tol):
    d = (a - b) % length
    if d > length // 2:
        d -= length
    return abs(d) <= tol


class LockMonitor:
    """Failure score of the tracking blocks (doc/sync.rst, Lock monitor)."""

    def __init__(self, guard, length, hysteresis, reference):
        self.length = length
        self.tol = (guard >> 2) + 2
        self.hysteresis = max(hysteresis, 1)
        self.reference = reference
        self.score = 0

    def block(self, pk, passed, held=False):
        """Takes one block and returns (good, lost). held is frame or SP
        lock at the decision."""
        good = passed and cyclic_near(pk, self.reference, self.length, self.tol)
        if passed:
            self.reference = pk
        if good:
            self.score = max(self.score - 1, 0)
            return True, False
        self.score += 1
        limit = (SCORE_LIMIT_HELD if held else SCORE_LIMIT) * self.hysteresis
        return False, self.score >= limit


def report_fields(report):
    """(first, last, narrow) of a report (sample, first, last[, narrow]), whole
    width unless given."""
    narrow = bool(report[3]) if len(report) > 3 else False
    return int(report[1]), int(report[2]), narrow


@dataclass
class Result:
    """Recovered stream and what zk_sync presents of it."""
    i: np.ndarray = None
    q: np.ndarray = None
    input_index: np.ndarray = None
    slip: np.ndarray = None
    lock: np.ndarray = None
    symbol_start: np.ndarray = None
    impulse: np.ndarray = None
    move: np.ndarray = None
    hypotheses: list = field(default_factory=list)
    locks: list = field(default_factory=list)
    losses: list = field(default_factory=list)
    failed_blocks: list = field(default_factory=list)

    def presented(self):
        """(i, q, symbol_start, impulse, move) of the samples on o_td."""
        m = self.lock
        return self.i[m], self.q[m], self.symbol_start[m], self.impulse[m], self.move[m]


class Sync:
    def __init__(self, build="large", force_mode=None, force_gi=None,
                 gi_threshold=GI_THRESHOLD_RESET, lock_hysteresis=1,
                 impulse_threshold=IMPULSE_THRESHOLD_RESET, move_margin=MOVE_MARGIN_RESET):
        self.build = build
        self.force_mode = force_mode
        self.force_gi = force_gi
        self.gi_threshold = gi_threshold
        self.lock_hysteresis = max(lock_hysteresis, 1)
        self.impulse_threshold = impulse_threshold
        self.move_margin = move_margin
        self.delay_line = 1 << BUILDS[build][1]

    def hypotheses(self):
        modes = [min(self.force_mode, 2)] if self.force_mode is not None else [0, 1, 2]
        gis = [self.force_gi] if self.force_gi is not None else list(SEARCH_GI_ORDER)
        return [(m, g) for m in modes for g in gis]

    def run(self, i, q, cfo_words=0, sfo_words=0, path_reports=(), window_done=None,
            held=None):
        """Run from a reset. path_reports holds (recovered sample, first,
        last) or (recovered sample, first, last, narrow) and is taken while
        locked. window_done(start, impulse, move) is
        called at the last sample of every window and returns more reports,
        each for a later sample. held(), when given, tells the lock monitor
        at each decision whether frame or SP lock holds, otherwise neither
        does."""
        out = Result()
        out.i, out.q, out.input_index, out.slip = datapath(i, q, cfo_words, sfo_words)
        self.track(out, path_reports, window_done, held)
        return out

    def track(self, out, path_reports=(), window_done=None, held=None):
        count = out.i.size
        q_i, q_q = quantize(out.i), quantize(out.q)
        avg_after, _, flagged = block_average(q_i, q_q, self.impulse_threshold, self.build)
        reports = {int(r[0]): report_fields(r) for r in path_reports}
        prefix = {}

        def cumulative(mode):
            if mode not in prefix:
                n = sizes(mode, 0, self.build)[0]
                p_re, p_im = products(q_i, q_q, n)
                prefix[mode] = (np.concatenate(([0], np.cumsum(p_re))),
                                np.concatenate(([0], np.cumsum(p_im))))
            return prefix[mode]

        def average_before(s):
            # blocks that ended before sample s
            ended = (s - (BLOCK - 1) + BLOCK - 1) // BLOCK
            return int(avg_after[ended - 1]) if ended > 0 else 0

        lock = np.zeros(count, bool)
        start = np.zeros(count, bool)
        impulse = np.zeros(count, bool)
        move = np.zeros(count, np.int64)
        order = self.hypotheses()
        slot = 0
        s = self.delay_line
        hold_from = 0
        while s < count:
            mode, gi = order[slot % len(order)]
            slot += 1
            out.hypotheses.append((s, mode, gi))
            size, guard, length, n, g = sizes(mode, gi, self.build)
            pre_re, pre_im = cumulative(mode)
            tol = (guard >> 2) + 2
            s0 = s

            def period(first, edge=None):
                last = first + length
                if last > count:
                    return None
                idx = np.arange(first, last)
                low = np.maximum(idx - guard + 1, s0)
                c_re = wrap(pre_re[idx + 1] - pre_re[low], 28)
                c_im = wrap(pre_im[idx + 1] - pre_im[low], 28)
                m = magnitude(c_re, c_im)
                thr = (self.gi_threshold * average_before(last - 1)) >> (14 - g)
                pk, passed, peak, value = period_result(m, thr, guard, length, edge)
                return pk, passed, (int(c_re[peak]), int(c_im[peak])), value

            def near(a, b):
                return cyclic_near(a, b, length, tol)

            # search periods
            first = s0 + guard
            reference = None
            good = 0
            periods = 0
            accepted = None
            edge = None
            while True:
                result = period(first, edge)
                if result is None:
                    break
                pk, passed, c_pk, peak = result
                periods += 1
                first += length
                if not passed:
                    break
                edge = (pk, peak)
                if reference is None:
                    reference, good = pk, 0
                elif near(pk, reference):
                    reference, good = pk, good + 1
                elif guard >= 2 * NOISY_GUARD:
                    break
                elif periods == NOISY_LAST_PERIOD:
                    break
                else:
                    reference, good = pk, 0
                if good == GOOD_PERIODS:
                    accepted = (pk, c_pk)
                    break
                if guard < 2 * NOISY_GUARD and periods >= NOISY_LAST_PERIOD:
                    break
            if accepted is None:
                s = first
                if s + length > count:
                    break
                continue

            # locked from the sample after the accepting one
            pk, c_pk = accepted
            edge = (pk, peak)
            t0 = (pk + 1) % length
            w0 = guard - (guard >> 3)
            z = cordic(c_pk[0], c_pk[1])
            out.locks.append({"sample": first, "mode": mode, "gi": gi, "t0": t0,
                              "cordic": z, "cfo_step": fractional_word(z, n), "start": s0,
                              "pk": pk, "peak": peak})
            offset = 0
            target = 0
            bias = 0
            width = None
            settle = 0
            # flagged blocks that ended before lock are held for the first window
            ended = np.nonzero(flagged[:first // BLOCK])[0]
            held = bool(np.any(ended * BLOCK + BLOCK - 1 >= hold_from))
            monitor = LockMonitor(guard, length, self.lock_hysteresis, pk)
            in_window = 0
            window_start = None
            pending_move = None
            s = first
            period_first = first
            while s < count:
                pc = (s - s0 - guard) % length
                if s in reports:
                    a, b, narrow = reports[s]
                    want = max(a - (guard >> 3), b - guard) + bias
                    want = min(max(want, -w0), guard >> 3)
                    # the first reports of the other profile width set a new reference
                    if width is not None and narrow != width:
                        settle = SETTLE_REPORTS
                    if settle > 0:
                        bias += target - want
                        settle -= 1
                    elif abs(want - target) > self.move_margin:
                        target = want
                    width = narrow
                if pc == t0 and target != offset:
                    pending_move = target - offset
                    offset = target
                lock[s] = True
                if pc == (t0 + w0 + offset) % length:
                    start[s] = True
                    in_window = size
                    window_start = s
                    if pending_move is not None:
                        move[s] = pending_move
                        pending_move = None
                    if held:
                        impulse[s] = True
                        held = False
                block_end = (s + 1) % BLOCK == 0 and flagged[s // BLOCK]
                if block_end:
                    if in_window > 0:
                        impulse[s] = True
                    else:
                        held = True
                if in_window > 0:
                    in_window -= 1
                    if in_window == 0 and window_done is not None:
                        added = window_done(window_start, bool(impulse[window_start:s + 1].any()),
                                            int(move[window_start])) or ()
                        for report in added:
                            if report[0] <= s:
                                raise ValueError("a report added for a past sample")
                            reports[int(report[0])] = report_fields(report)
                s += 1

                # lock monitor at the end of each period
                if s == period_first + length:
                    result = period(period_first, edge)
                    period_first += length
                    pk, passed, _, peak = result
                    edge = (pk, peak)
                    good, lost = monitor.block(pk, passed, bool(held()) if held else False)
                    if not good:
                        out.failed_blocks.append(s - 1)
                    if lost:
                        out.losses.append(s - 1)
                        hold_from = s
                        slot = 0
                        break
        out.lock = lock
        out.symbol_start = start
        out.impulse = impulse
        out.move = move
        return out
