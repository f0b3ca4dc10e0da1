#!/usr/bin/env python3
"""Stimulus and expected cells for the zk_fdi bench.

Random cells of each symbol are frequency-interleaved with the Python model
(zkmodel.interleave) and sent in the order zk_chest uses, segments from the
lowest frequency and carriers in increasing order. The expected file holds the
un-interleaved cells of every received segment in segment and carrier order,
with their tags, as doc/fdi.rst specifies, and the cells of a QPSK or 16QAM
layer of a mixed coherent group back on their own scale. The mer tests send
noisy constellation points instead, on the scale zk_chest gives them, and the
expected file ends with the MER registers of the bit-true model.

in.txt lines:
  T write index wdata err rdata   table access (hex data), started beside the stream
  J                               wait until table accesses are done
  U                               release the datapath reset
  P slot partial (mod rate il seg) x 3   published parameter set
  M mode                          transmission mode code
  C data ss fs symbol carrier segment epoch impulse valid
  R cycles                        datapath reset for that many cycles
  F cycles                        full reset for that many cycles, the datapath reset
                                  stays until the next U
  G cycles                        idle gap
exp.txt lines:
  O data ss fs symbol carrier segment layer epoch impulse valid
  X                               datapath reset, later lines belong to the next phase
  E mer_a mer_b mer_c             MER registers at the end, -1 where the model leaves one open
"""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from zkmodel import interleave  # noqa: E402
from zkmodel import params as P  # noqa: E402
from zkmodel import tables  # noqa: E402
from zkmodel.bittrue import fdi as bittrue_fdi  # noqa: E402

MOD_NONE = 7
RATE_NONE = 7
UNUSED_SEGMENTS = 15
# KQ of doc/chest.rst, the 64QAM scale is that of a mixed coherent group
KQ = {"qpsk": 7723, "16qam": 17270, "64qam": 17697}
NORM = {"qpsk": 2, "16qam": 10, "64qam": 42}
LEVELS = {"qpsk": 1, "16qam": 3, "64qam": 7}


def layers(*spec):
    return [P.Layer(modulation=m, rate="1/2", interleave=1, segments=n) for m, n in spec]


ONE13 = dict(layers=layers(("64qam", 13)), partial=False)
THREE = dict(layers=layers(("qpsk", 1), ("dqpsk", 5), ("16qam", 7)), partial=True)
SPLIT = dict(layers=layers(("64qam", 3), ("dqpsk", 4), ("qpsk", 6)), partial=False)
DIFF = dict(layers=layers(("dqpsk", 4), ("dqpsk", 9)), partial=False)
PARTIAL_DIFF = dict(layers=layers(("dqpsk", 1), ("dqpsk", 12)), partial=True)
CENTER = dict(layers=layers(("qpsk", 1), ("64qam", 12)), partial=True)
MER_MIXED = dict(layers=layers(("64qam", 4), ("16qam", 4), ("qpsk", 5)), partial=False)
MER_PARTIAL = dict(layers=layers(("qpsk", 1), ("16qam", 6), ("64qam", 6)), partial=True)
MER_SINGLE = dict(layers=layers(("16qam", 5), ("16qam", 8)), partial=False)
MER_SMALL = dict(layers=layers(("16qam", 1), ("64qam", 12)), partial=True)


def group_mixed(cfg):
    mods = {l.modulation for k, l in enumerate(cfg.layers)
            if not (cfg.partial and k == 0) and l.segments and l.modulation != "dqpsk"}
    return len(mods) > 1


def own_scale(cfg, segment):
    """Modulation whose scale zk_chest gives a cell of this segment."""
    owner = cfg.segment_layer()
    modulation = cfg.layers[owner[segment]].modulation
    if group_mixed(cfg) and modulation != "dqpsk" and not (cfg.partial and segment == 0):
        return "64qam"
    return modulation


def expected_data(cfg, segment, data):
    """The output cell, on the scale of its own layer's modulation."""
    modulation = cfg.layers[cfg.segment_layer()[segment]].modulation
    if modulation in ("qpsk", "16qam") and own_scale(cfg, segment) == "64qam":
        return bittrue_fdi.rescale_cell(data, bittrue_fdi.SCALE[P.MOD_CODE[modulation]])
    return data


def config(mode, shape):
    return P.Config(mode=mode, gi=1, layers=list(shape["layers"]), partial=shape["partial"])


class Bench:
    def __init__(self, seed, segments):
        self.rng = np.random.default_rng(seed)
        self.segments = segments
        self.inp = []
        self.exp = []

    def table_load(self):
        # the model's table writer, so its entry format is checked against doc/fdi.rst
        for index, data in tables.table_contents()["TABLE_CARRIER_RAND"]:
            self.inp.append(f"T 1 {index:x} {data:x} 0 0")
        self.inp.append("J")

    def table(self, write, index, wdata, err, rdata):
        self.inp.append(f"T {int(write)} {index:x} {wdata:x} {int(err)} {rdata:x}")

    def param(self, slot, cfg):
        fields = [str(slot), str(int(cfg.partial))]
        for k in range(3):
            if k < len(cfg.layers):
                layer = cfg.layers[k]
                fields += [str(P.MOD_CODE[layer.modulation]), str(P.RATE_CODE[layer.rate]),
                           str(layer.interleave), str(layer.segments)]
            else:
                fields += [str(MOD_NONE), str(RATE_NONE), "0", str(UNUSED_SEGMENTS)]
        self.inp.append("P " + " ".join(fields))

    def mode(self, mode):
        self.inp.append(f"M {mode - 1}")

    def noisy_cells(self, cfg, mer_db):
        """Constellation points of every segment's layer with Gaussian noise of the given
        MER per layer, on the scale zk_chest uses, with CSI 0 on one cell in 16."""
        nc = P.seg_data_carriers(cfg.mode)
        owner = cfg.segment_layer()
        words = np.zeros(P.SEGMENTS * nc, dtype=np.int64)
        for s in range(P.SEGMENTS):
            if owner[s] is None:
                continue
            modulation = cfg.layers[owner[s]].modulation
            top = LEVELS[modulation]
            # a point x of unit mean power lands at 3 K x / 8, K = KQ / 64
            gain = 3 * KQ[own_scale(cfg, s)] / 512 / np.sqrt(NORM[modulation])
            sigma = np.sqrt(10 ** (-mer_db[owner[s]] / 10) / 2)
            for axis in range(2):
                level = 2 * self.rng.integers(0, top + 1, nc) - top
                value = gain * (level + sigma * np.sqrt(NORM[modulation]) * self.rng.standard_normal(nc))
                value = np.clip(np.floor(value + 0.5), -127, 127).astype(np.int64)
                words[s * nc:(s + 1) * nc] |= (value & 0xFF) << (12 - 8 * axis)
            csi = self.rng.integers(1, 16, nc)
            csi[self.rng.random(nc) < 1 / 16] = 0
            words[s * nc:(s + 1) * nc] |= csi
        return words

    def cells(self, cfg, received, orig=None):
        """Random cells interleaved with the model, received cells in input order."""
        nc = P.seg_data_carriers(cfg.mode)
        if orig is None:
            orig = self.rng.integers(0, 1 << 20, P.SEGMENTS * nc)
        sent = interleave.frequency_interleave(orig, cfg)
        order = [s for s in P.SEGMENT_ORDER if s in received and s < self.segments]
        return nc, orig, sent, order

    def symbol(self, cfg, symbol, epoch, frame_start=False, received=None, bad=False,
               impulse=False, expect=True, drop_tail=0, orig=None):
        """Send one symbol. bad clears valid and impulse sets the flag on one cell
        each. drop_tail leaves out that many cells at the end of the input. orig
        gives the cells in output order instead of random ones."""
        if received is None:
            received = set(range(self.segments))
        nc, orig, sent, order = self.cells(cfg, received, orig)
        inputs = []
        for seg in order:
            for p in range(nc):
                inputs.append((int(sent[seg * nc + p]), seg * nc + p, seg))
        bad_at = int(self.rng.integers(len(inputs))) if bad else -1
        impulse_at = int(self.rng.integers(len(inputs))) if impulse else -1
        if drop_tail:
            inputs = inputs[:-drop_tail]
        for n, (data, carrier, seg) in enumerate(inputs):
            ss = int(n == 0)
            fs = int(n == 0 and frame_start)
            self.inp.append(f"C {data:x} {ss} {fs} {symbol} {carrier} {seg} {epoch} "
                            f"{int(n == impulse_at)} {int(n != bad_at)}")
        if not expect:
            return
        perm = interleave.frequency_permutation(cfg)
        where = np.argsort(perm)
        owner = cfg.segment_layer()
        first = True
        started = set()
        for s in range(self.segments):
            if s not in received:
                continue
            layer_first = owner[s] not in started
            started.add(owner[s])
            for j in range(nc):
                m = s * nc + j
                source = int(where[m]) // nc
                ok = source in received and source < self.segments
                data = expected_data(cfg, s, int(orig[m])) if ok else 0
                valid = int(ok and not bad)
                fs = int(layer_first and j == 0 and frame_start)
                self.exp.append(f"O {data:x} {int(first)} {fs} {symbol} "
                                f"{m} {s} {owner[s]} {epoch} {int(impulse)} {valid}")
                first = False

    def opener(self, symbol, epoch):
        """A lone symbol_start cell that closes the symbol before it."""
        self.inp.append(f"C 0 1 0 {symbol} 0 0 {epoch} 0 1")

    def reset(self, cycles):
        self.inp.append(f"R {cycles}")
        self.exp.append("X")

    def stray(self, count, symbol, epoch):
        """Cells without symbol_start, dropped before the first symbol opens."""
        for n in range(count):
            self.inp.append(f"C {n:x} 0 0 {symbol} {n + 1} 0 {epoch} 0 1")

    def write(self, out):
        (out / "in.txt").write_text("\n".join(self.inp) + "\n")
        (out / "exp.txt").write_text("\n".join(self.exp) + "\n")


def start(b, cfg, slot=0):
    b.table_load()
    b.param(slot, cfg)
    b.mode(cfg.mode)
    b.inp.append("U")


def frames(b, cfg, count, epoch=0, first_symbol=0, **kw):
    for n in range(count):
        sym = (first_symbol + n) % P.SYMBOLS_PER_FRAME
        b.symbol(cfg, sym, epoch, frame_start=(sym == 0), bad=(n == 1), impulse=(n == 2), **kw)


def test_shape(b, mode, shape, count=4):
    cfg = config(mode, shape)
    start(b, cfg)
    frames(b, cfg, count, first_symbol=203)


def test_switch(b):
    one = config(1, ONE13)
    three = config(3, THREE)
    split = config(2, SPLIT)
    start(b, one)
    frames(b, one, 2, epoch=0, first_symbol=202)
    # new set and mode at the next frame, published before it arrives
    b.param(1, three)
    b.mode(3)
    frames(b, three, 3, epoch=1, first_symbol=0)
    # a frame start with the same epoch keeps the loaded set
    b.param(1, split)
    b.symbol(three, 0, 1, frame_start=True)
    b.param(0, split)
    b.mode(2)
    frames(b, split, 2, epoch=2, first_symbol=0)
    b.param(1, one)
    b.mode(1)
    frames(b, one, 2, epoch=3, first_symbol=0)


def test_missing(b):
    one = config(2, ONE13)
    three = config(2, THREE)
    start(b, one)
    b.symbol(one, 0, 0, frame_start=True)
    # a symbol without segments 5 and 12 closes at the next symbol start
    b.symbol(one, 1, 0, received=set(range(13)) - {5, 12})
    b.symbol(one, 2, 0, received=set(range(13)) - {3})
    b.symbol(one, 3, 0)
    b.param(1, three)
    b.symbol(three, 0, 1, frame_start=True, received=set(range(13)) - {2})
    b.symbol(three, 1, 1)


def frame_starts(b, since):
    """(symbol, segment, layer) of every expected frame start after line since."""
    starts = []
    for line in b.exp[since:]:
        f = line.split()
        if f[0] == "O" and f[3] == "1":
            starts.append((int(f[4]), int(f[6]), int(f[7])))
    return starts


def test_layers3(b):
    three = config(1, THREE)
    split = config(3, SPLIT)
    start(b, three)
    since = len(b.exp)
    b.symbol(three, 203, 0)
    b.symbol(three, 0, 0, frame_start=True)
    b.symbol(three, 1, 0)
    # layer A missing, and the first segment of B, so B starts at segment 2
    b.symbol(three, 0, 0, frame_start=True, received=set(range(13)) - {0, 1})
    # the first two segments of C missing
    b.symbol(three, 0, 0, frame_start=True, received=set(range(13)) - {6, 7})
    b.param(1, split)
    b.mode(3)
    b.symbol(split, 0, 1, frame_start=True)
    b.symbol(split, 1, 1)
    want = [(0, 0, 0), (0, 1, 1), (0, 6, 2),
            (0, 2, 1), (0, 6, 2),
            (0, 0, 0), (0, 1, 1), (0, 8, 2),
            (0, 0, 0), (0, 3, 1), (0, 7, 2)]
    got = frame_starts(b, since)
    if got != want:
        raise SystemExit(f"layers3: frame starts {got}, intended {want}")


def test_center(b, mode):
    cfg = config(mode, CENTER)
    start(b, cfg)
    for n in range(4):
        b.symbol(cfg, n, 0, frame_start=(n == 0), received={0}, bad=(n == 2))
    b.opener(4, 0)


def test_table(b):
    cfg = config(1, THREE)
    r1 = [int(v) for v in tables.carrier_randomization(1)]
    r3 = [int(v) for v in tables.carrier_randomization(3)]
    start(b, cfg)
    b.symbol(cfg, 0, 0, frame_start=True)
    # mode 1 is in use, mode 3 is not
    b.table(1, 5, (r1[5] + 1) % 96, 1, 0)
    b.table(0, 5, 0, 0, r1[5])
    b.table(1, 1024 + 7, 0x1F0 | 0xFE00, 0, 0)
    b.symbol(cfg, 1, 0)
    b.table(0, 1024 + 7, 0, 0, 0x1F0)
    b.table(1, 1024 + 7, r3[7], 0, 0)
    b.table(0, 1024 + 7, 0, 0, r3[7])
    # indices outside the space
    b.table(1, 96, 0, 1, 0)
    b.table(0, 512 + 192, 0, 1, 0)
    b.table(1, 1536, 0, 1, 0)
    b.table(0, 2048 + 3, 0, 1, 0)
    b.table(0, 383 + 1024, 0, 0, r3[383])
    b.symbol(cfg, 2, 0)
    b.table(1, 95, r1[95], 1, 0)
    b.symbol(cfg, 3, 0)
    b.inp.append("J")
    b.inp.append("W")
    # after a datapath reset nothing is in use until the next load
    b.reset(4)
    b.table(1, 5, r1[5], 0, 0)
    b.inp.append("J")
    b.symbol(cfg, 4, 0)


def test_dp_reset(b, mode, shape):
    cfg = config(mode, shape)
    start(b, cfg)
    b.symbol(cfg, 0, 0, frame_start=True)
    b.symbol(cfg, 1, 0)
    b.symbol(cfg, 2, 0, expect=False, drop_tail=100)
    b.reset(3)
    # leftovers of the interrupted symbol are dropped
    b.stray(5, 2, 0)
    b.symbol(cfg, 3, 0)
    b.symbol(cfg, 4, 0, expect=False, drop_tail=7)
    b.reset(1)
    # the next cell is offered in the first cycle after the reset
    b.symbol(cfg, 5, 0)
    b.symbol(cfg, 6, 0)


def test_full_reset(b, mode, shape):
    cfg = config(mode, shape)
    r = [int(v) for v in tables.carrier_randomization(mode)]
    start(b, cfg)
    b.symbol(cfg, 0, 0, frame_start=True)
    b.symbol(cfg, 1, 0, expect=False, drop_tail=40)
    b.inp.append("J")
    b.inp.append("F 6")
    b.exp.append("X")
    # table contents survive, the first access comes in the first cycle after the reset
    b.table(0, (mode - 1) * 512 + 3, 0, 0, r[3])
    b.table(1, (mode - 1) * 512 + 4, r[4], 0, 0)
    b.table(0, (mode - 1) * 512 + 4, 0, 0, r[4])
    b.inp.append("J")
    b.param(0, cfg)
    b.inp.append("U")
    b.stray(3, 1, 0)
    b.symbol(cfg, 2, 0)
    b.symbol(cfg, 3, 0)


def test_full_reset_mid(b, mode, shape):
    cfg = config(mode, shape)
    r = [int(v) for v in tables.carrier_randomization(mode)]
    start(b, cfg)
    b.symbol(cfg, 0, 0, frame_start=True)
    b.symbol(cfg, 1, 0)
    # the reset follows the last cell sent, mid-symbol, and a read comes in the first cycle after
    b.symbol(cfg, 2, 0, expect=False, drop_tail=300 if b.segments > 1 else 40)
    b.inp.append("F 3")
    b.exp.append("X")
    b.table(0, (mode - 1) * 512 + 10, 0, 0, r[10])
    b.inp.append("J")
    b.param(0, cfg)
    b.inp.append("U")
    b.stray(2, 2, 0)
    b.symbol(cfg, 3, 0)
    b.symbol(cfg, 4, 0)


def test_mer(b, mode, shape, mer_db, count):
    """Noisy points at a known MER per layer. The model's registers must lie within
    0.5 dB of the MER of the unquantized noise."""
    cfg = config(mode, shape)
    start(b, cfg)
    for n in range(count):
        sym = n % P.SYMBOLS_PER_FRAME
        b.symbol(cfg, sym, 0, frame_start=(sym == 0), orig=b.noisy_cells(cfg, mer_db),
                 bad=(n == 3))
    b.opener(count, 0)
    b.mer_design = [mer_db[k] if k < len(shape["layers"]) else None for k in range(3)]


def test_random(b, small):
    rng = b.rng
    shapes = [THREE, SPLIT, DIFF, PARTIAL_DIFF, CENTER, ONE13]
    epoch = 0
    mode = int(rng.integers(1, 4))
    shape = shapes[int(rng.integers(len(shapes)))]
    cfg = config(mode, shape)
    start(b, cfg, slot=0)
    for frame in range(5):
        for n in range(3):
            received = None
            if not small and rng.random() < 0.2:
                received = set(range(13)) - {int(rng.integers(13))}
            b.symbol(cfg, n, epoch, frame_start=(n == 0), received=received,
                     bad=rng.random() < 0.2, impulse=rng.random() < 0.2)
        epoch = (epoch + 1) % 16
        mode = int(rng.integers(1, 4))
        shape = shapes[int(rng.integers(len(shapes)))]
        cfg = config(mode, shape)
        b.param(epoch & 1, cfg)
        b.mode(mode)
    # the last received set may lack segment 12, so close it
    b.opener(3, (epoch - 1) % 16)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    name = args.test
    small = name.startswith("small_")
    base = name[len("small_"):] if small else name
    seed = sum(ord(c) * (k + 1) for k, c in enumerate(name))
    b = Bench(seed, 1 if small else 13)
    if base.startswith("one13_m"):
        test_shape(b, int(base[-1]), ONE13)
    elif base.startswith("three_m"):
        test_shape(b, int(base[-1]), THREE)
    elif base.startswith("split_m"):
        test_shape(b, int(base[-1]), SPLIT)
    elif base.startswith("diff_m"):
        test_shape(b, int(base[-1]), DIFF)
    elif base.startswith("partial_m"):
        test_shape(b, int(base[-1]), PARTIAL_DIFF if small else THREE)
    elif base == "switch":
        test_switch(b)
    elif base == "missing":
        test_missing(b)
    elif base == "layers3":
        test_layers3(b)
    elif base.startswith("center_m"):
        test_center(b, int(base[-1]))
    elif base == "table":
        test_table(b)
    elif base == "dp_reset":
        test_dp_reset(b, 2, THREE)
    elif base == "full_reset":
        test_full_reset(b, 3, THREE)
    elif base == "full_reset_mid":
        test_full_reset_mid(b, 1, THREE if small else SPLIT)
    elif base == "random":
        test_random(b, small)
    elif base == "mer_mixed":
        test_mer(b, 1, MER_MIXED, (31.0, 24.0, 15.0), 24)
    elif base == "mer_partial":
        test_mer(b, 2, MER_PARTIAL, (14.0, 21.0, 28.0), 24)
    elif base == "mer_single":
        test_mer(b, 3, MER_SINGLE, (19.0, 26.0), 5)
    elif base == "mer":
        test_mer(b, 3, MER_SMALL, (22.0, 30.0), 14)
    else:
        raise SystemExit(f"unknown test {name}")

    # expected cells recomputed by the independent bit-true model
    problems = bittrue_fdi.compare_bench(b.inp, b.exp, b.segments)
    for line in problems[:10]:
        print(f"bit-true model: {line}")
    if problems:
        raise SystemExit(f"{name}: {len(problems)} differences from the bit-true model of doc/fdi.rst")

    mer = bittrue_fdi.final_mer(b.inp, b.segments)
    b.exp.append("E " + " ".join(str(-1 if v is None else v) for v in mer))
    for layer, design in enumerate(getattr(b, "mer_design", [None] * 3)):
        if design is None or layer >= (3 if b.segments > 1 else 1):
            continue
        if mer[layer] is None or abs(mer[layer] / 256 - design) > 0.5:
            raise SystemExit(f"{name}: model MER of layer {layer} is {mer[layer]}, "
                             f"{design} dB intended")
        print(f"{name}: layer {layer} MER {mer[layer] / 256:.2f} dB, noise {design} dB")

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    b.write(out)
    print(f"{name}: {sum(1 for x in b.inp if x[0] == 'C')} input cells, "
          f"{sum(1 for x in b.exp if x[0] == 'O')} expected cells")


if __name__ == "__main__":
    main()
