#!/usr/bin/env python3
"""Stimulus and expected steps for the zk_demap bench.

Every layer carries random bits through the K=7 (171, 133) encoder, the
puncturing of its rate, the bit interleaver of its modulation and the mapping
on the cell grid of doc/chest.rst (QPSK, 16QAM and 64QAM), or pi/4-shift
differential modulation at the differential grid's amplitude (DQPSK), with
Gaussian noise and random CSI. The layers' cells are interleaved in random
runs. The expected steps come from this file's own implementation of
doc/demap.rst, and are compared with the bit-true model where it covers the
test.

input.txt holds one command per line, nine integers each:
  0 layer frame_start epoch valid i q csi frame cell
  1 layer 0 ...                                 restart pulse
  2 cycles 0 ...                                datapath reset
  3 slot layer modulation rate segments 0 ...   published parameter set entry
  4 write table index data err rdata 0 0        table request and its response
  5 cycles 0 ...                                idle input
  6 cycles 0 ...                                full reset
  7 mode 0 ...                                  i_mode
expect.txt holds one step per line:
  layer frame_start epoch g1 g2 optional hard x y frame
"""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from zkmodel import coding, mapping, tables  # noqa: E402
from zkmodel.bittrue import demap as bittrue_demap  # noqa: E402

MOD_DQPSK, MOD_QPSK, MOD_16QAM, MOD_64QAM, MOD_NONE = 0, 1, 2, 3, 7
MODS = {"dqpsk": MOD_DQPSK, "qpsk": MOD_QPSK, "16qam": MOD_16QAM, "64qam": MOD_64QAM}
RATES = {"1/2": 0, "2/3": 1, "3/4": 2, "5/6": 3, "7/8": 4}
RATE_NAME = {v: k for k, v in RATES.items()}
TABLE_QAM64_DELAY = 4
TABLE_DQPSK_MAP = 5

LINE = 120
LINE_DEPTH = 360
BITS = {MOD_DQPSK: 2, MOD_QPSK: 2, MOD_16QAM: 4, MOD_64QAM: 6}
GRID = {MOD_QPSK: 32, MOD_16QAM: 32, MOD_64QAM: 16}
LEVELS = {MOD_QPSK: (1,), MOD_16QAM: (1, 3), MOD_64QAM: (1, 3, 5, 7)}
LLR_SHIFT = {MOD_QPSK: 17, MOD_16QAM: 17, MOD_64QAM: 15, MOD_DQPSK: 18}
DQPSK_AMPLITUDE = 90.5
QAM64_DELAYS = list(tables.QAM64_DELAYS)
DQPSK_MAP = [step % 8 for step in tables.DQPSK_STEPS]
FRAME_CELLS = 240
KILL_WINDOW = 16

# transmitted order of a puncture period: 'X' or 'Y' per position
ORDER = {
    "1/2": "XY",
    "2/3": "XYY",
    "3/4": "XYYX",
    "5/6": "XYYXYX",
    "7/8": "XYYYYXYX",
}
STEPS_PER_PERIOD = {"1/2": 1, "2/3": 2, "3/4": 3, "5/6": 5, "7/8": 7}


def transmit_delays(modulation, qam64):
    if modulation == MOD_16QAM:
        return [0, 40, 80, 120]
    if modulation == MOD_64QAM:
        return list(qam64)
    return [0, LINE]


def data_carriers(mode):
    return 96 << mode


class LayerTx:
    """Transmitted cells of one layer with its frame starts."""

    def __init__(self, rng, modulation, rate, cells, sigma, csi_pick, invalid_prob, symbol_cells,
                 qam64):
        self.modulation, self.rate = modulation, rate
        m = BITS[modulation]
        pbits = len(ORDER[rate])
        info_steps = (m * cells // pbits + 1) * STEPS_PER_PERIOD[rate]
        info = rng.integers(0, 2, info_steps).astype(np.uint8)
        self.x, self.y = coding.conv_encode(info)
        coded = coding.puncture(self.x, self.y, rate)[:m * cells].reshape(-1, m)
        bits = mapping.delay_columns(coded, transmit_delays(modulation, qam64), fill=0)
        for b, d in enumerate(transmit_delays(modulation, qam64)):
            bits[:min(d, cells), b] = rng.integers(0, 2, min(d, cells))
        noise_i = rng.normal(0.0, sigma, cells)
        noise_q = rng.normal(0.0, sigma, cells)
        if modulation == MOD_DQPSK:
            steps = np.array(DQPSK_MAP)[2 * bits[:, 0] + bits[:, 1]]
            phase = np.zeros(cells, int)
            for n in range(cells):
                phase[n] = ((phase[n - symbol_cells] if n >= symbol_cells else 0) + steps[n]) % 8
            ideal_i = DQPSK_AMPLITUDE * np.cos(np.pi / 4 * phase)
            ideal_q = DQPSK_AMPLITUDE * np.sin(np.pi / 4 * phase)
        else:
            step = GRID[modulation]
            ideal_i = step * mapping.axis_levels(bits[:, 0::2])
            ideal_q = step * mapping.axis_levels(bits[:, 1::2])
        self.i = np.clip(np.rint(ideal_i + noise_i), -128, 127).astype(int)
        self.q = np.clip(np.rint(ideal_q + noise_q), -128, 127).astype(int)
        self.csi = csi_pick(cells)
        self.valid = (rng.random(cells) >= invalid_prob).astype(int)
        # a frame is whole symbols and whole puncture periods, and starts after the line fill
        if modulation == MOD_DQPSK:
            frame = symbol_cells * -(-LINE // symbol_cells)
            first = frame
        else:
            frame, first = FRAME_CELLS, LINE
        self.frame = np.array([(n >= first and (n - first) % frame == 0) for n in range(cells)], int)

    def step_bits(self, start_cell, step):
        """Coded bits of a step, counted from the start at start_cell."""
        pbits = len(ORDER[self.rate])
        first_bit = BITS[self.modulation] * (start_cell - LINE)
        t = first_bit // pbits * STEPS_PER_PERIOD[self.rate] + step
        return int(self.x[t]), int(self.y[t])


def weigh(delta, csi, shift):
    if csi == 0:
        return 0
    factor = (181 if csi & 1 else 128) << (csi >> 1)
    m = min(7, (abs(delta) * factor + (1 << (shift + 6))) >> (shift + 7))
    return m if delta > 0 else -m if delta < 0 else 0


def axis_label(level, modulation):
    """Bits of an odd PAM level, sign bit first, outside in."""
    bits = [int(level < 0)]
    if modulation == MOD_16QAM:
        bits.append(int(abs(level) == 1))
    elif modulation == MOD_64QAM:
        bits.append(int(abs(level) in (1, 3)))
        bits.append(int(abs(level) in (3, 5)))
    return bits


def qam_llrs(i, q, csi, modulation):
    out = []
    grid = GRID[modulation]
    shift = LLR_SHIFT[modulation]
    levels = [s * mag for mag in LEVELS[modulation] for s in (1, -1)]
    for b in range(BITS[modulation]):
        v = i if b % 2 == 0 else q
        dist = {0: [], 1: []}
        for level in levels:
            dist[axis_label(level, modulation)[b // 2]].append((v - level * grid) ** 2)
        out.append(weigh(min(dist[1]) - min(dist[0]), csi, shift))
    return out


def dqpsk_llrs(cell, prev, csi, phase_map):
    i, q = cell
    ip, qp = prev
    zi = i * ip + q * qp
    zq = q * ip - i * qp
    a, b = zi + zq, zi - zq
    u = [(a, -b, -a, b)[(entry >> 1) & 3] for entry in phase_map]
    d0 = max(u[0], u[1]) - max(u[2], u[3])
    d1 = max(u[0], u[2]) - max(u[1], u[3])
    return [weigh(d0, csi, LLR_SHIFT[MOD_DQPSK]), weigh(d1, csi, LLR_SHIFT[MOD_DQPSK])]


class Context:
    def __init__(self):
        self.running = False
        self.mod = self.rate = None
        self.first = self.last = self.position = 0
        self.reference = False
        self.count = 0
        self.lines = []
        self.pointers = []
        self.phase = 0
        self.hold = 0
        self.start_cell = 0
        self.steps = 0
        self.line_ram = {}


class Model:
    """doc/demap.rst, written without the RTL."""

    def __init__(self, layers, segments_max):
        self.layers = layers
        self.segments_max = segments_max
        self.ctx = [Context() for _ in range(layers)]
        self.params = [[(MOD_NONE, 7, 0)] * 3 for _ in range(2)]
        self.mode = 0
        self.prev = {}
        self.expect = []
        self.recent = [[] for _ in range(layers)]
        self.qam64 = [0] * 6
        self.dqpsk = [0] * 4

    def restart(self, layer):
        self.ctx[layer] = Context()
        for cell_steps in self.recent[layer][-KILL_WINDOW:]:
            for index in cell_steps:
                self.expect[index][5] = 1
        self.recent[layer] = []

    def reset(self):
        for layer in range(self.layers):
            self.restart(layer)

    def span(self, slot, layer):
        nc = data_carriers(self.mode)
        below = sum(self.params[slot][k][2] for k in range(min(layer, self.layers)))
        own = self.params[slot][layer][2]
        ok = own > 0 and below + own <= self.segments_max
        return below * nc, below * nc + own * nc - 1, ok

    def startable(self, mod, rate, span_ok, fs, valid):
        if not (fs and valid and rate in RATE_NAME):
            return False
        if mod == MOD_64QAM:
            return sum(LINE - d for d in self.qam64) <= LINE_DEPTH
        if mod == MOD_DQPSK:
            return span_ok
        return mod in (MOD_QPSK, MOD_16QAM)

    def cell(self, layer, fs, epoch, valid, i, q, csi, tx, cell_index, hard, frame=0):
        if layer >= self.layers:
            return
        c = self.ctx[layer]
        slot = epoch & 1
        mod, rate, _ = self.params[slot][layer]
        first, last, span_ok = self.span(slot, layer)
        startable = self.startable(mod, rate, span_ok, fs, valid)
        changed = (mod, rate) != (c.mod, c.rate) or (
            mod == MOD_DQPSK and (first, last) != (c.first, c.last))
        if not c.running:
            action = "start" if startable else "drop"
        elif fs and changed:
            action = "start" if startable else "stop"
        else:
            action = "next"
        if action in ("drop", "stop"):
            c.running = c.running and action != "stop"
            made = []
            if action == "stop":
                # end-of-stream marker: an invalid step with the frame start
                made.append(len(self.expect))
                self.expect.append([layer, 1, epoch, 0, 0, 0, 0, 0, 0, frame, 0])
            self.recent[layer].append(made)
            return
        if action == "start":
            c.running = True
            c.mod, c.rate = mod, rate
            c.first, c.last, c.reference = first, last, False
            lengths = [LINE - d for d in transmit_delays(mod, self.qam64)]
            bases = [sum(lengths[:b]) for b in range(len(lengths))]
            c.lines = [(bases[b], n) for b, n in enumerate(lengths)]
            c.pointers = [0] * len(lengths)
            c.count = 0
            c.start_cell = cell_index
            c.steps = 0

        # soft bits
        if c.mod == MOD_DQPSK:
            position = c.first if fs else c.position
            prev_i, prev_q, prev_csi = self.prev.get(position, (0, 0, 0))
            weight = min(csi, prev_csi) if (valid and c.reference) else 0
            soft = dqpsk_llrs((i, q), (prev_i, prev_q), weight, self.dqpsk)
            self.prev[position] = (i, q, csi if valid else 0)
            if position == c.last:
                c.position, c.reference = c.first, True
            else:
                c.position = position + 1
        else:
            soft = qam_llrs(i, q, csi if valid else 0, c.mod)

        # bit deinterleaving
        bits = []
        line_ram = c.line_ram
        for b, value in enumerate(soft):
            base, length = c.lines[b]
            if length == 0:
                bits.append(value)
                continue
            address = base + c.pointers[b]
            bits.append(line_ram.get(address, 0) if c.count >= length else 0)
            line_ram[address] = value
            c.pointers[b] = 0 if c.pointers[b] + 1 == length else c.pointers[b] + 1
        c.count = min(LINE, c.count + 1)

        # depuncturing
        order = ORDER[RATE_NAME[c.rate]]
        frame_pending = fs
        made = []
        for k, bit in enumerate(bits):
            phase = 0 if (k == 0 and fs) else c.phase
            if phase == 0:
                c.hold = bit
            else:
                if order[phase] == "X":
                    g1, g2 = bit, 0
                else:
                    g1, g2 = (c.hold if phase == 1 else 0), bit
                x = y = 0
                step_hard = (hard and tx is not None and tx.rate == RATE_NAME[c.rate]
                             and tx.modulation == c.mod)
                if step_hard:
                    x, y = tx.step_bits(c.start_cell, c.steps)
                made.append(len(self.expect))
                self.expect.append([layer, int(frame_pending), epoch, g1, g2, 0, int(step_hard),
                                    x, y, frame, 1])
                frame_pending = False
                c.steps += 1
            c.phase = (phase + 1) % len(order)
        self.recent[layer].append(made)
        self.recent[layer] = self.recent[layer][-KILL_WINDOW:]

    def in_use(self, modulation):
        return any(c.running and c.mod == modulation for c in self.ctx)

    def table(self, write, table, index, data):
        if table == TABLE_QAM64_DELAY:
            store, limit, width = self.qam64, 6, 7
        else:
            store, limit, width = self.dqpsk, 4, 3
        if index >= limit:
            return 1, 0
        if write:
            value = data & ((1 << width) - 1)
            if table == TABLE_QAM64_DELAY and (value > LINE or self.in_use(MOD_64QAM)):
                return 1, 0
            if table == TABLE_DQPSK_MAP and (value % 2 == 0 or self.in_use(MOD_DQPSK)):
                return 1, 0
            store[index] = value
            return 0, 0
        return 0, store[index]

    def clear_tables(self):
        self.qam64 = [0] * 6
        self.dqpsk = [0] * 4


def csi_picker(rng, zero_prob, low, high):
    def pick(n):
        values = rng.integers(low, high + 1, n)
        values[rng.random(n) < zero_prob] = 0
        return values
    return pick


def interleave_runs(rng, lengths):
    """Global order of (layer, cell index) in random runs per layer."""
    pos = [0] * len(lengths)
    order = []
    while any(pos[k] < lengths[k] for k in range(len(lengths))):
        live = [k for k in range(len(lengths)) if pos[k] < lengths[k]]
        k = int(rng.choice(live))
        run = int(rng.integers(1, 49))
        for _ in range(min(run, lengths[k] - pos[k])):
            order.append((k, pos[k]))
            pos[k] += 1
    return order


def test(layers, cells=3000, sigma=3.0, csi=(12, 15), zero=0.0, invalid=0.0, mode=0,
         segments=None, segments_max=13, qam64=None, **extra):
    return dict(layers=layers, cells=cells, sigma=sigma, csi=csi, zero=zero, invalid=invalid,
                mode=mode, segments=segments or [1] * len(layers), segments_max=segments_max,
                qam64=qam64 or QAM64_DELAYS, extra=extra)


# high-C/N noise per modulation, small enough for error-free hard decisions
HIGH_SIGMA = {"qpsk": 3.0, "16qam": 4.0, "64qam": 2.5, "dqpsk": 5.0}

TESTS = {}
for _mod in ("qpsk", "16qam", "64qam", "dqpsk"):
    for _rate in RATES:
        _name = ("rate" if _mod == "qpsk" else _mod + "_r") + _rate.replace("/", "")
        if _mod == "qpsk":
            _name += "_high"
        TESTS[_name] = test([(_mod, _rate)], cells=3000 if _mod == "qpsk" else 1600,
                            sigma=HIGH_SIGMA[_mod])
TESTS.update({
    "layers3_high": test([("qpsk", "2/3"), ("qpsk", "5/6"), ("qpsk", "1/2")], 2400, csi=(10, 15)),
    "layers3_random": test([("qpsk", "1/2"), ("qpsk", "3/4"), ("qpsk", "7/8")], 2400, 30.0,
                           (0, 15), 0.05, 0.03),
    "mixed3_high": test([("16qam", "2/3"), ("64qam", "7/8"), ("qpsk", "5/6")], 2000, 2.5,
                        (12, 15)),
    # the layers of the hierarchical test case in one coherent group, each on its own scale
    "mixed3_groups": test([("qpsk", "2/3"), ("16qam", "3/4"), ("64qam", "7/8")], 2400, 2.5,
                          (13, 15), segments=[1, 6, 6]),
    "mixed3_dqpsk": test([("qpsk", "3/4"), ("dqpsk", "1/2"), ("64qam", "3/4")], 2400, 2.5,
                         (12, 14), segments=[1, 2, 3]),
    "mixed3_random": test([("64qam", "1/2"), ("16qam", "3/4"), ("dqpsk", "7/8")], 2400, 12.0,
                          (0, 15), 0.05, 0.03, segments=[2, 3, 1]),
    "dqpsk_mode3": test([("dqpsk", "2/3")], 2400, 5.0, mode=2, segments=[1]),
    "dqpsk_oversize": test([("qpsk", "1/2"), ("dqpsk", "1/2")], 1200, 5.0, segments=[12, 2]),
    "dqpsk_mode2_b": test([("qpsk", "1/2"), ("dqpsk", "3/4")], 2400, 5.0, mode=1,
                          segments=[2, 1]),
    "restart": test([("qpsk", "1/2"), ("16qam", "3/4"), ("64qam", "7/8")], 3000, 12.0, (6, 15),
                    0.02, 0.02, restarts=6),
    "restart_dqpsk": test([("dqpsk", "1/2"), ("dqpsk", "5/6"), ("qpsk", "3/4")], 3000, 12.0,
                          (6, 15), 0.02, 0.02, segments=[1, 1, 2], restarts=6),
    "dp_reset": test([("64qam", "5/6"), ("dqpsk", "2/3"), ("qpsk", "1/2")], 3000, 12.0, (6, 15),
                     0.02, 0.02, resets=3),
    "param_change": test([("qpsk", "1/2"), ("16qam", "3/4"), ("qpsk", "7/8")], 3000, 12.0,
                         (6, 15), 0.02, 0.02, params=True),
    # the same, with the first frame start of B and C under each new epoch invalid, as zk_tdi
    # gives it while its lines refill: each stops with the end-of-stream marker and starts
    # again at its next frame start
    "param_stop": test([("qpsk", "1/2"), ("16qam", "3/4"), ("qpsk", "7/8")], 3000, 12.0,
                       (6, 15), 0.02, 0.0, params=True, stop_invalid=True),
    "out_stall": test([("64qam", "7/8"), ("qpsk", "1/2"), ("dqpsk", "3/4")], 1200, 12.0,
                      (6, 15), 0.02, 0.02),
    "throughput_1": test([("qpsk", "1/2")], 4000),
    "throughput_3": test([("qpsk", "1/2"), ("qpsk", "3/4"), ("qpsk", "7/8")], 2000),
    "throughput_16qam": test([("16qam", "3/4")], 2000, 4.0),
    "throughput_64qam": test([("64qam", "7/8")], 2000, 2.5),
    "throughput_dqpsk": test([("dqpsk", "1/2")], 2000, 5.0),
    # six delayed 64QAM branches of 60 cells each, and a table whose lines exceed 360
    "64qam_six_lines": test([("64qam", "5/6")], 1600, 2.5, qam64=[60] * 6),
    "throughput_64qam_six": test([("64qam", "7/8")], 2000, 2.5, qam64=[60] * 6),
    "64qam_oversize": test([("qpsk", "1/2"), ("64qam", "1/2")], 1200, 2.5,
                           qam64=[0, 0, 0, 0, 0, 24]),
    "table_streaming": test([("64qam", "7/8")], 2000, 2.5),
    "table": test([("64qam", "1/2"), ("dqpsk", "1/2")], 1200, 2.5, table=True),
    # one layer, for the small build
    "single_restart": test([("qpsk", "3/4")], 3000, 20.0, (6, 15), 0.02, 0.02, restarts=4),
    "single_dp_reset": test([("qpsk", "5/6")], 3000, 20.0, (6, 15), 0.02, 0.02, resets=3),
    "single_64qam_restart": test([("64qam", "2/3")], 3000, 2.5, (6, 15), 0.02, 0.02,
                                 restarts=4),
    "single_table": test([("64qam", "1/2")], 1200, 2.5, table=True),
    "single_dqpsk": test([("dqpsk", "7/8")], 2400, 5.0, mode=2, segments_max=1),
})


def table_ops(rng, model, ops, count):
    for _ in range(count):
        table = int(rng.choice([TABLE_QAM64_DELAY, TABLE_DQPSK_MAP]))
        write = int(rng.random() < 0.5)
        index = int(rng.choice([0, 1, 2, 3, 4, 5, 6, 15, 16, 300]))
        if table == TABLE_QAM64_DELAY:
            data = int(rng.choice([0, 24, 48, 96, 120, 121, 127, 0xFFFF_FF18]))
        else:
            data = int(rng.integers(0, 1 << 32))
        err, rdata = model.table(write, table, index, data)
        ops.append([4, write, table, index, data, err, rdata, 0, 0])


def load_tables(model, ops, qam64):
    for index, delay in enumerate(qam64):
        err, _ = model.table(1, TABLE_QAM64_DELAY, index, delay)
        ops.append([4, 1, TABLE_QAM64_DELAY, index, delay, err, 0, 0, 0])
    for index, step in enumerate(DQPSK_MAP):
        err, _ = model.table(1, TABLE_DQPSK_MAP, index, step)
        ops.append([4, 1, TABLE_DQPSK_MAP, index, step, err, 0, 0, 0])


def publish(model, ops, slot, layer, entry):
    model.params[slot][layer] = entry
    ops.append([3, slot, layer, entry[0], entry[1], entry[2], 0, 0, 0])


def build(name, seed):
    spec = TESTS[name]
    extra = spec["extra"]
    rng = np.random.default_rng(seed)
    layers = len(spec["layers"])
    hard = spec["sigma"] <= 10.0
    pick = csi_picker(rng, spec["zero"], *spec["csi"])
    nc = data_carriers(spec["mode"])
    tx = []
    for k, (mod, rate) in enumerate(spec["layers"]):
        tx.append(LayerTx(rng, MODS[mod], rate, spec["cells"], spec["sigma"], pick,
                          spec["invalid"], nc * spec["segments"][k], spec["qam64"]))
    model = Model(3, spec["segments_max"])
    ops = []
    uses_dqpsk = (any(mod == "dqpsk" for mod, _ in spec["layers"]) or extra.get("table")
                  or extra.get("params"))
    if uses_dqpsk:
        model.mode = spec["mode"]
        ops.append([7, spec["mode"], 0, 0, 0, 0, 0, 0, 0])
    load_tables(model, ops, spec["qam64"])

    # published sets: both slots equal, unused layers without modulation
    for slot in range(2):
        for layer in range(3):
            if layer < layers:
                mod, rate = spec["layers"][layer]
                entry = (MODS[mod], RATES[rate], spec["segments"][layer])
            else:
                entry = (MOD_NONE, 7, 0)
            publish(model, ops, slot, layer, entry)

    if extra.get("table"):
        table_ops(rng, model, ops, 40)
        load_tables(model, ops, spec["qam64"])

    order = interleave_runs(rng, [spec["cells"]] * layers)
    events = {}
    if extra.get("restarts"):
        for _ in range(extra["restarts"]):
            events.setdefault(int(rng.integers(len(order) // 6, len(order))), []).append(
                ("restart", int(rng.integers(0, layers))))
    if extra.get("resets"):
        picks = sorted(int(rng.integers(len(order) // 6, len(order))) for _ in range(extra["resets"]))
        for k, at in enumerate(picks):
            events.setdefault(at, []).append(("full" if k == 1 else "dp", 0))
    if extra.get("table"):
        for at in (len(order) // 3, 2 * len(order) // 3):
            events.setdefault(at, []).append(("tables", 0))
        events.setdefault(len(order) // 2, []).append(("full", 0))
        events.setdefault(len(order) // 2 + 1, []).append(("load", 0))
    param_at = len(order) // 3 if extra.get("params") else -1
    param_back = 2 * len(order) // 3 if extra.get("params") else -1

    epoch = 0
    stop_due = [False] * layers
    frame_number = [0] * layers
    hard_layers = [hard] * layers
    since_frame = [10 ** 6] * layers
    for at, (layer, n) in enumerate(order):
        for kind, arg in events.get(at, []):
            if kind == "restart":
                # restarts only where no frame start is among the cells that may be dropped
                if since_frame[arg] <= KILL_WINDOW + 2:
                    continue
                ops.append([1, arg, 0, 0, 0, 0, 0, 0, 0])
                model.restart(arg)
            elif kind in ("dp", "full"):
                if min(since_frame) <= KILL_WINDOW + 2:
                    continue
                ops.append([2 if kind == "dp" else 6, int(rng.integers(1, 6)), 0, 0, 0, 0, 0, 0, 0])
                model.reset()
                if kind == "full":
                    model.clear_tables()
                    if not extra.get("table"):
                        load_tables(model, ops, spec["qam64"])
            elif kind == "tables":
                table_ops(rng, model, ops, 12)
            elif kind == "load":
                load_tables(model, ops, spec["qam64"])
        if at == param_at or at == param_back:
            # next epoch: B changes rate, C leaves QPSK for 64QAM and then for DQPSK
            epoch = (epoch + 1) & 15
            slot = epoch & 1
            for k in range(3):
                model.params[slot][k] = model.params[slot ^ 1][k]
            if at == param_at:
                model.params[slot][1] = (MOD_16QAM, RATES["1/2"], 1)
                model.params[slot][2] = (MOD_64QAM, RATES["7/8"], 1)
            else:
                model.params[slot][2] = (MOD_DQPSK, RATES["2/3"], 1)
            hard_layers[1] = hard_layers[2] = False
            for k in range(3):
                publish(model, ops, slot, k, model.params[slot][k])
            if extra.get("stop_invalid"):
                stop_due[1] = at == param_at
                stop_due[2] = True
        t = tx[layer]
        fs = int(t.frame[n])
        valid = int(t.valid[n])
        if fs and stop_due[layer]:
            valid = 0
            stop_due[layer] = False
        since_frame[layer] = 0 if fs else since_frame[layer] + 1
        # the frame number travels with each step as the epoch does
        if fs:
            frame_number[layer] = int(rng.integers(0, 4))
        cell = [0, layer, fs, epoch, valid, int(t.i[n]), int(t.q[n]), int(t.csi[n]),
                frame_number[layer]]
        ops.append(cell)
        model.cell(layer, fs, epoch, valid, int(t.i[n]), int(t.q[n]), int(t.csi[n]), t,
                   n, hard_layers[layer], frame_number[layer])
    return ops, model.expect, uses_dqpsk


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=None)
    args = parser.parse_args()
    name = args.test
    if name not in TESTS:
        raise SystemExit(f"unknown test {name}")
    seed = args.seed if args.seed is not None else sum(map(ord, name))
    ops, expect, uses_dqpsk = build(name, seed)

    # expected steps recomputed by the bit-true model, where it has every feature the test uses
    scale_probe = [(v, mod) for mod in (MOD_QPSK, MOD_16QAM, MOD_64QAM) for v in (16, 48, 64, 96)]
    old_scale = any(bittrue_demap.llr(v, 0, mod, 9, 1) != qam_llrs(v, v, 9, mod)[0]
                    for v, mod in scale_probe)
    if uses_dqpsk and MOD_DQPSK not in bittrue_demap.Demap(3).built:
        print("bit-true model: no DQPSK detection yet, steps compared with this file's model only")
    elif old_scale:
        print("bit-true model: LLR divisors of an earlier doc/demap.rst, "
              "steps compared with this file's model only")
    else:
        problems = bittrue_demap.compare_bench(ops, expect)
        for line in problems[:10]:
            print(f"bit-true model: {line}")
        if problems:
            raise SystemExit(f"{name}: {len(problems)} differences from the bit-true model of "
                             "doc/demap.rst")

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "input.txt", "w") as f:
        for op in ops:
            f.write(" ".join(str(int(v)) for v in op) + "\n")
    with open(out / "expect.txt", "w") as f:
        for step in expect:
            f.write(" ".join(str(int(v)) for v in step) + "\n")
    steps = len(expect)
    hard = sum(1 for s in expect if s[6])
    nonzero = sum(1 for s in expect if s[3] or s[4])
    print(f"{name}: {len(ops)} commands, {steps} steps, {nonzero} not erased, {hard} with coded bits")


if __name__ == "__main__":
    main()
