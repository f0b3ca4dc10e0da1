#!/usr/bin/env python3
import random

from common import Checker

from zkmodel.bittrue import tdi as zktdi

MOD_QPSK, MOD_NONE = 1, 7

checker = Checker("test_bittrue_tdi")
check = checker.check


def standard_factors(model, mode):
    for j in range(model.carriers(mode)):
        err, _ = model.table_access(True, (mode - 1) * model.stride + j, (5 * j) % 96)
        assert not err


def layer(code, segments, modulation=MOD_QPSK):
    return (modulation, 0, code, segments)


class Bench:
    """Drives symbols and checks the chapter's properties from outside the model."""

    def __init__(self, model, rng, name):
        self.model = model
        self.rng = rng
        self.name = name
        self.symbol = 0
        self.restart_at = {}
        self.invalid_from = {}
        self.config = None
        self.mode = None
        self.lines = {}
        self.valid_seen = set()
        self.outputs = 0
        self.valid_outputs = 0
        self.failed = False

    def fail(self, message):
        if not self.failed:
            check(False, f"{self.name} symbol {self.symbol}: {message}")
        self.failed = True

    def active(self, param_set, s):
        partial, layers = param_set
        position = 0
        for index, (modulation, _, _, count) in enumerate(layers):
            if position <= s < position + count:
                return modulation != MOD_NONE and (not partial or index == 0), index
            position += count
        return False, None

    def first(self, param_set, index):
        return sum(param_set[1][i][3] for i in range(index))

    def expect_restarts(self, mode, param_set, at):
        """Segments that the new configuration restarts, from the chapter's list."""
        for s in range(self.model.segments):
            active, index = self.active(param_set, s)
            if self.config is None or mode != self.mode:
                self.restart_at[s] = at
                continue
            old_active, old_index = self.active(self.config, s)
            changed = index != old_index or (active and not old_active)
            if not changed and index is not None:
                changed = (self.first(param_set, index) != self.first(self.config, index)
                           or param_set[1][index] != self.config[1][index])
            if changed:
                self.restart_at[s] = at

    def length(self, mode, param_set, index):
        code = param_set[1][index][2]
        return zktdi.INTERLEAVE[mode][code] * self.model.sums[mode - 1]

    def check_banks(self, mode, param_set):
        m = self.model
        awake = [False] * m.banks
        for s in range(m.segments):
            active, index = self.active(param_set, s)
            if not active:
                continue
            used = self.length(mode, param_set, index)
            overflow = used > m.region
            if m.segment_error()[s] != overflow:
                self.fail(f"segment {s} error {m.segment_error()[s]}, region use {used}")
            if overflow or used == 0:
                continue
            for address in range(s * m.region, s * m.region + used, m.bank_cells // 2):
                awake[address // m.bank_cells] = True
            awake[(s * m.region + used - 1) // m.bank_cells] = True
        if [not a for a in awake] != m.bank_sleep():
            self.fail(f"bank sleep {m.bank_sleep()}, expected awake {awake}")

    def run_symbol(self, mode, param_sets, epoch, frame_start, order=None, invalid=(),
                   restart_mask=0):
        m = self.model
        param_set = param_sets[epoch & 1]
        if restart_mask:
            m.layer_restart(restart_mask)
            for s in range(m.segments):
                active, index = self.active(self.config, s)
                if active and (restart_mask >> index) & 1:
                    self.restart_at[s] = self.symbol
        segments = order if order is not None else list(range(m.segments))
        first_cell = True
        for s in segments:
            active, index = self.active(param_set, s)
            for j in range(m.carriers(mode)):
                start = frame_start and first_cell
                loads = len(m.loads)
                if start and (self.config is None or epoch != self.epoch or mode != self.mode) \
                        or self.config is None:
                    self.expect_restarts(mode, param_set, self.symbol)
                    self.config, self.mode, self.epoch = param_set, mode, epoch
                    self.lines = {}
                cell_valid = (s, j) not in invalid
                data = ("cell", self.symbol, s, j)
                tag = dict(carrier=s * m.carriers(mode) + j, segment=s,
                           layer=index if index is not None else 3, frame_start=int(start),
                           epoch=epoch, valid=cell_valid)
                out, btag, detail = m.cell(data, tag, mode, param_sets)
                if len(m.loads) != loads:
                    self.check_banks(mode, param_set)
                    for bank in m.loads[-1]["woken"]:
                        owners = [x for x in range(m.segments)
                                  if x * m.region // m.bank_cells <= bank
                                  <= ((x + 1) * m.region - 1) // m.bank_cells]
                        if not any(x in m.loads[-1]["restarted"] for x in owners):
                            self.fail(f"bank {bank} woke without a restart of its segments")
                first_cell = False
                self.outputs += 1
                if btag["layer"] != tag["layer"] or btag["epoch"] != epoch \
                        or btag["frame_start"] != tag["frame_start"]:
                    self.fail(f"tag of segment {s} carrier {j}")

                # expected valid flag
                d = None
                expected = False
                overflow = active and self.length(mode, param_set, index) > m.region
                if active and not overflow:
                    d = zktdi.INTERLEAVE[mode][param_set[1][index][2]] \
                        * m.table[(mode - 1) * m.stride + j]
                    since = self.symbol - self.restart_at.get(s, self.symbol + 1)
                    cut = self.invalid_from.get(s)
                    dropped = cut is not None and cut[0] == self.symbol and j > cut[1]
                    expected = since >= 0 and since >= d and not dropped \
                        and (d > 0 or cell_valid)
                if bool(btag["valid"]) != expected:
                    self.fail(f"segment {s} carrier {j}: valid {btag['valid']}, expected "
                              f"{expected} (D {d}, restart {self.restart_at.get(s)})")
                if btag["valid"]:
                    self.valid_outputs += 1
                    self.valid_seen.add((s, j))
                    if out != ("cell", self.symbol - d, s, j):
                        self.fail(f"segment {s} carrier {j}: {out} is not the cell of symbol "
                                  f"{self.symbol - d}")
                if (not active or overflow or d == 0 or not btag["valid"]) and \
                        not detail["used_store"] and out != data:
                    self.fail(f"segment {s} carrier {j}: passed cell changed")
                if detail["used_store"]:
                    line = self.lines.setdefault((s, j), (detail["address"] - detail["pointer"], d))
                    start_address = line[0]
                    if not start_address <= detail["address"] < start_address + d \
                            or not s * m.region <= start_address \
                            or start_address + d > (s + 1) * m.region:
                        self.fail(f"segment {s} carrier {j}: address {detail['address']} "
                                  f"outside its line")
                if not cell_valid:
                    self.invalid_from[s] = (self.symbol, j)
                    self.restart_at[s] = self.symbol + 1
        self.check_lines()
        self.symbol += 1

    def check_lines(self):
        spans = sorted((start, start + d, key) for key, (start, d) in self.lines.items())
        for (a0, a1, ka), (b0, b1, kb) in zip(spans, spans[1:]):
            if b0 < a1:
                self.fail(f"lines of {ka} and {kb} overlap")


def random_set(rng, segments, partial_allowed=True):
    remaining = segments
    layers = []
    for _ in range(3):
        count = rng.randint(0, remaining)
        remaining -= count
        modulation = rng.choice((MOD_QPSK, MOD_QPSK, MOD_QPSK, MOD_NONE))
        layers.append(layer(rng.randrange(4), count, modulation))
    return (int(partial_allowed and rng.random() < 0.2), tuple(layers))


def random_runs():
    # reduced store as in the formal harness: 4 mode-1 carriers per segment
    rng = random.Random(7)
    for run in range(12):
        model = zktdi.Tdi(segments=5, banks=9, bank_cells=128, region=200, carriers_mode1=4,
                          stride=16, seed=run)
        for mode in (1, 2, 3):
            for j in range(model.carriers(mode)):
                model.table_access(True, (mode - 1) * model.stride + j, rng.randrange(0, 8))
        bench = Bench(model, rng, f"random run {run}")
        mode = rng.choice((1, 2, 3))
        sets = [random_set(rng, 5), None]
        sets[1] = sets[0]
        epoch = 0
        for number in range(160):
            frame_start = number % 8 == 0
            if frame_start and number and rng.random() < 0.4:
                epoch = (epoch + 1) % 16
                sets[epoch & 1] = random_set(rng, 5)
                if rng.random() < 0.15:
                    mode = rng.choice((1, 2, 3))
            if number == 90 and rng.random() < 0.5:
                model.dp_reset()
                bench.config = None
                bench.restart_at = {}
            order = list(range(5))
            rng.shuffle(order)
            invalid = set()
            if rng.random() < 0.05:
                invalid.add((rng.randrange(5), rng.randrange(model.carriers(mode))))
            mask = rng.randrange(8) if rng.random() < 0.05 and bench.config else 0
            bench.run_symbol(mode, sets, epoch, frame_start, order, invalid, mask)
        check(bench.valid_outputs > 0, f"random run {run}: no valid output")


def full_size():
    model = zktdi.Tdi()
    rng = random.Random(3)
    for mode in (1, 2, 3):
        standard_factors(model, mode)

    # overflow at the region size
    for mode, code in ((1, 3), (2, 3), (3, 3)):
        check(model.used_length(mode, code) == model.region,
              f"mode {mode}: standard factors fill the region exactly")
    bench = Bench(model, rng, "overflow")
    exact = (0, (layer(3, 1), layer(0, 0, MOD_NONE), layer(0, 0, MOD_NONE)))
    bench.run_symbol(1, [exact, exact], 0, True, order=[0])
    check(model.segment_error() == [False] * 13, "exactly full region not flagged")
    err, _ = model.table_access(True, 5, 95)
    check(err, "write to the mode in use refused")
    check(model.table[5] == 25, "refused write changes nothing")
    err, _ = model.table_access(True, 512 + 5, 26)
    check(not err, "write to a mode not in use accepted")
    for index in (96, 512 + 192, 1024 + 384, 1536, 2048, 1 << 12):
        check(model.table_access(False, index)[0], f"index {index} refused")
    model.dp_reset()
    bench = Bench(model, rng, "overflow two")
    over = (0, (layer(3, 2), layer(2, 1), layer(0, 0, MOD_NONE)))
    bench.run_symbol(2, [over, over], 0, True, order=[0, 1, 2])
    check(model.segment_error()[:3] == [True, True, False], "sum one past the region flagged")
    check(model.bank_sleep()[0] and model.bank_sleep()[1], "flagged segments' banks sleep")
    check(not bench.failed, "overflow cells invalid")

    # every carrier of mode 1 segments 0 and 12 at I = 4, with the access count
    model = zktdi.Tdi()
    standard_factors(model, 1)
    base = model.access_count
    check(base == 1536 + 2 * 96, f"table clear and load count {base}")
    bench = Bench(model, rng, "mode 1 I = 4")
    config = (0, (layer(1, 1), layer(0, 11, MOD_NONE), layer(1, 1)))
    store = sum(1 for j in range(96) if (5 * j) % 96)
    for number in range(4 * 95 + 2):
        bench.run_symbol(1, [config, config], 0, number % 204 == 0, order=[0, 12])
    check(len(bench.valid_seen) == 2 * 96, f"{len(bench.valid_seen)} carriers seen valid")
    symbols = 4 * 95 + 2
    expected = base + symbols * 2 * 96 + 2 * store * (4 * symbols - 1)
    check(model.access_count == expected, f"access count {model.access_count}, "
          f"expected {expected}")
    check(not model.bank_sleep()[0] and not model.bank_sleep()[13] and model.bank_sleep()[15],
          "banks of segments 0 and 12 awake, bank 15 asleep")
    check(sum(not b for b in model.bank_sleep()) == 2, "exactly two banks awake")
    check(not bench.failed, "mode 1 I = 4 properties")

    # partial reception: A streams on, B and C stop
    model = zktdi.Tdi()
    standard_factors(model, 3)
    bench = Bench(model, rng, "partial")
    before = (0, (layer(1, 1), layer(0, 2), layer(1, 1)))
    after = (1, before[1])
    for number in range(18):
        epoch = (0, 1, 2)[number // 6]
        sets = [before, after] if epoch < 2 else [before, after]
        bench.run_symbol(3, sets, epoch, number in (0, 6, 12), order=[0, 1, 2, 3])
        if number == 6:
            check(model.loads[-1]["restarted"] == [],
                  "switch into partial reception restarts nothing")
    check(model.loads[-1]["restarted"] == [1, 2, 3], "leaving partial reception restarts B and C")
    check(not bench.failed, "partial reception properties")


random_runs()
full_size()
checker.finish()
