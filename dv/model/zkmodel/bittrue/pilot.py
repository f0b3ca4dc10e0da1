"""Bit-true model of zk_pilot (doc/pilot.rst)."""

import numpy as np

from . import fft as zkfft

POSITION_ORDER = (11, 9, 7, 5, 3, 1, 0, 2, 4, 6, 8, 10, 12)
KIND_DATA, KIND_SP, KIND_CP, KIND_TMCC, KIND_AC, KIND_NULL = range(6)
CODE_NONE, CODE_TMCC, CODE_AC, CODE_CP = range(4)
LAYER_NULL = 3
MOD_DQPSK, MOD_QPSK, MOD_16QAM, MOD_64QAM, MOD_NONE = 0, 1, 2, 3, 7
LAYOUT_UNKNOWN, LAYOUT_COHERENT, LAYOUT_DIFFERENTIAL = range(3)
TABLE_PILOT_POS, TABLE_PILOT_REF = 1, 2
FRAME_SYMBOLS = 204
SEARCH = 32
FIXED_WEIGHT = 4
CORDIC_STEPS = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0)
LARGE_LOG2_MIN = 11
SMALL_LOG2_MIN = 8


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def rotate(re, im, u):
    """z times W(u), rounded by 2^13 and shifted by 14, saturated to 16 bits."""
    w_re, w_im = zkfft.twiddle(np.asarray(u, dtype=np.int64) & 8191)
    v_re = re * w_re - im * w_im
    v_im = re * w_im + im * w_re
    return (np.clip((v_re + 8192) >> 14, -32768, 32767),
            np.clip((v_im + 8192) >> 14, -32768, 32767))


def cordic(re, im):
    """Vectoring CORDIC on 36-bit x and y, angle in 2^-16 cycles."""
    if re < 0:
        x, y, z = wrap(-re, 36), wrap(-im, 36), 32768
    else:
        x, y, z = wrap(re, 36), wrap(im, 36), 0
    for i, step in enumerate(CORDIC_STEPS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
        x, y, z = wrap(x, 36), wrap(y, 36), z & 0xFFFF
    return z


class Tables:
    """TABLE_PILOT_POS and TABLE_PILOT_REF as written over the table bus."""

    def __init__(self):
        self.position = {}
        self.reference = {}

    def write(self, table, index, data):
        if table == TABLE_PILOT_POS:
            self.position[index] = data & 0xFFFFFFFF
        elif table == TABLE_PILOT_REF:
            self.reference[index] = data & 1
        else:
            raise ValueError(f"table {table} is not a pilot table")

    def code(self, mu, differential, segment, k):
        word = self.position.get(4096 * mu + 2048 * int(differential) + 128 * segment + k // 16, 0)
        return (word >> (2 * (k % 16))) & 3

    def wi(self, mu, c):
        return self.reference.get(8192 * mu + c, 0)


def segment_layout(param_set):
    """Layer and layout per segment number from (partial, [(mod, rate, il, segs)] * 3)."""
    _, layers = param_set
    layer_of = [LAYER_NULL] * 13
    layout = [LAYOUT_UNKNOWN] * 13
    first = 0
    for index, (modulation, _, _, segments) in enumerate(layers):
        count = 0 if segments == 15 else segments
        for s in range(first, min(first + count, 13)):
            layer_of[s] = index
            if modulation == MOD_DQPSK:
                layout[s] = LAYOUT_DIFFERENTIAL
            elif modulation in (MOD_QPSK, MOD_16QAM, MOD_64QAM):
                layout[s] = LAYOUT_COHERENT
        first += count
    return layer_of, layout


EMPTY_SET = (0, ((0, 0, 0, 0),) * 3)


class Geometry:
    def __init__(self, mode, tables, log2_min):
        self.mode = mode
        self.mu = mode - 1
        self.S = 108 << self.mu
        self.K = 13 * self.S + 1
        self.n = log2_min + self.mu
        self.N = 1 << self.n
        self.edge = 13 * self.S
        c = np.arange(self.K)
        position = np.minimum(c // self.S, 12)
        self.segment = np.array(POSITION_ORDER)[position]
        self.k = np.where(c == self.edge, self.S, c - position * self.S)
        self.f = c - 13 * self.S // 2
        self.coh = np.array([tables.code(self.mu, False, s, k) if k < self.S else 0
                             for s, k in zip(self.segment, self.k)], dtype=np.int64)
        self.dif = np.array([tables.code(self.mu, True, s, k) if k < self.S else 0
                             for s, k in zip(self.segment, self.k)], dtype=np.int64)
        self.wi = np.array([tables.wi(self.mu, cc) for cc in c], dtype=np.int64)
        self.union = (self.coh != 0) | (self.dif != 0) | (c == self.edge)
        self.fixed = ((self.coh != 0) & (self.dif != 0)) | (c == self.edge)


def sp_decision(power, counts, unknown):
    """SP decision of doc/pilot.rst: the candidate with the largest power per
    counted position, and whether it leads the others, by the margin when a
    counted position lies in a segment of unknown layout."""
    scaled = []
    for j in range(4):
        others = 1
        for i in range(4):
            if i != j:
                others *= counts[i]
        scaled.append(power[j] * others)
    j_star = max(range(4), key=lambda j: (scaled[j], -j))
    rest = sorted(scaled[j] for j in range(4) if j != j_star)
    best, second, least = scaled[j_star], rest[2], rest[0]
    found = best > second
    if unknown:
        found = found and best + 4 * least > 5 * second and best > second + (second >> 5)
    return j_star, found


class Pilot:
    """zk_pilot symbol by symbol.

    Inputs between symbols: ``frame_valid``, ``param_sets``, ``epoch`` (the
    ports as seen at the decision), ``force(symbol)`` and ``load(seq, symbol)``
    pulses. ``symbol()`` takes one whole symbol and returns everything the unit
    presents for it."""

    def __init__(self, tables, log2_min=LARGE_LOG2_MIN, hyst_offset=4, hyst_sp=4):
        self.tables = tables
        self.log2_min = log2_min
        self.hyst_offset = hyst_offset or 1
        self.hyst_sp = hyst_sp or 1
        self.frame_valid = False
        self.param_sets = [EMPTY_SET, EMPTY_SET]
        self.epoch = 0
        self.geometries = {}
        self.dp_reset()

    def geometry(self, mode):
        if mode not in self.geometries:
            self.geometries[mode] = Geometry(mode, self.tables, self.log2_min)
        return self.geometries[mode]

    def dp_reset(self):
        self.M = 0
        self.previous = None
        self.last_mode = None
        self.theta = 0
        self.offset_lock = False
        self.offset_agree = 0
        self.offset_fail = 0
        self.settle = 0
        self.group = 0
        self.metric = np.zeros(2 * SEARCH + 1, dtype=np.int64)
        self.metric_cross = np.zeros(2 * SEARCH + 1, dtype=np.int64)
        self.sp_lock = False
        self.sp_agree = 0
        self.sp_fail = 0
        self.sp_previous = None
        self.seq = 0
        self.index = 0
        self.copy_epoch = 0
        self.copy = EMPTY_SET
        self.pending_force = None
        self.pending_load = None

    def gi_loss(self):
        """Stage 1 lost between symbols: the offset and SP searches start over and
        the next symbol has no usable predecessor and starts the CPE again."""
        self.previous = None
        self.last_mode = None
        self.offset_lock = False
        self.offset_agree = 0
        self.offset_fail = 0
        self.settle = 0
        self.group = 0
        self.sp_lock = False
        self.sp_agree = 0
        self.sp_fail = 0
        self.sp_previous = None

    def force(self, symbol):
        self.pending_force = symbol

    def load(self, seq, symbol):
        self.pending_load = (seq, symbol)

    def _ramp(self, g, c0, count, move):
        self.M = (self.M + move) % g.N
        r = (g.f[c0] * self.M + self.M * np.arange(count, dtype=np.int64)) % g.N
        return r << (13 - g.n)

    def abandon(self, mode, c0, values, move, impulse):
        """A symbol ended early by the next symbol_start.

        Its window move stays in M, and its products stay in the offset
        accumulators when its measurement would have been valid."""
        g = self.geometry(mode)
        count = len(values)
        values = np.asarray(values, dtype=np.int64).reshape(count, 2)
        y_re, y_im = rotate(values[:, 0], values[:, 1], self._ramp(g, c0, count, move))
        if self._measurable(mode, c0, impulse):
            if self.group == 0:
                self.metric[:] = 0
                self.metric_cross[:] = 0
            self._accumulate_metric(g, c0, y_re, y_im, count)
        # the bank now holds a partial symbol, so the next one has no usable predecessor
        self.previous = None

    def _measurable(self, mode, c0, impulse):
        p = self.previous
        usable = p is not None and p["mode"] == mode and p["c0"] == c0
        return usable and not impulse and not p["impulse"] and self.settle == 0

    def _products(self, g, c0, y_re, y_im, count):
        x_re = self.previous["re"][:count]
        x_im = self.previous["im"][:count]
        p_re = y_re * x_re + y_im * x_im
        p_im = y_im * x_re - y_re * x_im
        return p_re >> 16, p_im >> 16

    def _accumulate_metric(self, g, c0, y_re, y_im, count):
        q_re, q_im = self._products(g, c0, y_re, y_im, count)
        m = np.abs(q_re) - np.abs(q_im)
        smaller = np.minimum(np.abs(q_re), np.abs(q_im))
        cross = np.where((q_re < 0) == (q_im < 0), smaller, -smaller)
        carriers = c0 + np.arange(count)
        for d in range(-SEARCH, SEARCH + 1):
            source = carriers - d
            inside = (source >= 0) & (source < g.K)
            weight = np.zeros(count, dtype=np.int64)
            weight[inside] = np.where(g.fixed[source[inside]], FIXED_WEIGHT,
                                      g.union[source[inside]].astype(np.int64))
            self.metric[d + SEARCH] += int(np.sum(weight * m))
            self.metric_cross[d + SEARCH] += int(np.sum(weight * cross))
        return q_re, q_im

    def _layout_arrays(self, g, carriers):
        layer_of, layout = segment_layout(self.copy)
        segment = g.segment[carriers]
        return np.array(layer_of)[segment], np.array(layout)[segment]

    def symbol(self, mode, c0, values, move=0, impulse=False, exp=0):
        g = self.geometry(mode)
        c1 = g.K - 1 if c0 == 0 else 13 * g.S - 1 - c0
        count = c1 - c0 + 1
        values = np.asarray(values, dtype=np.int64).reshape(-1, 2)
        if len(values) != count:
            raise ValueError(f"symbol of {len(values)} carriers, expected {count}")
        impulse = bool(impulse)
        carriers = np.arange(c0, c1 + 1)

        # input phase
        y_re, y_im = rotate(values[:, 0], values[:, 1], self._ramp(g, c0, count, move))
        p = self.previous
        usable = p is not None and p["mode"] == mode and p["c0"] == c0
        valid = usable and not impulse and not p["impulse"] and self.settle == 0
        layer_in, layout_in = self._layout_arrays(g, carriers)
        estimate = ((carriers == g.edge)
                    | ((layout_in == LAYOUT_COHERENT) & (g.coh[carriers] != 0))
                    | ((layout_in == LAYOUT_DIFFERENTIAL) & (g.dif[carriers] != 0))
                    | ((layout_in == LAYOUT_UNKNOWN) & (g.coh[carriers] != 0)
                       & (g.dif[carriers] != 0)))
        low = [0, 0]
        high = [0, 0]
        if valid and self.group == 0:
            self.metric[:] = 0
            self.metric_cross[:] = 0
        if usable:
            if valid:
                q_re, q_im = self._accumulate_metric(g, c0, y_re, y_im, count)
            else:
                q_re, q_im = self._products(g, c0, y_re, y_im, count)
            sigma = np.where(q_re < 0, -1, 1)
            for accumulator, side in ((low, g.f[carriers] < 0), (high, g.f[carriers] >= 0)):
                pick = estimate & side
                accumulator[0] = wrap(int(np.sum(sigma[pick] * q_re[pick])), 32)
                accumulator[1] = wrap(int(np.sum(sigma[pick] * q_im[pick])), 32)
        sp_free = ((carriers != g.edge)
                   & (((layout_in == LAYOUT_COHERENT) & (g.coh[carriers] == 0))
                      | ((layout_in == LAYOUT_UNKNOWN) & (g.coh[carriers] == 0)
                         & (g.dif[carriers] == 0))))
        power = np.zeros(4, dtype=np.int64)
        counts = [0] * 4
        energy = (y_re * y_re + y_im * y_im) >> 12
        for j in range(4):
            pick = sp_free & (carriers % 12 == 3 * j)
            power[j] = int(np.sum(energy[pick])) & 0xFFFFFFFF
            counts[j] = int(np.sum(pick))
        unknown = bool(np.any(sp_free & (carriers % 3 == 0) & (layout_in == LAYOUT_UNKNOWN)))
        j_star, sp_found = sp_decision(power.tolist(), counts, unknown)
        score = 2 * np.abs(self.metric) + 3 * np.abs(self.metric_cross)
        d_star = int(np.argmax(score)) - SEARCH

        a_low = cordic(*low)
        a_high = cordic(*high)
        a_all = cordic(wrap(low[0] + high[0], 32), wrap(low[1] + high[1], 32))
        drift = wrap(a_all, 16)
        slope = wrap(a_high - a_low, 16)

        # integer offset
        events = []
        settle = self.settle - 1 if self.settle else 0
        decided = False
        if valid:
            self.group = (self.group + 1) % 4
            decided = self.group == 0
        if decided:
            if not self.offset_lock:
                if d_star == 0:
                    self.offset_agree += 1
                    if self.offset_agree == 2:
                        self.offset_lock = True
                else:
                    events.append(("offset", d_star))
                    self.offset_agree = 0
                    settle = 3
            elif d_star == 0:
                self.offset_fail = 0
            else:
                self.offset_fail += 1
                if self.offset_fail >= self.hyst_offset:
                    self.offset_lock = False
                    self.offset_fail = 0
                    self.offset_agree = 0
        self.settle = settle

        # symbol index, rules 1 to 3
        if self.pending_force is not None:
            index = self.pending_force
        elif self.frame_valid and self.pending_load is not None:
            x, y = self.pending_load
            index = (y + ((self.seq - x) % 256)) % FRAME_SYMBOLS
        else:
            index = (self.index + 1) % FRAME_SYMBOLS
        self.pending_force = None
        self.pending_load = None

        # sp phase
        if not usable:
            self.sp_previous = None
        if not self.offset_lock:
            self.sp_lock = False
            self.sp_agree = 0
            self.sp_fail = 0
            self.sp_previous = None
        elif not impulse:
            if not self.sp_lock:
                if (sp_found and self.sp_previous is not None
                        and j_star == (self.sp_previous + 1) % 4):
                    self.sp_agree += 1
                    if self.sp_agree == 2:
                        self.sp_lock = True
                else:
                    self.sp_agree = 0
                self.sp_previous = j_star if sp_found else None
            # the locked check uses the index of rules 1 to 3, and the previous
            # decision is kept from before the lock (the chapter updates it only
            # while unlocked); a largest power on the index without the margin
            # leaves the failure count as it is
            elif j_star != index % 4:
                self.sp_fail += 1
                if self.sp_fail >= self.hyst_sp:
                    self.sp_lock = False
                    self.sp_fail = 0
                    self.sp_agree = 0
            elif sp_found:
                self.sp_fail = 0

        # rule 4
        if not self.frame_valid and not self.sp_lock and sp_found:
            index = index - index % 4 + j_star
        self.index = index
        seq = self.seq
        self.seq = (self.seq + 1) & 0xFF

        frame_start = self.frame_valid and index == 0
        if frame_start or not self.frame_valid:
            self.copy_epoch = self.epoch
            self.copy = self.param_sets[self.epoch & 1]

        # cpe and estimates, theta held over a symbol without a usable predecessor
        # unless the GI lock, a reset or the mode ended its history
        if self.last_mode != mode:
            self.theta = 0
        elif valid:
            self.theta = (self.theta + drift) & 0xFFFF
        if valid and self.offset_lock:
            events.append(("cfo", (drift * 256 + (1 << (g.n - 1))) >> g.n))
            shift = (6 if c0 == 0 else 10) - g.mu
            events.append(("sfo", sat(-(slope << shift), 24)))

        # output phase
        o_re, o_im = rotate(y_re, y_im, np.full(count, ((self.theta + 4) >> 3) & 8191))
        layer_out, layout_out = self._layout_arrays(g, carriers)
        code = np.where(layout_out == LAYOUT_DIFFERENTIAL, g.dif[carriers], g.coh[carriers])
        kind = np.full(count, KIND_DATA)
        sp = (layout_out == LAYOUT_COHERENT) & (g.k[carriers] % 12 == 3 * (index % 4))
        kind[sp] = KIND_SP
        for table_code, pilot_kind in ((CODE_TMCC, KIND_TMCC), (CODE_AC, KIND_AC),
                                       (CODE_CP, KIND_CP)):
            kind[(layout_out != LAYOUT_UNKNOWN) & (code == table_code)] = pilot_kind
        kind[layout_out == LAYOUT_UNKNOWN] = KIND_NULL
        kind[carriers == g.edge] = KIND_CP
        flip = np.isin(kind, (KIND_SP, KIND_CP, KIND_TMCC, KIND_AC)) & (g.wi[carriers] == 1)
        o_re = np.where(flip, np.clip(-o_re, -32768, 32767), o_re)
        o_im = np.where(flip, np.clip(-o_im, -32768, 32767), o_im)
        fd = []
        tm = []
        for idx in range(count):
            c = int(carriers[idx])
            s = int(g.segment[c])
            fd.append((int(o_re[idx]), int(o_im[idx]), int(idx == 0), int(frame_start and idx == 0),
                       index, c, s, int(kind[idx]), int(layer_out[idx]), int(impulse), exp,
                       self.copy_epoch))
            tc, td = int(g.coh[c]), int(g.dif[c])
            lay = layout_out[idx]
            if lay == LAYOUT_UNKNOWN:
                send = tc in (1, 2) or td in (1, 2)
            else:
                send = (td if lay == LAYOUT_DIFFERENTIAL else tc) in (1, 2)
                tc, td = (0, td) if lay == LAYOUT_DIFFERENTIAL else (tc, 0)
            if send:
                tm.append((int(o_re[idx]), int(o_im[idx]), c, s, tc, td, index, seq,
                           int(impulse), 0))
        tm.append((0, 0, 0, 0, 0, 0, index, seq, int(impulse), 1))

        self.previous = dict(mode=mode, c0=c0, re=y_re, im=y_im, impulse=impulse)
        self.last_mode = mode
        return dict(fd=fd, tm=tm, events=events, locks=(int(self.offset_lock), int(self.sp_lock)),
                    valid=valid, drift=drift, slope=slope, d_star=d_star, j_star=j_star,
                    sp_found=sp_found, index=index, seq=seq, power=power.tolist(), counts=counts, metric=self.metric.tolist(),
                    metric_cross=self.metric_cross.tolist(), score=score.tolist())


def check_bench(folder, log2_min):
    """Recompute a zk_pilot bench folder written by its gen.py; return the differences."""
    import pathlib
    folder = pathlib.Path(folder)
    config = folder.joinpath("config.txt").read_text().split()
    mode = int(config[0]) + 1
    frame_valid = config[1] != "0"
    frame_symbol = int(config[2])
    layers = tuple((int(config[3 + 2 * i]), 0, 0, int(config[4 + 2 * i])) for i in range(3))
    tables = Tables()
    lines = folder.joinpath("tables.txt").read_text().split("\n")
    for line in lines[1:1 + int(lines[0])]:
        t, i, d = (int(v) for v in line.split())
        tables.write(t, i, d)
    model = Pilot(tables, log2_min, hyst_sp=int(config[11]))
    model.frame_valid = frame_valid
    model.param_sets = [(0, layers), (0, layers)]
    if frame_valid:
        model.force(frame_symbol)

    fd, tm, events, locks = [], [], [], []
    lines = folder.joinpath("input.txt").read_text().split("\n")
    rows = [[int(v) for v in line.split()] for line in lines[1:1 + int(lines[0])]]
    symbol_rows = []

    def flush():
        if not symbol_rows:
            return
        c0, move, impulse, exp = (symbol_rows[0][0], symbol_rows[0][6], symbol_rows[0][4],
                                  symbol_rows[0][5])
        g = model.geometry(mode)
        c1 = g.K - 1 if c0 == 0 else 13 * g.S - 1 - c0
        if len(symbol_rows) < c1 - c0 + 1:
            model.abandon(mode, c0, [(r[1], r[2]) for r in symbol_rows], move, impulse)
            symbol_rows.clear()
            return
        result = model.symbol(mode, c0, [(r[1], r[2]) for r in symbol_rows], move, impulse, exp)
        fd.extend(result["fd"])
        tm.extend(result["tm"])
        events.extend(result["events"])
        locks.append(result["locks"])
        symbol_rows.clear()

    for row in rows:
        if row[0] == -2:
            flush()
            model.gi_loss()
            continue
        if row[0] == -5:
            # a frame load between symbols: sequence number and index
            flush()
            model.load(row[3], row[5])
            continue
        if row[0] < 0:
            # datapath reset during the input phase of the rows gathered so far
            symbol_rows.clear()
            model.dp_reset()
            if frame_valid:
                model.force(frame_symbol)
            continue
        if row[3] and symbol_rows:
            flush()
        symbol_rows.append(row)
    flush()

    def read(name):
        lines = folder.joinpath(name).read_text().split("\n")
        return [tuple(int(v) for v in line.split()) for line in lines[1:1 + int(lines[0])]]

    differences = []

    def compare(name, seen, mine):
        if len(seen) != len(mine):
            differences.append(f"{name}: {len(seen)} entries in the file, model gives {len(mine)}")
        for position, (a, b) in enumerate(zip(seen, mine)):
            if tuple(a) != tuple(b):
                differences.append(f"{name} entry {position}: file {a}, model {b}")
                break

    # the bench checks epoch 0 itself, so the file has no epoch column
    compare("fd_expect.txt", read("fd_expect.txt"), [e[:11] for e in fd])
    compare("tm_expect.txt", read("tm_expect.txt"), tm)
    kinds = {"offset": 0, "cfo": 1, "sfo": 2}
    compare("events.txt", read("events.txt"), [(kinds[k], v) for k, v in events])
    compare("locks.txt", read("locks.txt"), locks)
    return differences, dict(carriers=len(fd), items=len(tm), events=len(events),
                             symbols=len(locks))
