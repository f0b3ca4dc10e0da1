#!/usr/bin/env python3
"""Item streams and expected results for the zk_tmcc bench (doc/tmcc.rst)."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
from zkmodel import tmcc as model_tmcc  # noqa: E402

SYNC_W0 = 0x35EE
FRAME = 204
TMCC_CARRIERS = 13
AC_CARRIERS = 26
AMPLITUDE = 2000.0
NOISE = 250.0
UNUSED = (7, 7, 0, 0)

QPSK_12_A = (1, 0, 2, 1)
QAM64_78_B = (3, 4, 2, 12)
QAM16_34_B = (2, 2, 1, 8)
DQPSK_C = (0, 0, 1, 4)
COH, DIF = 0, 1
HEAD_BITS = 19
CHOICE_SEGMENTS = {False: 13, True: 3}


class Stream:
    """Transmitted TMCC frames as per-symbol items."""

    def __init__(self, seed, ac_carriers=AC_CARRIERS):
        self.ac_carriers = ac_carriers
        carriers = TMCC_CARRIERS + ac_carriers
        self.rng = np.random.default_rng(seed)
        self.gain = AMPLITUDE * (0.7 + 0.6 * self.rng.random(carriers))
        self.phase = np.exp(2j * np.pi * self.rng.random(carriers))
        self.state = self.rng.integers(0, 2, carriers)
        self.carriers = np.sort(self.rng.choice(5617, carriers, replace=False))
        self.kinds = np.array([1] * TMCC_CARRIERS + [2] * ac_carriers)
        self.rng.shuffle(self.kinds)
        self.symbols = []

    def send(self, bit, impulse):
        ac = self.rng.integers(0, 2, self.ac_carriers)
        bits = np.zeros(TMCC_CARRIERS + self.ac_carriers, np.int64)
        bits[self.kinds == 1] = bit
        bits[self.kinds == 2] = ac
        self.state ^= bits
        values = self.gain * self.phase * (1 - 2 * self.state)
        values = values + NOISE * (self.rng.standard_normal(len(values))
                                   + 1j * self.rng.standard_normal(len(values)))
        if impulse:
            values = 20000 * (self.rng.standard_normal(len(values))
                              + 1j * self.rng.standard_normal(len(values)))
        self.symbols.append({"values": values, "impulse": impulse, "ac": [int(b) for b in ac]})


def layer_bits(layer):
    if layer is None:
        return [1] * 13
    mod, rate, il, seg = layer
    out = []
    for value, width in ((mod, 3), (rate, 3), (il, 3), (seg, 4)):
        out += [(value >> (width - 1 - i)) & 1 for i in range(width)]
    return out


def set_bits(pset):
    partial, layers = pset
    out = [partial]
    for layer in layers:
        out += layer_bits(layer)
    return out


def frame_bits(polarity, current, nxt, countdown, alarm=0, system=0, layout=COH):
    bits = [0] * FRAME
    word = SYNC_W0 ^ (0xFFFF if polarity else 0)
    for i in range(16):
        bits[1 + i] = (word >> (15 - i)) & 1
    # segment type, 111 for the differential layout
    bits[17:20] = [layout] * 3
    info = [system >> 1, system & 1] + [(countdown >> (3 - i)) & 1 for i in range(4)] + [alarm]
    info += set_bits(current) + set_bits(nxt) + [1] * 15
    bits[20:122] = info
    bits[122:204] = [int(b) for b in model_tmcc.parity_bits(np.array(info, np.uint8))]
    return bits


# code table in the TABLE_TMCC_CODES format
def code_entries():
    out = []
    for field, count in enumerate((8, 8, 8, 16)):
        for code in range(count):
            valid = (code <= 3, code <= 4, code <= 3, 1 <= code <= 13)[field]
            out.append((64 * field + code, (int(valid) << 7) | (code if valid else 0)))
    return out


TABLE = dict(code_entries())


def parse_layer(bits):
    if all(bits):
        return UNUSED, 0
    codes = []
    pos = 0
    for width in (3, 3, 3, 4):
        codes.append(int("".join(str(b) for b in bits[pos:pos + width]), 2))
        pos += width
    entries = [TABLE[64 * f + c] for f, c in enumerate(codes)]
    valid = [e >> 7 for e in entries]
    values = [e & 15 for e in entries]
    if all(valid):
        return (values[0] & 7, values[1] & 7, values[2] & 3, values[3]), 0
    return (7, 7, 0, values[3] if valid[3] else 0), 1


def parse_set(bits):
    layers = []
    marks = 0
    for layer in range(3):
        value, mark = parse_layer(bits[1 + 13 * layer:14 + 13 * layer])
        layers.append(value)
        marks |= mark << layer
    return (bits[0], tuple(layers)), marks


def pack(pset):
    partial, layers = pset[:2]
    receive = pset[2] if len(pset) > 2 else 0
    word = (receive << 1) | partial
    for layer in reversed(range(3)):
        mod, rate, il, seg = layers[layer]
        word = (word << 12) | (mod << 9) | (rate << 6) | (il << 4) | seg
    return word


def norm(pset):
    partial, layers = pset
    return (partial, tuple(UNUSED if l is None else l for l in layers))


def set_layout(pset, segment):
    """Segment layout under a set, as zk_pilot derives it (None when unknown)."""
    bound = 0
    for mod, _, _, seg in pset[1]:
        bound = (bound + (0 if seg == 15 else seg)) % 32
        if segment < bound:
            return DIF if mod == 0 else (COH if mod in (1, 2, 3) else None)
    return None


def head_word(polarity, layout):
    return ((SYNC_W0 ^ (0xFFFF if polarity else 0)) << 3) | (7 if layout == DIF else 0)


def starts(pset):
    out = []
    total = 0
    for layer in pset[1]:
        out.append(total)
        total += layer[3]
    return out


class Model:
    """zk_tmcc as doc/tmcc.rst states it, symbol by symbol."""

    def __init__(self, tolerance=2, hysteresis=4, small=False):
        self.choice_segments = CHOICE_SEGMENTS[small]
        self.tolerance = tolerance
        self.hysteresis = hysteresis
        self.reset()
        self.counts = [0] * 9
        self.raw = 0
        self.raw_count = 0

    def reset(self):
        self.hist = 0
        self.ehist = 0xFFFF
        self.state = "search"
        self.index = 0
        self.polarity = 0
        self.failures = 0
        self.forced_frame = 0
        self.gi_lock = 1
        self.bits = [0] * FRAME
        self.complete = False
        self.readable = False
        self.erased = set()
        self.in_use = (0, ((0, 0, 0, 0),) * 3)
        self.set_known = False
        self.forced = False
        self.partial_rx = 0
        self.commit_pending = None
        self.epoch = 0
        self.published = [(0, ((0, 0, 0, 0),) * 3, 0)] * 2
        self.source = [0, 0]
        self.pilot_index = 0
        self.pilot_force = None
        self.pilot_load = None
        self.seq = 0
        self.alarm = 0
        self.system = 0
        self.heads = {}
        self.runs = {}
        self.choice = {}
        self.clear_readings()

    def clear_readings(self):
        self.next = (0, ((0, 0, 0, 0),) * 3)
        self.next_marks = 0
        self.next_known = False
        self.next_candidate = None
        self.current_candidate = None
        self.queued = None
        self.prediction = 15
        self.confirms = 0
        self.disagree = False
        self.trusted = False
        self.armed = False
        self.alarm_candidate = None
        self.system_candidate = None

    def frame_valid(self):
        return self.state == "lock" or self.forced_frame

    def tracked(self):
        return self.forced_frame or self.state != "search"

    def layout(self, segment):
        """Layout whose TMCC items are combined in a segment."""
        if segment >= self.choice_segments:
            return None
        known = set_layout(self.in_use, segment)
        if known is not None:
            return known
        return self.choice.get(segment) if self.tracked() else None

    def heads_of(self, segments):
        """Shift each segment's head under its own layout; the other layout carries data or
        nothing, and the bit-true model checks that it never matches."""
        hits = [set(), set()]
        for segment in range(self.choice_segments):
            layout, bit, erased = segments.get(segment, (COH, 0, 1))
            head = ((self.heads.get(segment, 0) << 1) | (0 if erased else bit)) & 0x7FFFF
            run = 0 if erased else min(HEAD_BITS, self.runs.get(segment, 0) + 1)
            self.heads[segment], self.runs[segment] = head, run
            if run == HEAD_BITS and set_layout(self.in_use, segment) is None:
                for polarity in (0, 1):
                    if head == head_word(polarity, layout):
                        hits[polarity].add((segment, layout))
        return hits

    def peek_symbol(self):
        """Index that zk_pilot gives the next symbol, with no state changed."""
        saved = (self.pilot_force, self.pilot_load, self.pilot_index)
        index = self.pilot_symbol()
        self.pilot_force, self.pilot_load, self.pilot_index = saved
        return index

    def pilot_symbol(self):
        if self.pilot_force is not None:
            index = self.pilot_force
        elif self.pilot_load is not None:
            x, y = self.pilot_load
            index = (y + ((self.seq - x) % 256)) % FRAME
        else:
            index = (self.pilot_index + 1) % FRAME
        self.pilot_force = None
        self.pilot_load = None
        self.pilot_index = index
        return index

    def symbol(self, bit, erased, segments):
        """segments: segment -> (its layout, its bit, erased) for the segments sent."""
        hits = self.heads_of(segments)
        was_state, was_polarity = self.state, self.polarity
        entered = False
        seq = self.seq
        pilot_index = self.pilot_symbol()
        self.seq = (self.seq + 1) % 256
        if erased:
            bit = 0
        self.hist = ((self.hist << 1) | bit) & 0xFFFF
        self.ehist = ((self.ehist << 1) | erased) & 0xFFFF
        errors = [bin((self.hist ^ SYNC_W0) | self.ehist).count("1"),
                  bin((self.hist ^ SYNC_W0 ^ 0xFFFF) | self.ehist).count("1")]
        match = [e <= self.tolerance for e in errors]
        pick = 0 if match[0] and not (match[1] and errors[1] < errors[0]) else 1
        taken = pick if any(match) else None
        step = 0 if self.index == FRAME - 1 else self.index + 1
        expected = 1 - self.polarity
        load = False
        if self.forced_frame:
            self.state = "search"
            self.index = pilot_index
            self.failures = 0
        elif self.state == "search":
            self.index = step
            if any(match):
                self.state, self.index, self.polarity = "confirm", 16, pick
                entered = True
            elif hits[0] or hits[1]:
                self.state, self.index = "confirm", 19
                self.polarity = 0 if hits[0] else 1
                entered = True
        elif self.state == "confirm":
            self.index = step
            if step == 16:
                if taken == expected:
                    self.state, self.polarity, self.failures, load = "lock", expected, 0, True
                else:
                    self.state = "search"
        else:
            self.index = step
            if step == 16:
                self.polarity = expected
                if taken == expected:
                    self.failures = 0
                elif self.failures + 1 >= self.hysteresis:
                    self.state, self.failures = "search", 0
                else:
                    self.failures += 1
        self.choose(hits, entered, any(match), was_state, was_polarity)
        if not self.gi_lock and not self.forced_frame:
            self.state, self.failures, load = "search", 0, False
        if load:
            self.pilot_load = (seq, 16)
        tracked = self.forced_frame or self.state != "search"
        if not tracked:
            self.clear_readings()
        timed = self.frame_valid()
        index = self.index
        if index == 0:
            self.complete = tracked
        elif not tracked:
            self.complete = False
        if index == 16 or entered:
            self.readable = tracked
        elif not tracked:
            self.readable = False
        if tracked:
            self.bits[index] = 0 if index == 0 else (bit if not erased else 0)
        if index == 0 or entered:
            self.erased = set()
        elif erased:
            for name, first, last in (("system", 20, 21), ("countdown", 22, 25), ("alarm", 26, 26),
                                      ("current", 27, 66), ("next", 67, 106)):
                if first <= index <= last:
                    self.erased.add(name)
        if tracked and self.readable and index == 121:
            self.decide()
        if timed and index == FRAME - 1:
            if self.complete:
                self.raw = sum(b << i for i, b in enumerate(self.bits))
                self.raw_count += 1
            self.boundary()

    def choose(self, hits, entered, matched, was_state, was_polarity):
        polarities = [was_polarity]
        choose = False
        if entered:
            self.choice = {}
            choose = not matched
            polarities = [self.polarity]
        elif (self.forced_frame or was_state != "search") and self.index == 19:
            choose = True
            if self.forced_frame:
                polarities = [0, 1]
        if choose:
            for segment in range(self.choice_segments):
                found = [any((segment, layout) in hits[p] for p in polarities)
                         for layout in (COH, DIF)]
                if found[0] != found[1]:
                    self.choice[segment] = COH if found[0] else DIF
        if not self.forced_frame and self.state == "search":
            self.choice = {}

    def set_gi_lock(self, level):
        self.gi_lock = level
        if not level and not self.forced_frame:
            self.state, self.failures = "search", 0
            self.clear_readings()

    def decide(self):
        bits = self.bits
        countdown = int("".join(str(b) for b in bits[22:26]), 2)
        current, current_marks = parse_set(bits[27:67])
        nxt, next_marks = parse_set(bits[67:107])
        if self.prediction in (0, 15):
            prediction = 15
        else:
            prediction = self.prediction - 1
        self.prediction = prediction
        resync = False
        confirm_now = False
        if "countdown" not in self.erased:
            if countdown == prediction:
                confirm_now = self.confirms == 1
                self.disagree = False
                if self.confirms == 1:
                    self.trusted = True
                self.confirms = min(2, self.confirms + 1)
            elif self.disagree:
                resync = True
                self.prediction = countdown
                self.disagree, self.confirms, self.trusted = False, 0, False
            else:
                self.disagree = True
                self.confirms = 0
        self.armed = prediction == 0 and not resync and (self.trusted or confirm_now)
        if "next" not in self.erased:
            if self.next_candidate is not None and nxt == self.next_candidate:
                self.next, self.next_marks, self.next_known = nxt, next_marks, True
            self.next_candidate = nxt
        for name in ("alarm", "system"):
            reading = bits[26] if name == "alarm" else (bits[20] << 1) | bits[21]
            if name not in self.erased:
                if getattr(self, name + "_candidate") == reading:
                    setattr(self, name, reading)
                setattr(self, name + "_candidate", reading)
        if "current" not in self.erased and not self.forced:
            if current == self.in_use:
                self.current_candidate = None
                self.queued = None
            else:
                if self.current_candidate is not None and current == self.current_candidate:
                    self.queued = (current, current_marks)
                self.current_candidate = current

    def switch(self, new, source, partial_rx, mismatch, marks, planned):
        old = self.published[self.epoch & 1]
        self.in_use = new
        self.epoch = (self.epoch + 1) % 16
        # the receive choice counts only with a partial-reception segment
        published = (new[0], new[1], partial_rx & new[0])
        self.published[self.epoch & 1] = published
        self.source[self.epoch & 1] = source
        self.counts[0] += 1
        self.counts[1] += int(mismatch)
        self.counts[2] += int(bool(marks))
        old_starts, new_starts = starts(old), starts(published)
        resumed = old[2] == 1 and published[2] == 0
        # a changed layer restarts, or flushes its old stream when the switch is a
        # countdown or a commit made at a frame boundary
        for layer in range(3):
            changed = old[1][layer] != published[1][layer] or old_starts[layer] != new_starts[layer]
            afresh = layer > 0 and resumed
            if afresh or (changed and not planned):
                self.counts[3 + layer] += 1
            elif changed:
                self.counts[6 + layer] += 1

    def boundary(self):
        take_countdown = self.armed and self.next_known and not self.forced
        self.armed = False
        if self.prediction == 0:
            self.prediction = 15
        if take_countdown:
            self.switch(self.next, 0, self.partial_rx, False, self.next_marks, True)
            self.set_known = True
            self.queued = None
            self.current_candidate = None
        elif self.commit_pending is not None:
            self.apply_commit(True)
            self.queued = None
            self.current_candidate = None
        elif self.queued is not None and not self.forced:
            new, marks = self.queued
            self.switch(new, 0, self.partial_rx, self.set_known, marks, False)
            self.set_known = True
            self.queued = None
            self.current_candidate = None

    def apply_commit(self, planned):
        force = self.commit_pending
        self.commit_pending = None
        new = force["params"] if force["params_en"] else self.in_use
        self.switch(new, 1, force["partial_rx"], False, 0, planned)
        self.partial_rx = force["partial_rx"]
        if force["params_en"] or self.forced:
            self.set_known = False
        self.forced = bool(force["params_en"])

    def commit(self, force):
        self.forced_frame = force["frame_en"]
        if force["frame_en"]:
            self.pilot_force = force["frame_symbol"]
        self.commit_pending = force
        if not self.frame_valid():
            self.apply_commit(False)
            if not (self.forced_frame or self.state != "search"):
                self.clear_readings()

    def expect(self):
        return " ".join(str(v) for v in (
            int(self.state == "lock"), int(self.frame_valid()), self.epoch,
            f"{pack(self.published[0]):x}", f"{pack(self.published[1]):x}",
            self.source[0] | (self.source[1] << 1), f"{pack(self.in_use):x}",
            f"{pack(self.next):x}", self.prediction, *self.counts, self.raw_count,
            f"{self.raw:x}"))


SET_1 = (0, (QPSK_12_A, QAM16_34_B, None))
SET_2 = (0, (QPSK_12_A, QAM64_78_B, None))
SET_3 = (1, (QPSK_12_A, QAM16_34_B, DQPSK_C))


def schedule(test):
    """Per-frame content: list of dicts, and stream options."""
    frames = []
    opts = {"start": 77, "impulses": set(), "commits": {}, "dp_reset": None, "rst": None,
            "tuning": {}, "hysteresis": 4, "tolerance": 2, "ac_carriers": AC_CARRIERS,
            "gi_lock": {}, "missed": set()}
    # the small build offers 24 AC bits, one segment's worth
    if test.startswith("small_"):
        test = test[len("small_"):]
        opts["ac_carriers"] = 24
    if test == "acquire":
        frames = [dict(cur=SET_1, nxt=SET_1, cd=15) for _ in range(5)]
    elif test == "countdown_switch" or test.startswith("last_frame"):
        frames = [dict(cur=SET_1, nxt=SET_1, cd=15) for _ in range(4)]
        frames += [dict(cur=SET_1, nxt=SET_2, cd=cd) for cd in range(14, -1, -1)]
        frames += [dict(cur=SET_2, nxt=SET_2, cd=15) for _ in range(3)]
        last = 4 + 14
        if test == "last_frame_erased":
            opts["impulses"] = {(last, s) for s in range(22, 26)}
        if test == "last_frame_corrupt":
            frames[last]["cd_wire"] = 0b0100
    elif test == "sync_impulse":
        frames = [dict(cur=SET_1, nxt=SET_1, cd=15) for _ in range(6)]
        opts["impulses"] = {(4, s) for s in range(3, 15)}
    elif test in ("mismatch_one", "mismatch_two"):
        frames = [dict(cur=SET_1, nxt=SET_1, cd=15) for _ in range(10)]
        frames[6]["cur"] = SET_3
        if test == "mismatch_two":
            for k in range(7, 10):
                frames[k]["cur"] = SET_3
    elif test == "commit_switch":
        frames = [dict(cur=SET_1, nxt=SET_1, cd=15) for _ in range(6)]
        # frame 2 symbol 40, in the lock frame: forced parameters, then timing forced and
        # parameters handed back
        opts["commits"] = {
            (2, 40): dict(frame_en=0, frame_symbol=0, params_en=1, params=SET_3, partial_rx=1),
            (3, 100): dict(frame_en=1, frame_symbol=120, params_en=0, params=SET_3, partial_rx=0),
        }
    elif test == "reserved_code":
        bad = (0, (QPSK_12_A, (5, 2, 1, 8), None))
        frames = [dict(cur=bad, nxt=bad, cd=15) for _ in range(5)]
    elif test == "rst_table":
        frames = [dict(cur=SET_1, nxt=SET_1, cd=15) for _ in range(5)]
    elif test == "dp_reset":
        frames = [dict(cur=SET_1, nxt=SET_1, cd=15) for _ in range(11)]
        opts["dp_reset"] = (5, 90)
    elif test == "rst_mid":
        frames = [dict(cur=SET_1, nxt=SET_1, cd=15) for _ in range(11)]
        opts["rst"] = (5, 90)
    elif test == "countdown_trust":
        # confirm, disagree, confirm: the 0000 frame is not armed
        frames = [dict(cur=SET_1, nxt=SET_2, cd=cd) for cd in (15, 15, 15, 3, 3, 2, 7, 0)]
        frames += [dict(cur=SET_2, nxt=SET_2, cd=15) for _ in range(3)]
    elif test == "countdown_unknown":
        # the current set is erased in every frame up to the wrap, so it is never known
        frames = [dict(cur=SET_1, nxt=SET_2, cd=cd) for cd in (15, 15, 4, 3, 2, 1, 0)]
        frames += [dict(cur=SET_2, nxt=SET_2, cd=15) for _ in range(2)]
        opts["impulses"] = {(number, 40) for number in range(2, 7)}
    elif test == "gi_loss":
        # GI lock low from frame 4 symbol 100 to frame 5 symbol 31 while symbols still
        # arrive, the sync word of frame 5 among them, with ten symbols missed
        frames = [dict(cur=SET_1, nxt=SET_1, cd=15) for _ in range(13)]
        opts["gi_lock"] = {(4, 100): 0, (5, 31): 1}
        opts["missed"] = {(4, s) for s in range(151, 161)}
    elif test == "sync_tie":
        # eight wrong sync bits give both words 8 errors, and the tie takes w0
        frames = [dict(cur=SET_1, nxt=SET_1, cd=15) for _ in range(11)]
        frames[4]["sync_flip"] = 0x00FF
        frames[5]["sync_flip"] = 0x00FF
        opts["tuning"] = {(3, 100): (8, 1), (5, 16): (2, 4)}
    elif test == "commit_unforced":
        # a commit with nothing forced keeps the acquired set known, so the wrong current set
        # from frame 8 on is a mismatch
        frames = [dict(cur=SET_1, nxt=SET_1, cd=15) for _ in range(12)]
        for k in range(8, 12):
            frames[k]["cur"] = SET_3
        opts["commits"] = {
            (6, 40): dict(frame_en=0, frame_symbol=0, params_en=0, params=SET_1, partial_rx=0),
        }
    elif test == "fields_erased":
        # system 2, alarm 1 and set 2 as the next set are sent from frame 4 on, and the system
        # and next-set fields of frame 5 are erased, so each is taken from frames 4 and 6
        frames = [dict(cur=SET_1, nxt=SET_1, cd=15) for _ in range(4)]
        frames += [dict(cur=SET_1, nxt=SET_2, cd=15, alarm=1, system=2) for _ in range(5)]
        opts["impulses"] = {(5, 20), (5, 80)}
        opts["fields"] = True
    elif test in LAYOUT_TESTS:
        mode, kinds, pset = LAYOUT_TESTS[test]
        frames = [dict(cur=pset, nxt=pset, cd=15) for _ in range(7)]
        opts["layout"] = (mode, kinds)
    else:
        raise SystemExit(f"unknown test {test}")
    return frames, opts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    frames, opts = schedule(args.test)
    seed = sum(ord(c) for c in args.test)
    small = args.test.startswith("small_")
    stream = Stream(seed, opts["ac_carriers"])
    model = Model(opts["tolerance"], opts["hysteresis"], small)
    lines = []
    expect = []
    for table_index, data in code_entries():
        lines.append(f"T {table_index} {data}")
    lines.append("G")
    if "layout" in opts:
        history, places = layout_run(seed, frames, opts, model, small, lines, expect)
        finish(args, out, opts, small, lines, expect, history, places, {})
        return
    first = True
    position = 0
    history = []
    places = []
    gap_bit = 0
    gap_ac = None
    fields = {}
    field_history = {}
    for number, frame in enumerate(frames):
        bits = frame_bits(number % 2, frame["cur"], frame["nxt"], frame["cd"],
                          frame.get("alarm", 0), frame.get("system", 0))
        if "cd_wire" in frame:
            for i in range(4):
                bits[22 + i] = (frame["cd_wire"] >> (3 - i)) & 1
        for i in range(16):
            bits[1 + i] ^= (frame.get("sync_flip", 0) >> (15 - i)) & 1
        for index in range(FRAME):
            if number == 0 and index < opts["start"]:
                continue
            impulse = (number, index) in opts["impulses"]
            stream.send(bits[index], impulse)
            # a missed symbol never reaches the unit, so the next one is detected
            # against the symbol before the gap
            ac_now = stream.symbols[-1]["ac"]
            bit_now = bits[index] ^ gap_bit
            if gap_ac is not None:
                ac_now = [a ^ b for a, b in zip(ac_now, gap_ac)]
            if (number, index) in opts["missed"]:
                gap_bit, gap_ac = bit_now, ac_now
                continue
            gap_bit, gap_ac = 0, None
            level = opts["gi_lock"].get((number, index))
            if level is not None:
                lines.append(f"L {level}")
                model.set_gi_lock(level)
            values = stream.symbols[-1]["values"]
            lines.append(f"S {int(impulse)}")
            reset_here = (number, index) in (opts["dp_reset"], opts["rst"])
            for k, value in enumerate(values):
                if reset_here and k == len(values) // 2:
                    lines.append("D" if opts["dp_reset"] == (number, index) else "R")
                    model.reset()
                coh = int(stream.kinds[k])
                lines.append(f"I {stream.carriers[k]} {coh} 0 "
                             f"{int(np.clip(np.round(value.real), -32768, 32767))} "
                             f"{int(np.clip(np.round(value.imag), -32768, 32767))} 0")
            lines.append("C")
            prev_impulse = position > 0 and stream.symbols[-2]["impulse"]
            erased = first or impulse or prev_impulse or reset_here or (
                position > 0 and lines_reset_prev(opts, number, index))
            # every carrier is of segment 0, whose coherent layout the set in use gives
            bit_sent = bit_now if index else model_b0(stream)
            combined = model.layout(0) == COH
            model.symbol(bit_sent, int(erased or not combined), {0: (COH, bit_sent, int(erased))})
            if not erased:
                ac_bits = ac_now
                expect.append(f"A {position} {len(ac_bits)} "
                              f"{sum(b << i for i, b in enumerate(ac_bits)):x}")
            expect.append(f"E {position} {model.expect()}")
            if opts.get("fields"):
                fields[position] = f"F {position} {model.alarm} {model.system}"
                field_history[(number, index)] = (model.alarm, model.system,
                                                  model.next == norm(frames[-1]["nxt"]))
            history.append((number, index, model.state == "lock", model.epoch,
                            list(model.source), list(model.counts)))
            places.append((number, index))
            commit = opts["commits"].get((number, index))
            if commit is not None:
                params = pack(norm(commit["params"]))
                lines.append(f"K {commit['frame_en']} {commit['frame_symbol']} "
                             f"{commit['params_en']} {params:x} {commit['partial_rx']}")
                model.commit(dict(commit, params=norm(commit["params"])))
            tuning = opts["tuning"].get((number, index))
            if tuning is not None:
                lines.append(f"U {tuning[0]} {tuning[1]}")
                model.tolerance, model.hysteresis = tuning
            first = False
            position += 1
    finish(args, out, opts, small, lines, expect, history, places, fields,
           field_history)


def finish(args, out, opts, small, lines, expect, history, places, fields, field_history=None):
    (out / "items.txt").write_text("\n".join(lines) + "\nX\n")
    build = " small" if small else ""
    (out / "tuning.txt").write_text(f"{opts['tolerance']} {opts['hysteresis']}{build}\n")

    # independent model of the chapter over the same items
    from zkmodel.bittrue import tmcc as bittrue_tmcc
    rows, captures, problems = bittrue_tmcc.replay_bench(out)
    if problems:
        raise SystemExit("bit-true model: " + "; ".join(problems[:5]))
    independent = []
    for position, row in enumerate(rows):
        if position in captures:
            count, bits = captures[position]
            independent.append(f"A {position} {count} {bits:x}")
        independent.append(f"E {position} " + " ".join(str(v) for v in row))
    differences = [f"generator {mine}, bit-true model {theirs}"
                   for mine, theirs in zip(expect, independent) if mine != theirs]
    if len(expect) != len(independent) or differences:
        raise SystemExit(f"bit-true model disagrees ({len(expect)} and {len(independent)} "
                         "lines):\n" + "\n".join(differences[:20]))

    # tests added from the model's cases take their expectation from the model
    if args.test.removeprefix("small_") in MODEL_EXPECTED:
        expect = independent
        history = [(number, index, bool(row[0]), row[2], [row[5] & 1, row[5] >> 1], row[9:18])
                   for (number, index), row in zip(places, rows)]
    check_intent(args.test.removeprefix("small_"), history)
    if args.test == "fields_erased":
        taken = {name: min(place for place, value in field_history.items() if value[k] == want)
                 for k, (name, want) in enumerate((("alarm", 1), ("system", 2), ("next", True)))}
        # the alarm, never erased, is taken from frames 4 and 5
        assert taken["alarm"] == (5, 121) and taken["system"] == taken["next"] == (6, 121), taken
    # the alarm and system lines go before the symbol's state line
    lines_out = []
    for line in expect:
        position = int(line.split()[1])
        if line.startswith("E") and position in fields:
            lines_out.append(fields[position])
        lines_out.append(line)
    (out / "expect.txt").write_text("\n".join(lines_out) + "\nX\n")


MODEL_EXPECTED = ("countdown_trust", "countdown_unknown", "sync_tie", "rst_mid")

# segment layouts unknown at the start: mode, modulation of each segment sent, and the set sent
LAYOUT_TESTS = {
    # coherent center segment with the neighbours' 32 nearest carriers, small build
    "layout_center": (1, {0: 1, 1: 2, 2: 2}, (1, ((1, 0, 0, 1), (2, 0, 0, 12), None))),
    "layout_center3": (3, {0: 2, 1: 3, 2: 3}, (1, ((2, 1, 2, 1), (3, 2, 2, 12), None))),
    "layout_dqpsk12": (1, {s: 0 if s < 12 else 1 for s in range(13)},
                       (0, ((0, 1, 2, 12), (1, 0, 2, 1), None))),
    "layout_coherent11": (1, {s: 0 if s < 2 else 3 for s in range(13)},
                          (0, ((0, 1, 2, 2), (3, 4, 2, 11), None))),
    "layout_mode3": (3, {s: 0 if s < 1 else 2 for s in range(13)},
                     (0, ((0, 0, 1, 1), (2, 2, 1, 12), None))),
}
BAND_ORDER = (11, 9, 7, 5, 3, 1, 0, 2, 4, 6, 8, 10, 12)
AC2_COUNTS = {1: 4, 2: 9, 3: 19}
PILOT_GAIN = 4 / 3


def constellation(modulation):
    levels = {1: (1,), 2: (1, 3), 3: (1, 3, 5, 7)}[modulation]
    axis = np.array([sign * level for level in levels for sign in (-1, 1)], float)
    points = (axis[:, None] + 1j * axis[None, :]).ravel()
    return points / np.sqrt(np.mean(np.abs(points) ** 2))


class LayoutStream:
    """Segments of both layouts with drawn pilot positions off the SP grid (the standard's
    counts per segment), full-power data on every carrier that is no pilot of the segment's
    own layout, no noise. On the small build segments 1 and 2 keep their pilots in the 32
    (mode 1) to 128 (mode 3) carriers nearest segment 0."""

    def __init__(self, seed, mode, kinds, small):
        self.rng = np.random.default_rng(seed)
        self.kinds = kinds
        self.size = 108 << (mode - 1)
        factor = 1 << (mode - 1)
        self.tables = {}
        near = 32 * factor
        for segment in kinds:
            if small and segment == 1:
                window = range(self.size - near, self.size)
            elif small and segment == 2:
                window = range(1, near)
            else:
                window = range(1, self.size)
            free = [k for k in window if k % 3]
            picks = [int(k) for k in self.rng.choice(free, 8 * factor + AC2_COUNTS[mode],
                                                     replace=False)]
            coh = [0] * self.size
            dif = [0] * self.size
            dif[0] = 3
            for k in picks[:factor]:
                coh[k] = 1
            for k in picks[factor:3 * factor]:
                coh[k] = dif[k] = 2
            for k in picks[3 * factor:8 * factor]:
                dif[k] = 1
            for k in picks[8 * factor:]:
                dif[k] = 2
            self.tables[segment] = (coh, dif)
        self.channel = {}
        self.state = {}
        self.phase = {}
        for segment in self.order():
            for k in self.positions(segment):
                carrier = self.size * BAND_ORDER.index(segment) + k
                self.channel[carrier] = 3000 * (0.7 + 0.6 * self.rng.random()) * np.exp(
                    2j * np.pi * self.rng.random())
                self.state[carrier] = int(self.rng.integers(0, 2))
                self.phase[carrier] = 2 * np.pi * self.rng.random()

    def order(self):
        return [s for s in BAND_ORDER if s in self.kinds]

    def positions(self, segment):
        coh, dif = self.tables[segment]
        return [k for k in range(self.size) if coh[k] in (1, 2) or dif[k] in (1, 2)]

    def own(self, segment):
        return DIF if self.kinds[segment] == 0 else COH

    def symbol(self, bits, known):
        """Items (carrier, coh, dif, re, im, segment) of one symbol; bits per segment, known
        per segment the layout that zk_pilot has (None while unknown)."""
        items = []
        for segment in self.order():
            codes = self.tables[segment]
            own = self.own(segment)
            for k in self.positions(segment):
                carrier = self.size * BAND_ORDER.index(segment) + k
                code = codes[own][k]
                channel = self.channel[carrier]
                if code == 1:
                    self.state[carrier] ^= bits[segment]
                    value = PILOT_GAIN * channel * (1 - 2 * self.state[carrier])
                elif code == 2:
                    self.state[carrier] ^= int(self.rng.integers(0, 2))
                    value = PILOT_GAIN * channel * (1 - 2 * self.state[carrier])
                elif own == DIF:
                    self.phase[carrier] += np.pi / 4 + np.pi / 2 * int(self.rng.integers(0, 4))
                    value = channel * np.exp(1j * self.phase[carrier])
                else:
                    value = channel * self.rng.choice(constellation(self.kinds[segment]))
                sent = [codes[0][k], codes[1][k]]
                if known[segment] is not None:
                    sent[1 - known[segment]] = 0
                if not (sent[0] in (1, 2) or sent[1] in (1, 2)):
                    continue
                items.append((carrier, sent[0], sent[1],
                              int(np.clip(np.round(value.real), -32768, 32767)),
                              int(np.clip(np.round(value.imag), -32768, 32767)), segment))
        return items


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def layout_run(seed, frames, opts, model, small, lines, expect):
    """Items, expectation and the checks of a test whose segment layouts start unknown."""
    mode, kinds = opts["layout"]
    stream = LayoutStream(seed, mode, kinds, small)
    ram_words = 256 if small else 1024
    ac_cap = 24 if small else 13 * 24
    mixed = len({stream.own(s) for s in kinds}) > 1
    pilot_set = model.published[0]
    previous = None
    history = []
    places = []
    decided = 0
    raw_seen = 0
    for number, frame in enumerate(frames):
        sent = {layout: frame_bits(number % 2, frame["cur"], frame["nxt"], frame["cd"],
                                   layout=layout) for layout in (COH, DIF)}
        want = sent[stream.own(min(kinds))]
        for index in range(FRAME):
            if number == 0 and index < opts["start"]:
                continue
            # zk_pilot loads its parameter copy at a frame start or while frame timing is unknown
            if not model.frame_valid() or model.peek_symbol() == 0:
                pilot_set = model.published[model.epoch & 1]
            known = {s: set_layout(pilot_set, s) for s in kinds}
            bits = {s: sent[stream.own(s)][index] for s in kinds}
            items = stream.symbol(bits, known)
            lines.append("S 0")
            for item in items:
                lines.append("I " + " ".join(str(v) for v in item))
            lines.append("C")

            # products of the items whose stored word matches
            products = []
            stored = previous or []
            for n, (carrier, coh, dif, re, im, segment) in enumerate(items):
                usable = n < ram_words and n < len(stored) and stored[n][0] == carrier
                product = wrap((re * stored[n][1] + im * stored[n][2]) >> 12, 21) if usable else 0
                products.append((usable, product))
            previous = [(item[0], item[3], item[4]) for item in items[:ram_words]]

            total = 0
            counted = False
            per_segment = {}
            for (carrier, coh, dif, re, im, segment), (usable, product) in zip(items, products):
                layout = model.layout(segment)
                if usable and layout is not None and (coh, dif)[layout] == 1:
                    total += product
                    counted = True
                own = stream.own(segment)
                if usable and (coh, dif)[own] == 1:
                    value = per_segment.setdefault(segment, 0)
                    per_segment[segment] = value + product
            bit = int(wrap(total, 32) < 0)
            segments = {}
            for segment in kinds:
                if segment in per_segment:
                    # a clean signal: every segment's own TMCC carriers give its bit
                    assert int(per_segment[segment] < 0) == bits[segment]
                    segments[segment] = (stream.own(segment), bits[segment], 0)
                else:
                    segments[segment] = (stream.own(segment), 0, 1)
            # the segment type bits differ between the layouts of a mixed signal
            if counted and not (mixed and 17 <= index <= 19):
                assert bit == want[index], f"bit {index} of frame {number} decided wrong"
                decided += 1
            raw_before = model.raw_count
            model.symbol(bit if counted else 0, int(not counted), segments)
            if model.raw_count > raw_before:
                raw = [(model.raw >> i) & 1 for i in range(FRAME)]
                wrong = [i for i in range(1, FRAME) if raw[i] != want[i]
                         and not (mixed and 17 <= i <= 19)]
                assert not wrong, f"raw frame {number} wrong in {wrong}"
                raw_seen += 1

            # AC items in arrival order
            ac_bits = []
            ac_usable = False
            for (carrier, coh, dif, re, im, segment), (usable, product) in zip(items, products):
                if coh == 2 or dif == 2:
                    ac_usable = ac_usable or usable
                    if len(ac_bits) < ac_cap:
                        ac_bits.append(int(usable and product < 0))
            position = len(history)
            if ac_usable:
                expect.append(f"A {position} {len(ac_bits)} "
                              f"{sum(b << i for i, b in enumerate(ac_bits)):x}")
            expect.append(f"E {position} {model.expect()}")
            history.append((number, index, model.state == "lock", model.epoch,
                            list(model.source), list(model.counts)))
            places.append((number, index))
    # the sent set taken with no reserved code or mismatch, and every raw frame right
    final = history[-1]
    assert model.in_use == norm(frames[-1]["cur"]), "sent set not acquired"
    assert final[5][0] == 1 and final[5][1] == 0 and final[5][2] == 0, final
    assert raw_seen >= 4 and decided > 800, (raw_seen, decided)
    return history, places


def check_intent(test, history):
    """The expectation must show what the test is for."""
    final = history[-1]
    locked = [h[2] for h in history]
    first_lock = locked.index(True)
    if test in ("countdown_switch", "last_frame_erased", "last_frame_corrupt"):
        epochs = {(h[0], h[1]): h[3] for h in history}
        assert epochs[(18, 202)] == 1 and epochs[(18, 203)] == 2, "switch not at the wrap"
        assert final[4][0] == 0 and final[5][1] == 0
        # the acquisition restarted every layer, and at the countdown switch B, which
        # changed, and C, which moved, are flushed rather than restarted
        assert final[5][3:9] == [1, 1, 1, 0, 1, 1], f"restarts and switches {final[5][3:9]}"
    if test == "sync_impulse":
        assert all(locked[first_lock:]), "lock lost"
    if test == "mismatch_one":
        assert final[3] == 1 and final[5][1] == 0
    if test == "mismatch_two":
        assert final[3] == 2 and final[5][1] == 1 and final[5][5] == 2
    if test == "commit_switch":
        assert final[4] == [1, 1] and final[3] == 2
    if test == "commit_unforced":
        epochs = {(h[0], h[1]): (h[3], h[4]) for h in history}
        assert epochs[(6, 203)] == (2, [1, 0]), "commit not at the frame end"
        assert final[3] == 3 and final[4] == [1, 0] and final[5][1] == 1, final
    if test == "reserved_code":
        assert final[5][2] == 1
    if test == "gi_loss":
        lock_at = {(h[0], h[1]): h[2] for h in history}
        assert lock_at[(4, 99)] and not lock_at[(4, 100)], "lock kept through the GI loss"
        relock = min(place for place, lock in lock_at.items() if lock and place > (4, 100))
        # the sync word of frame 5 came while GI lock was low, so frame 6 cannot lock
        assert relock[0] >= 7 and relock[1] == 16, f"lock again at {relock}"
        assert all(lock for place, lock in lock_at.items() if place >= relock), "lock lost again"
        epochs = {(h[0], h[1]): h[3] for h in history}
        assert epochs[(4, 99)] == 1 and final[3] == 1, "the set in use was not kept"
    if test in ("dp_reset", "rst_mid"):
        assert not all(locked[first_lock:]) and locked[-1] and final[3] == 1
    epochs = {(h[0], h[1]): (h[3], h[5]) for h in history}
    if test == "countdown_trust":
        assert epochs[(7, 203)][0] == 1, "switch at the wrap without trust"
        assert epochs[(9, 202)][0] == 1 and epochs[(9, 203)][0] == 2, "no repair"
        assert final[5][1] == 1 and final[4][0] == 0
    if test == "countdown_unknown":
        assert epochs[(6, 202)][0] == 0 and epochs[(6, 203)][0] == 1, "switch not at the wrap"
        assert final[3] == 1 and final[4][1] == 0 and final[5][1] == 0
    if test == "sync_tie":
        lock_at = {(h[0], h[1]): h[2] for h in history}
        assert lock_at[(4, 16)] and lock_at[(5, 15)] and not lock_at[(5, 16)], "tie not seen"
        assert locked[-1], "no lock after the tie"


def model_b0(stream):
    # the bit detected at index 0 compares two frames and carries no information
    return 0


def lines_reset_prev(opts, number, index):
    if opts["dp_reset"] is None and opts["rst"] is None:
        return False
    frame, symbol = opts["dp_reset"] or opts["rst"]
    if symbol == FRAME - 1:
        return (number, index) == (frame + 1, 0)
    return (number, index) == (frame, symbol + 1)


if __name__ == "__main__":
    main()
