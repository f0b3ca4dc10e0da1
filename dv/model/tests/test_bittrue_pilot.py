#!/usr/bin/env python3
import importlib.util
import math
import pathlib
import subprocess
import sys

import numpy as np

from common import Checker

from zkmodel.bittrue import pilot as zkpilot

ROOT = pathlib.Path(__file__).resolve().parents[3]
BENCHES = ("zk_pilot", "zk_pilot_small")

checker = Checker("test_bittrue_pilot")
check = checker.check


def bench_tests(bench):
    names = []
    for line in (ROOT / "dv" / "tb" / bench / "tests").read_text().split("\n"):
        if line.strip() and not line.startswith("#"):
            names.append(line.split()[0])
    return names


def known_issues():
    names = set()
    for line in (ROOT / "dv" / "known_issues.txt").read_text().split("\n"):
        if line.strip() and not line.startswith("#"):
            names.add(line.split()[0])
    return names


def cross_check():
    """Every bench test's expected files against this model."""
    known = known_issues()
    for bench in BENCHES:
        for name in bench_tests(bench):
            folder = checker.out / bench / name
            folder.mkdir(parents=True, exist_ok=True)
            run = subprocess.run([sys.executable, str(ROOT / "dv" / "tb" / bench / "gen.py"),
                                  "--test", name, "--out", str(folder)],
                                 capture_output=True, text=True)
            if run.returncode != 0 and f"{bench}:{name}" in known:
                # its generator stops before writing the files, as dv/known_issues.txt says
                print(f"{bench} {name}: known issue, not cross-checked: "
                      f"{(run.stdout + run.stderr).strip()[-200:]}")
                continue
            check(run.returncode == 0, f"{bench} {name}: gen.py exit {run.returncode} "
                  f"{run.stdout[-300:]} {run.stderr[-300:]}")
            log2_min = zkpilot.SMALL_LOG2_MIN if bench.endswith("small") \
                else zkpilot.LARGE_LOG2_MIN
            differences, sizes = zkpilot.check_bench(folder, log2_min)
            for line in differences:
                check(False, f"{bench} {name}: {line}")
            check(sizes["carriers"] > 0 and sizes["symbols"] > 0, f"{bench} {name}: nothing read")
            print(f"{bench} {name}: {sizes}")


def cordic_accuracy(rng):
    # the vectors are not normalized, so the angle is coarse below about 2^16
    worst = 0
    for _ in range(3000):
        scale = 2 ** rng.integers(16, 31)
        re, im = (int(v) for v in rng.integers(-scale, scale, 2))
        if max(abs(re), abs(im)) < 1 << 16:
            continue
        angle = zkpilot.cordic(re, im)
        true = math.atan2(im, re) / (2 * math.pi) * 65536
        error = (angle - true + 32768) % 65536 - 32768
        worst = max(worst, abs(error))
    check(worst <= 8, f"cordic worst error {worst:.1f} units")
    print(f"cordic worst error {worst:.1f} units of 2^-16 cycles from 2^16 up")
    check(zkpilot.cordic(1 << 20, 0) == 0, "cordic angle of +1")
    check(abs(zkpilot.cordic(0, 1 << 20) - 16384) <= 2, "cordic angle of +j")
    check(abs(zkpilot.cordic(-(1 << 20), 0) - 32768) <= 2, "cordic angle of -1")
    check(zkpilot.cordic(-(1 << 31), -(1 << 31)) in range(40950, 40980), "cordic at full scale")


def load_generator():
    spec = importlib.util.spec_from_file_location("pilot_gen", ROOT / "dv/tb/zk_pilot/gen.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def tables_for(gen, mode):
    geometry = gen.Geometry(mode)
    tables = zkpilot.Tables()
    for t, i, d in geometry.table_writes():
        tables.write(t, i, d)
    return geometry, tables


class Source:
    """Symbols with pilots, a common phase step, an offset and window moves."""

    def __init__(self, gen, geometry, rng, layers, first, step, log2_min):
        self.gen = gen
        self.g = geometry
        self.rng = rng
        self.layers = layers
        self.frame_symbol = first
        self.chain = {}
        self.step = step
        self.phase = 0.3
        self.offset = 0
        self.guard = 8
        self.n = log2_min + geometry.mu
        self.M = 0

    def next(self, move=0, c0=0):
        g = self.g
        x, self.chain = self.gen.transmit(g, self.rng, self.layers, self.frame_symbol, self.chain)
        shifted = np.zeros(g.K, complex)
        for c in range(g.K):
            if 0 <= c - self.offset < g.K:
                shifted[c] = x[c - self.offset]
        self.M = (self.M + move) % (1 << self.n)
        f = np.arange(g.K) - 13 * g.S // 2
        y = shifted * np.exp(1j * self.phase) * np.exp(2j * np.pi * f * self.M / (1 << self.n))
        y += (self.rng.normal(size=g.K) + 1j * self.rng.normal(size=g.K)) * 0.02
        c1 = g.K - 1 if c0 == 0 else 13 * g.S - 1 - c0
        values = [(int(np.clip(round(v.real * 3000), -32768, 32767)),
                   int(np.clip(round(v.imag * 3000), -32768, 32767))) for v in y[c0:c1 + 1]]
        sp_phase = self.frame_symbol % 4
        self.frame_symbol = (self.frame_symbol + 1) % 204
        # the offset turns every carrier by offset G / N cycles per symbol
        self.phase += self.step + 2 * math.pi * self.offset / self.guard
        return values, sp_phase


def acquisition(gen, rng):
    """Offset found, settled and locked, then SP lock, with the chapter's counts."""
    mode = 1
    geometry, tables = tables_for(gen, mode)
    for offset, hyst, guard in ((7, 1, 8), (-13, 2, 16), (0, 3, 4), (29, 0, 32)):
        model = zkpilot.Pilot(tables, hyst_offset=hyst, hyst_sp=hyst)
        layers = [("qpsk", 13)]
        model.param_sets = [(0, ((1, 0, 0, 13), (7, 7, 0, 0), (7, 7, 0, 0)))] * 2
        source = Source(gen, geometry, rng, layers, 57, 0.04, 11)
        source.offset = offset
        source.guard = guard
        valid_count = 0
        reported = None
        decisions = []
        sp_history = []
        for number in range(30):
            values, sp_phase = source.next()
            result = model.symbol(mode, 0, values)
            offset_events = [v for k, v in result["events"] if k == "offset"]
            if result["valid"]:
                valid_count += 1
                if valid_count % 4 == 0:
                    decisions.append((number, result["d_star"]))
                    check(result["d_star"] == source.offset,
                          f"offset {offset}: decision {result['d_star']} at symbol {number}, "
                          f"applied {source.offset}")
            check(source.offset % 12 != 0 or result["j_star"] == sp_phase,
                  f"offset {offset}: SP power phase "
                  f"{result['j_star']} at symbol {number}, sent {sp_phase}")
            if offset_events:
                check(reported is None and offset_events == [offset],
                      f"offset {offset}: report {offset_events}")
                reported = number
                source.offset = 0
            if reported is not None and reported < number <= reported + 3:
                check(not result["valid"], f"offset {offset}: symbol {number} in settling")
            sp_history.append((result["locks"], result["index"], sp_phase))
        check((reported is None) == (offset == 0), f"offset {offset}: report at {reported}")
        zero = [n for n, d in decisions if d == 0]
        check(len(zero) >= 2, f"offset {offset}: two zero decisions")
        lock_symbol = zero[1] if len(zero) >= 2 else None
        for number, ((offset_lock, sp_lock), index, phase) in enumerate(sp_history):
            check(offset_lock == int(lock_symbol is not None and number >= lock_symbol),
                  f"offset {offset}: offset lock {offset_lock} at symbol {number}")
            # SP lock after two further increments of the decision
            check(sp_lock == int(lock_symbol is not None and number >= lock_symbol + 2),
                  f"offset {offset}: SP lock {sp_lock} at symbol {number}")
            if lock_symbol is not None and number >= lock_symbol + 2:
                check(index % 4 == phase, f"offset {offset}: index {index} against SP phase "
                      f"{phase}")


def hysteresis(gen, rng):
    """SP lock against a forced index a quarter frame off: lost after h symbols."""
    mode = 1
    geometry, tables = tables_for(gen, mode)
    for hyst in (1, 2, 3, 4):
        model = zkpilot.Pilot(tables, hyst_offset=4, hyst_sp=hyst)
        model.param_sets = [(0, ((1, 0, 0, 13), (7, 7, 0, 0), (7, 7, 0, 0)))] * 2
        model.frame_valid = True
        source = Source(gen, geometry, rng, [("qpsk", 13)], 10, 0.02, 11)
        model.force(11)
        expected_lock = 0
        agree = fail = 0
        previous = None
        lost = 0
        for number in range(40):
            values, sp_phase = source.next()
            result = model.symbol(mode, 0, values)
            offset_lock, sp_lock = result["locks"]
            if not offset_lock:
                expected_lock, agree, fail, previous = 0, 0, 0, None
            elif not expected_lock:
                agree = agree + 1 if previous is not None and sp_phase == (previous + 1) % 4 else 0
                previous = sp_phase
                if agree == 2:
                    expected_lock = 1
            elif sp_phase == result["index"] % 4:
                fail = 0
            else:
                fail += 1
                if fail == hyst:
                    expected_lock, fail, agree = 0, 0, 0
                    lost += 1
            check(sp_lock == expected_lock, f"SP hysteresis {hyst}: lock {sp_lock} at symbol "
                  f"{number}, expected {expected_lock}")
            check(result["index"] == (11 + number) % 204, f"forced index at symbol {number}")
        check(lost >= 1, f"SP hysteresis {hyst}: lock never lost")


def frame_load(gen, rng):
    mode = 2
    geometry, tables = tables_for(gen, mode)
    model = zkpilot.Pilot(tables)
    model.param_sets = [(0, ((0, 0, 0, 3), (1, 0, 0, 10), (7, 7, 0, 0)))] * 2
    model.frame_valid = True
    model.epoch = 5
    source = Source(gen, geometry, rng, [("dqpsk", 3), ("qpsk", 10)], 0, 0.01, 11)
    for number in range(7):
        values, _ = source.next(move=3 if number == 2 else 0)
        if number == 3:
            model.load(250, 200)
        if number == 6:
            model.force(0)
        result = model.symbol(mode, 0, values)
        if number == 3:
            expected = (200 + ((result["seq"] - 250) % 256)) % 204
            check(result["index"] == expected, f"load: index {result['index']}, expected "
                  f"{expected}")
        if number == 4:
            check(result["index"] == (expected + 1) % 204, "index after a load")
        # the parameter copy and epoch load only at a frame start while timing is valid
        epochs = {e[11] for e in result["fd"]}
        check(epochs == {5 if result["index"] == 0 else 0}, f"epoch {epochs} at index "
              f"{result['index']}")
        check(result["fd"][0][3] == int(result["index"] == 0), "frame_start flag")


def move_derotation(gen, rng):
    """A window move on a noiseless symbol is removed to within rounding."""
    for mode, log2_min in ((1, 11), (3, 11), (2, 8)):
        geometry, tables = tables_for(gen, mode)
        model = zkpilot.Pilot(tables, log2_min)
        model.param_sets = [(0, ((1, 0, 0, 13), (7, 7, 0, 0), (7, 7, 0, 0)))] * 2
        g = model.geometry(mode)
        N = g.N
        base = rng.integers(-8000, 8000, (g.K, 2))
        total = 0
        for move in (0, 5, -17, N // 3):
            total = (total + move) % N
            turn = np.exp(2j * np.pi * g.f * total / N)
            z = (base[:, 0] + 1j * base[:, 1]) * turn
            values = np.stack([np.round(z.real), np.round(z.imag)], axis=1).astype(np.int64)
            result = model.symbol(mode, 0, values, move)
            y = np.array([(e[0], e[1]) for e in result["fd"]])
            # pilot signs are flipped and the output is turned back by the cpe
            sign = np.where(np.isin([e[7] for e in result["fd"]], (1, 2, 3, 4))
                            & (g.wi == 1), -1, 1)
            u = ((model.theta + 4) >> 3) & 8191
            want = (base[:, 0] + 1j * base[:, 1]) * np.exp(-2j * np.pi * u / 8192)
            got = (y[:, 0] + 1j * y[:, 1]) * sign
            error = np.max(np.maximum(np.abs(got.real - want.real), np.abs(got.imag - want.imag)))
            check(error <= 3, f"mode {mode} move {move}: derotation error {error}")


def designer_model(gen, rng):
    """The bench generator's own model on cases its tests do not reach."""
    cases = [
        dict(mode=1, hyst=(1, 1), offset=5, impulses={9, 10}, c0=0, layers=[("qpsk", 13)]),
        dict(mode=1, hyst=(2, 3), offset=-3, impulses={20}, c0=0,
             layers=[("dqpsk", 2), ("16qam", 11)]),
        dict(mode=2, hyst=(0, 0), offset=0, impulses={3, 4, 12}, c0=6 * 216 - 30,
             layers=[("qpsk", 13)]),
    ]
    for number, case in enumerate(cases):
        gen.LOG2_MIN = 11
        geometry, tables = tables_for(gen, case["mode"])
        params = [(gen.MOD[m], n) for m, n in case["layers"]] + [(7, 0)] * (3 - len(case["layers"]))
        theirs = gen.Pilot(geometry, case["layers"], False, case["hyst"][0], case["hyst"][1])
        theirs.hyst_offset = case["hyst"][0] or 1
        theirs.hyst_sp = case["hyst"][1] or 1
        mine = zkpilot.Pilot(tables, 11, case["hyst"][0], case["hyst"][1])
        mine.param_sets = [(0, tuple((m, 0, 0, n) for m, n in params))] * 2
        source = Source(gen, geometry, rng, case["layers"], 33, 0.03, 11)
        source.offset = case["offset"]
        differ = None
        for symbol in range(26):
            values, _ = source.next(move=2 if symbol == 7 else 0, c0=case["c0"])
            impulse = symbol in case["impulses"]
            a = theirs.run(case["c0"], values, 2 if symbol == 7 else 0, impulse, 0)
            b = mine.symbol(case["mode"], case["c0"], values, 2 if symbol == 7 else 0, impulse)
            fd_a = [(e["re"], e["im"], e["kind"], e["symbol"], e["layer"]) for e in a["out"]]
            fd_b = [(e[0], e[1], e[7], e[4], e[8]) for e in b["fd"]]
            tm_a = [(e["re"], e["im"], e["carrier"], e["coh"], e["dif"], e["seq"], e["last"])
                    for e in a["tm"]]
            tm_b = [(e[0], e[1], e[2], e[4], e[5], e[7], e[9]) for e in b["tm"]]
            if (fd_a, tm_a, a["events"], a["locks"]) != (fd_b, tm_b, b["events"], b["locks"]):
                differ = (symbol, a["events"], b["events"], a["locks"], b["locks"])
                break
            if a["events"] and a["events"][0][0] == "offset":
                source.offset = 0
        check(differ is None, f"generator model case {number} differs: {differ}")


def cpe_history(gen, rng):
    """theta held over a new first carrier and after an abandoned symbol, cleared
    after a GI loss and at a new mode."""
    mode = 1
    geometry, tables = tables_for(gen, mode)
    model = zkpilot.Pilot(tables)
    model.param_sets = [(0, ((1, 0, 0, 13), (7, 7, 0, 0), (7, 7, 0, 0)))] * 2
    source = Source(gen, geometry, rng, [("qpsk", 13)], 57, 0.05, 11)
    pruned = 6 * geometry.S - 20

    def run(c0):
        values, _ = source.next(c0=c0)
        return model.symbol(mode, c0, values)

    for _ in range(6):
        run(0)
    held = model.theta
    check(held != 0, "no cpe after six symbols")
    result = run(pruned)
    check(not result["valid"] and model.theta == held,
          f"new first carrier: theta {model.theta}, before {held}")
    result = run(pruned)
    check(result["valid"] and model.theta != held, "no measurement on the pruned range")
    held = model.theta
    values, _ = source.next(c0=pruned)
    model.abandon(mode, pruned, values[:60], 0, False)
    result = run(pruned)
    check(not result["valid"] and model.theta == held,
          f"after an abandoned symbol: theta {model.theta}, before {held}")
    result = run(0)
    check(not result["valid"] and model.theta == held,
          f"back to the whole band: theta {model.theta}, before {held}")
    model.gi_loss()
    run(0)
    check(model.theta == 0, f"after a GI loss: theta {model.theta}")
    for _ in range(3):
        run(0)
    check(model.theta != 0, "no cpe after the GI loss")
    other = gen.Geometry(2)
    for t, i, d in other.table_writes():
        tables.write(t, i, d)
    values, _ = Source(gen, other, rng, [("qpsk", 13)], 57, 0.05, 11).next()
    model.symbol(2, 0, values)
    check(model.theta == 0, f"at a new mode: theta {model.theta}")
    print(f"cpe history: held {held}")


rng = np.random.default_rng(2026)
cross_check()
generator = load_generator()
cordic_accuracy(rng)
move_derotation(generator, rng)
acquisition(generator, rng)
hysteresis(generator, rng)
frame_load(generator, rng)
designer_model(generator, rng)
cpe_history(generator, rng)
checker.finish()
