#!/usr/bin/env python3
import importlib.util
import pathlib
import subprocess
import sys

import numpy as np

from common import Checker

from zkmodel.bittrue import tmcc as zktmcc

ROOT = pathlib.Path(__file__).resolve().parents[3]
SYNC = 0x35EE

QPSK_12 = (1, 0, 2, 1)
QAM16_34 = (2, 2, 1, 8)
QAM64_78 = (3, 4, 2, 12)
SET_1 = (0, (QPSK_12, QAM16_34, None))
SET_2 = (0, (QPSK_12, QAM64_78, None))

checker = Checker("test_bittrue_tmcc")
check = checker.check


def cross_check():
    names = [line.split()[0] for line in (ROOT / "dv/tb/zk_tmcc/tests").read_text().split("\n")
             if line.strip() and not line.startswith("#")]
    for name in names:
        folder = checker.out / "zk_tmcc" / name
        folder.mkdir(parents=True, exist_ok=True)
        run = subprocess.run([sys.executable, str(ROOT / "dv/tb/zk_tmcc/gen.py"), "--test", name,
                              "--out", str(folder)], capture_output=True, text=True)
        check(run.returncode == 0, f"zk_tmcc {name}: gen.py exit {run.returncode} "
              f"{run.stdout[-300:]} {run.stderr[-300:]}")
        differences, sizes = zktmcc.check_bench(folder)
        for line in differences[:5]:
            check(False, f"zk_tmcc {name}: {line}")
        check(sizes["symbols"] > 0 and sizes["ac"] > 0, f"zk_tmcc {name}: nothing compared")
        print(f"zk_tmcc {name}: {sizes}")


def set_bits(param_set):
    partial, layers = param_set
    bits = [partial]
    for value in layers:
        if value is None:
            bits += [1] * 13
            continue
        for field, width in zip(value, (3, 3, 3, 4)):
            bits += [(field >> (width - 1 - i)) & 1 for i in range(width)]
    return bits


def frame(polarity, current, upcoming, countdown, rng):
    bits = [0] * 204
    word = SYNC ^ (0xFFFF if polarity else 0)
    bits[1:17] = [(word >> (15 - i)) & 1 for i in range(16)]
    bits[20:22] = [0, 0]
    bits[22:26] = [(countdown >> (3 - i)) & 1 for i in range(4)]
    bits[27:67] = set_bits(current)
    bits[67:107] = set_bits(upcoming)
    bits[107:122] = [1] * 15
    bits[122:204] = [int(b) for b in rng.integers(0, 2, 82)]
    return bits


def normal(param_set):
    partial, layers = param_set
    return (partial, tuple(zktmcc.UNUSED_LAYER if v is None else v for v in layers))


class Link:
    """DBPSK items on 8 TMCC and 6 AC carriers, symbol by symbol, with the
    index rules of zk_pilot for the items' symbol field."""

    def __init__(self, seed, tolerance=2, hysteresis=4):
        self.rng = np.random.default_rng(seed)
        self.carriers = sorted(self.rng.choice(5000, 14, replace=False).tolist())
        self.kinds = [1] * 8 + [2] * 6
        self.rng.shuffle(self.kinds)
        self.state = self.rng.integers(0, 2, 14)
        self.gain = 1500 * np.exp(2j * np.pi * self.rng.random(14))
        codes = zktmcc.CodeTable()
        for field, count in enumerate(zktmcc.FIELD_CODES):
            for code in range(count):
                valid = (code <= 3, code <= 4, code <= 3, 1 <= code <= 13)[field]
                codes.access(True, 64 * field + code, (int(valid) << 7) | code, False)
        self.model = zktmcc.Tmcc(codes, tolerance, hysteresis)
        self.pilot = dict(force=None, load=None, index=0)
        self.seq = 0
        self.log = []

    def send(self, bit, index, impulse=False):
        ac = self.rng.integers(0, 2, 14)
        flips = np.array([bit if k == 1 else ac[n] for n, k in enumerate(self.kinds)])
        self.state ^= flips
        values = self.gain * (1 - 2 * self.state)
        values += 150 * (self.rng.standard_normal(14) + 1j * self.rng.standard_normal(14))
        if impulse:
            values = 20000 * (self.rng.standard_normal(14) + 1j * self.rng.standard_normal(14))
        items = [(c, k, 0, int(round(v.real)), int(round(v.imag)), 0)
                 for c, k, v in zip(self.carriers, self.kinds, values)]
        symbol = zktmcc.pilot_index_rule(self.pilot, self.model.frame_valid(), self.seq)
        result = self.model.symbol(items, symbol, self.seq, impulse)
        if self.model.frame_load is not None:
            self.pilot["load"], self.model.frame_load = self.model.frame_load, None
        self.seq = (self.seq + 1) % 256
        sent_ac = [int(ac[n]) for n, k in enumerate(self.kinds) if k == 2]
        self.log.append(dict(position=len(self.log), frame_index=index, result=result,
                             lock=self.model.state == zktmcc.LOCK, epoch=self.model.epoch,
                             index=self.model.index, sent_ac=sent_ac,
                             info=self.model.info(), counts=dict(self.model.counts,
                             restart=list(self.model.counts["restart"]),
                             flush=list(self.model.counts["flush"]))))

    def commit(self, force):
        self.model.commit(force)
        if self.model.frame_force is not None:
            self.pilot["force"], self.model.frame_force = self.model.frame_force, None

    def run(self, frames, start=77, impulses=(), hooks=None):
        """frames: list of (current, next, countdown); impulses: set of (frame, index)."""
        for number, (current, upcoming, countdown) in enumerate(frames):
            bits = frame(number % 2, current, upcoming, countdown, self.rng)
            for index in range(204):
                if number == 0 and index < start:
                    continue
                self.send(bits[index], index, (number, index) in impulses)
                if hooks and (number, index) in hooks:
                    hooks[(number, index)](self)
        return self.log


def at(log, frames_start, number, index):
    """Log entry of frame number, index (frame 0 starts at frames_start)."""
    return log[number * 204 + index - frames_start]


def acquisition():
    link = Link(1)
    frames = [(SET_1, SET_1, 15)] * 5
    log = link.run(frames)
    first_lock = next(e["position"] for e in log if e["lock"])
    check(first_lock == at(log, 77, 2, 16)["position"], f"lock at position {first_lock}")
    check(at(log, 77, 2, 16)["result"]["load"] is not None, "frame load at the lock")
    # the frame of the first match (1) is read from its sync word on, so the
    # lock frame gives the second reading
    check(at(log, 77, 2, 202)["epoch"] == 0 and at(log, 77, 2, 203)["epoch"] == 1,
          "set acquired at the end of the lock frame")
    entry = at(log, 77, 3, 203)
    check(entry["info"]["current"] == normal(SET_1), "acquired set")
    check(entry["counts"]["mismatch"] == 0, "acquisition is no mismatch")
    raws = [e["result"]["raw"] for e in log if e["result"]["raw"] is not None]
    check(len(raws) == 3, f"{len(raws)} raw frames")
    for e in log:
        if e["result"]["ac"] is not None and e["position"] > 0:
            count, word = e["result"]["ac"]
            sent = sum(b << i for i, b in enumerate(e["sent_ac"]))
            check(count == 6 and word == sent, f"AC bits at {e['position']}: {e['result']['ac']}")
    check(all(e["lock"] for e in log[first_lock:]), "lock kept")


def countdown_cases():
    base = [(SET_1, SET_1, 15)] * 4 + [(SET_1, SET_2, cd) for cd in range(14, -1, -1)] \
        + [(SET_2, SET_2, 15)] * 3
    for name, impulses, corrupt in (("plain", set(), False),
                                    ("erased", {(18, i) for i in range(22, 26)}, False),
                                    ("corrupt", set(), True)):
        frames = list(base)
        if corrupt:
            frames[18] = (SET_1, SET_2, 0b0100)
        link = Link(2, hysteresis=4)
        log = link.run(frames, impulses=impulses)
        check(at(log, 77, 18, 202)["epoch"] == 1 and at(log, 77, 18, 203)["epoch"] == 2,
              f"countdown {name}: switch at the wrap")
        entry = at(log, 77, 18, 203)
        check(entry["info"]["current"] == normal(SET_2), f"countdown {name}: new set")
        check(link.model.source[0] == zktmcc.SOURCE_COUNTDOWN, f"countdown {name}: source")
        # the acquisition restarted every layer once before, and the countdown
        # switch flushes B, which changed, and C, which moved
        check(entry["counts"]["restart"] == [1, 1, 1] and entry["counts"]["flush"] == [0, 1, 1],
              f"countdown {name}: restarts {entry['counts']['restart']}, flushes "
              f"{entry['counts']['flush']}")
        check(log[-1]["counts"]["mismatch"] == 0, f"countdown {name}: no mismatch")


def flywheel_broken_run():
    """Confirm, disagree, confirm: not two confirmations in consecutive readings."""
    countdowns = [15, 15, 15, 3, 3, 2, 7, 0, 15, 15, 15, 15]
    frames = [(SET_1, SET_2, cd) for cd in countdowns]
    frames[8:] = [(SET_2, SET_2, 15)] * 4
    link = Link(3)
    log = link.run(frames)
    check(at(log, 77, 7, 203)["epoch"] == 1, "no countdown switch without trust, epoch "
          f"{at(log, 77, 7, 203)['epoch']}")
    check(at(log, 77, 9, 203)["epoch"] == 2 and at(log, 77, 9, 203)["counts"]["mismatch"] == 1,
          "current-set check repairs it two frames later, as a mismatch")
    return countdowns


def armed_before_known():
    """Countdown armed while the current set has never been read twice."""
    frames = [(SET_1, SET_2, cd) for cd in (15, 15, 4, 3, 2, 1, 0)] + [(SET_2, SET_2, 15)] * 2
    # impulses inside the current-set field of every read frame but the last two
    impulses = {(number, 40) for number in range(2, 7)}
    link = Link(4)
    log = link.run(frames, impulses=impulses)
    entry = at(log, 77, 6, 203)
    check(entry["epoch"] == 1 and entry["info"]["current"] == normal(SET_2)
          and link.model.source[1] == zktmcc.SOURCE_COUNTDOWN,
          f"countdown switch before the first set is known: epoch {entry['epoch']}")
    return frames, impulses


def sync_hysteresis():
    for hyst in (1, 2, 3):
        for bad in (hyst - 1, hyst):
            frames = [(SET_1, SET_1, 15)] * (10 + hyst)
            link = Link(5 + hyst, tolerance=2, hysteresis=hyst)
            # find the lock on a clean run of the same stream first
            probe = Link(5 + hyst, tolerance=2, hysteresis=hyst).run(frames[:5])
            locked_frame = (next(e["position"] for e in probe if e["lock"]) + 77) // 204
            first_bad = locked_frame + 2
            # three impulses erase six sync bits, past a tolerance of 2
            impulses = {(number, i) for number in range(first_bad, first_bad + bad)
                        for i in (3, 8, 13)}
            log = link.run(frames, impulses=impulses)
            start = at(log, 77, locked_frame, 16)["position"]
            check(log[start]["lock"], f"hysteresis {hyst}: lock at frame {locked_frame}")
            lost = [e["position"] for e in log[start:] if not e["lock"]]
            check(bool(lost) == (bad == hyst and bad > 0), f"hysteresis {hyst}, {bad} bad "
                  f"words: lost {bool(lost)}")
            if lost:
                loss = at(log, 77, first_bad + bad - 1, 16)
                check(lost[0] == loss["position"], f"hysteresis {hyst}: lost at index 16 of "
                      f"the last bad frame")
                check(loss["epoch"] == log[loss["position"] - 1]["epoch"],
                      "epoch kept over the loss")
                check(log[-1]["lock"] and all(not e["lock"] for e in log[lost[0]:lost[0] + 205]),
                      f"hysteresis {hyst}: relocked through search and confirm")


def tolerance():
    # a wider tolerance lets random parity words start false candidates, each of
    # which holds the search for a frame, so those cases get more frames
    for tol, wrong in ((2, 1), (2, 2), (0, 0), (0, 1), (4, 2)):
        frames = [(SET_1, SET_1, 15)] * (4 if tol < 4 else 12)
        link = Link(9, tolerance=tol)
        # wrong bits by impulses on the word of every frame after the first, because the
        # search starts from a segment head of 19 unerased bits while the layout is unknown
        impulses = {(number, 1 + 3 * i) for number in range(2, len(frames)) for i in range(wrong)}
        log = link.run(frames, impulses=impulses)
        # an impulse erases its own bit and the next, so w errors need w/2 impulses
        locked = any(e["lock"] for e in log)
        check(locked == (2 * wrong <= tol), f"tolerance {tol} with {2 * wrong} erased: "
              f"lock {locked}")


def commit_unlocked():
    link = Link(10)
    link.run([(SET_1, SET_1, 15)], start=150)
    forced = (1, (QAM64_78, QPSK_12, zktmcc.UNUSED_LAYER))
    before = link.model.epoch
    link.commit(dict(frame_en=0, frame_symbol=0, params_en=1, params=forced, partial_rx=1))
    check(link.model.epoch == before + 1 and link.model.info()["current"] == forced,
          "commit while unlocked is made at once")
    check(link.model.published[link.model.epoch & 1][0] == 1, "published partial is PARTIAL_RX")
    check(link.model.source[link.model.epoch & 1] == zktmcc.SOURCE_COMMIT, "source commit")


def designer_opinion(countdowns, armed_frames, armed_impulses):
    """What the bench generator's symbol-level model does with the same bits."""
    spec = importlib.util.spec_from_file_location("tmcc_gen", ROOT / "dv/tb/zk_tmcc/gen.py")
    gen = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(gen)
    rng = np.random.default_rng(0)
    results = {}
    for name, frames, impulses in (
            ("broken run", [(SET_1, SET_2, cd) for cd in countdowns[:8]]
             + [(SET_2, SET_2, 15)] * 4, set()),
            ("armed before known", armed_frames, armed_impulses)):
        model = gen.Model(2, 4)
        history = []
        previous_impulse = False
        first = True
        for number, (current, upcoming, countdown) in enumerate(frames):
            bits = frame(number % 2, current, upcoming, countdown, rng)
            for index in range(204):
                if number == 0 and index < 77:
                    continue
                impulse = (number, index) in impulses
                erased = first or impulse or previous_impulse
                bit = bits[index] if index else 0
                combined = model.layout(0) == gen.COH
                model.symbol(bit, int(erased or not combined), {0: (gen.COH, bit, int(erased))})
                history.append((number, index, model.epoch))
                previous_impulse = impulse
                first = False
        results[name] = {(n, i): e for n, i, e in history}
    broken = results["broken run"][(7, 203)]
    armed = results["armed before known"][(6, 203)]
    print(f"generator model: broken run epoch {broken} at the 0 frame (chapter 1), "
          f"armed before known epoch {armed} (chapter 1)")
    return broken, armed


cross_check()
acquisition()
countdown_cases()
broken = flywheel_broken_run()
armed = armed_before_known()
sync_hysteresis()
tolerance()
commit_unlocked()
designer_opinion(broken, *armed)
checker.finish()
