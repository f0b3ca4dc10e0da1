#!/usr/bin/env python3
"""Stimulus and expected steps for the zk_demap bench.

Every layer carries random bits through the K=7 (171, 133) encoder, the
puncturing of its rate, the QPSK bit interleaver (b1 delayed 120 cells) and
QPSK mapping on the cell grid of doc/chest.rst, with Gaussian noise and random
CSI. The layers' cells are interleaved in random runs. The expected steps come
from this file's own implementation of doc/demap.rst.

input.txt holds one command per line, nine integers each:
  0 layer frame_start epoch valid i q csi 0     cell
  1 layer 0 ...                                 restart pulse
  2 cycles 0 ...                                datapath reset
  3 slot layer modulation rate 0 ...            published parameter set entry
  4 write table index data err rdata 0 0        table request and its response
  5 cycles 0 ...                                idle input
  6 cycles 0 ...                                full reset
expect.txt holds one step per line:
  layer frame_start epoch g1 g2 optional hard x y
"""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from zkmodel import coding  # noqa: E402
from zkmodel.bittrue import demap as bittrue_demap  # noqa: E402

MOD_DQPSK, MOD_QPSK, MOD_16QAM, MOD_64QAM, MOD_NONE = 0, 1, 2, 3, 7
RATES = {"1/2": 0, "2/3": 1, "3/4": 2, "5/6": 3, "7/8": 4}
RATE_NAME = {v: k for k, v in RATES.items()}
TABLE_QAM64_DELAY = 4
TABLE_DQPSK_MAP = 5

LINE = 120
GRID = 64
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


def qpsk_llr(value, csi, valid):
    if not valid or csi == 0:
        return 0
    mag = min(7, (abs(value) * (1 << csi) + (1 << 11)) >> 12)
    return -mag if value < 0 else mag


class LayerTx:
    """Transmitted QPSK cells of one layer, frame start every FRAME_CELLS."""

    def __init__(self, rng, rate, cells, sigma, csi_pick, invalid_prob):
        self.rate = rate
        pbits = len(ORDER[rate])
        rows = cells
        info_steps = (2 * rows // pbits + 1) * STEPS_PER_PERIOD[rate]
        info = rng.integers(0, 2, info_steps).astype(np.uint8)
        x, y = coding.conv_encode(info)
        self.x, self.y = x, y
        coded = coding.puncture(x, y, rate)[:2 * rows]
        row_bits = coded.reshape(-1, 2)
        b0 = row_bits[:, 0]
        b1 = np.concatenate([rng.integers(0, 2, LINE), row_bits[:-LINE, 1]])
        noise_i = rng.normal(0.0, sigma, rows)
        noise_q = rng.normal(0.0, sigma, rows)
        self.i = np.clip(np.rint(GRID * (1 - 2.0 * b0) + noise_i), -127, 127).astype(int)
        self.q = np.clip(np.rint(GRID * (1 - 2.0 * b1) + noise_q), -127, 127).astype(int)
        self.csi = csi_pick(rows)
        self.valid = (rng.random(rows) >= invalid_prob).astype(int)
        self.frame = np.array([(n >= LINE and (n - LINE) % FRAME_CELLS == 0) for n in range(rows)],
                              int)

    def step_bits(self, start_cell, step):
        """Coded bits of a step, counted from the start at start_cell."""
        pbits = len(ORDER[self.rate])
        first_bit = 2 * (start_cell - LINE)
        offset = first_bit // pbits * STEPS_PER_PERIOD[self.rate]
        t = offset + step
        return int(self.x[t]), int(self.y[t])


class Context:
    def __init__(self):
        self.running = False
        self.mod = None
        self.rate = None
        self.fill = 0
        self.ptr = 0
        self.line = [0] * LINE
        self.phase = 0
        self.hold = 0
        self.start_cell = 0
        self.steps = 0


class Model:
    """doc/demap.rst, written without the RTL."""

    def __init__(self, layers):
        self.layers = layers
        self.ctx = [Context() for _ in range(layers)]
        self.params = [[(MOD_QPSK, 0)] * 3 for _ in range(2)]
        self.expect = []
        self.recent = [[] for _ in range(layers)]
        self.qam64 = [0] * 6
        self.dqpsk = [0] * 4

    def restart(self, layer):
        c = self.ctx[layer]
        c.running = False
        c.phase = 0
        c.hold = 0
        self.kill(layer)

    def kill(self, layer):
        for cell_steps in self.recent[layer][-KILL_WINDOW:]:
            for index in cell_steps:
                self.expect[index][5] = 1
        self.recent[layer] = []

    def reset(self):
        for layer in range(self.layers):
            self.restart(layer)

    def cell(self, layer, fs, epoch, valid, i, q, csi, tx, cell_index, hard):
        if layer >= self.layers:
            return
        c = self.ctx[layer]
        mod, rate = self.params[epoch & 1][layer]
        startable = fs and valid and mod == MOD_QPSK and rate in RATE_NAME
        if not c.running:
            action = "start" if startable else "drop"
        elif fs and (mod, rate) != (c.mod, c.rate):
            action = "start" if startable else "stop"
        else:
            action = "next"
        if action == "drop":
            self.recent[layer].append([])
            return
        if action == "stop":
            c.running = False
            self.recent[layer].append([])
            return
        if action == "start":
            c.running = True
            c.mod, c.rate = mod, rate
            c.fill = 0
            c.ptr = 0
            c.start_cell = cell_index
            c.steps = 0
        l0 = qpsk_llr(i, csi, valid)
        l1 = qpsk_llr(q, csi, valid)
        b0 = c.line[c.ptr] if c.fill >= LINE else 0
        c.line[c.ptr] = l0
        c.ptr = (c.ptr + 1) % LINE
        c.fill = min(LINE, c.fill + 1)

        order = ORDER[RATE_NAME[c.rate]]
        frame_pending = fs
        made = []
        for k, bit in enumerate((b0, l1)):
            phase = 0 if (k == 0 and fs) else c.phase
            if phase == 0:
                c.hold = bit
            else:
                if order[phase] == "X":
                    g1, g2 = bit, 0
                else:
                    g1, g2 = (c.hold if phase == 1 else 0), bit
                x = y = 0
                step_hard = hard and tx is not None and tx.rate == RATE_NAME[c.rate]
                if step_hard:
                    x, y = tx.step_bits(c.start_cell, c.steps)
                made.append(len(self.expect))
                self.expect.append([layer, int(frame_pending), epoch, g1, g2, 0, int(step_hard),
                                    x, y])
                frame_pending = False
                c.steps += 1
            c.phase = (phase + 1) % len(order)
        self.recent[layer].append(made)
        self.recent[layer] = self.recent[layer][-KILL_WINDOW:]

    def table(self, write, table, index, data):
        if table == TABLE_QAM64_DELAY:
            store, limit, width = self.qam64, 6, 7
        else:
            store, limit, width = self.dqpsk, 4, 3
        if index >= limit:
            return 1, 0
        if write:
            value = data & ((1 << width) - 1)
            if table == TABLE_QAM64_DELAY and value > LINE:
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


TESTS = {
    # name: rates per layer, cells per layer, sigma, csi range, csi 0 and invalid share, extras
    "rate12_high": (["1/2"], 3000, 6.0, (7, 9), 0.0, 0.0, {}),
    "rate23_high": (["2/3"], 3000, 6.0, (7, 9), 0.0, 0.0, {}),
    "rate34_high": (["3/4"], 3000, 6.0, (7, 9), 0.0, 0.0, {}),
    "rate56_high": (["5/6"], 3000, 6.0, (7, 9), 0.0, 0.0, {}),
    "rate78_high": (["7/8"], 3000, 6.0, (7, 9), 0.0, 0.0, {}),
    "layers3_high": (["2/3", "5/6", "1/2"], 2400, 6.0, (6, 10), 0.0, 0.0, {}),
    "layers3_random": (["1/2", "3/4", "7/8"], 2400, 30.0, (0, 15), 0.05, 0.03, {}),
    "restart": (["1/2", "3/4", "7/8"], 3000, 20.0, (3, 11), 0.02, 0.02, {"restarts": 6}),
    "dp_reset": (["5/6", "2/3", "1/2"], 3000, 20.0, (3, 11), 0.02, 0.02, {"resets": 3}),
    "param_change": (["1/2", "3/4", "7/8"], 3000, 20.0, (3, 11), 0.02, 0.02, {"params": True}),
    "out_stall": (["7/8", "1/2", "3/4"], 1200, 20.0, (3, 11), 0.02, 0.02, {}),
    "throughput_1": (["1/2"], 4000, 6.0, (7, 9), 0.0, 0.0, {}),
    "throughput_3": (["1/2", "3/4", "7/8"], 2000, 6.0, (7, 9), 0.0, 0.0, {}),
    "table": (["1/2"], 600, 6.0, (7, 9), 0.0, 0.0, {"table": True}),
    # one layer, for the small build
    "single_restart": (["3/4"], 3000, 20.0, (3, 11), 0.02, 0.02, {"restarts": 4}),
    "single_dp_reset": (["5/6"], 3000, 20.0, (3, 11), 0.02, 0.02, {"resets": 3}),
}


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


def build(name, seed):
    rates, cells, sigma, csi_range, zero_prob, invalid_prob, extra = TESTS[name]
    rng = np.random.default_rng(seed)
    layers = len(rates)
    hard = sigma <= 10.0
    pick = csi_picker(rng, zero_prob, *csi_range)
    tx = [LayerTx(rng, r, cells, sigma, pick, invalid_prob) for r in rates]
    model = Model(3)
    ops = []

    # published sets: both slots equal, unused layers without modulation
    for slot in range(2):
        for layer in range(3):
            if layer < layers:
                entry = (MOD_QPSK, RATES[rates[layer]])
            else:
                entry = (MOD_NONE, 7)
            model.params[slot][layer] = entry
            ops.append([3, slot, layer, entry[0], entry[1], 0, 0, 0, 0])

    if extra.get("table"):
        table_ops(rng, model, ops, 40)

    order = interleave_runs(rng, [cells] * layers)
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
    param_at = len(order) // 3 if extra.get("params") else -1
    param_back = 2 * len(order) // 3 if extra.get("params") else -1

    epoch = 0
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
            elif kind == "tables":
                table_ops(rng, model, ops, 12)
        if at == param_at or at == param_back:
            # next epoch: layer B changes rate, layer C leaves for 16QAM and comes back
            epoch = (epoch + 1) & 15
            slot = epoch & 1
            for k in range(3):
                model.params[slot][k] = model.params[slot ^ 1][k]
            if at == param_at:
                model.params[slot][1] = (MOD_QPSK, RATES["1/2"])
                model.params[slot][2] = (MOD_16QAM, RATES["7/8"])
                hard_layers[1] = hard_layers[2] = False
            else:
                model.params[slot][2] = (MOD_QPSK, RATES["7/8"])
            for k in range(3):
                ops.append([3, slot, k, model.params[slot][k][0], model.params[slot][k][1], 0, 0,
                            0, 0])
        t = tx[layer]
        fs = int(t.frame[n])
        since_frame[layer] = 0 if fs else since_frame[layer] + 1
        cell = [0, layer, fs, epoch, int(t.valid[n]), int(t.i[n]), int(t.q[n]), int(t.csi[n]), 0]
        ops.append(cell)
        model.cell(layer, fs, epoch, int(t.valid[n]), int(t.i[n]), int(t.q[n]), int(t.csi[n]), t,
                   n, hard_layers[layer])
    return ops, model.expect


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
    ops, expect = build(name, seed)

    # expected steps recomputed by the independent bit-true model
    problems = bittrue_demap.compare_bench(ops, expect)
    for line in problems[:10]:
        print(f"bit-true model: {line}")
    if problems:
        raise SystemExit(f"{name}: {len(problems)} differences from the bit-true model of doc/demap.rst")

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
    print(f"{name}: {len(ops)} commands, {steps} steps, {hard} with coded bits")


if __name__ == "__main__":
    main()
